// =============================================================================
// pbr_divisibility.sv : tick or lot class table and multiple test
// =============================================================================

module pbr_divisibility #(
    parameter int unsigned W       = 64,
    parameter int unsigned SIZE_W  = 64,
    parameter int unsigned CLASSES = 16,
    parameter int unsigned CLASS_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Size commit
    input  logic               write_valid,
    input  logic [CLASS_W-1:0] write_class,
    input  logic [ SIZE_W-1:0] write_size,
    output logic               busy,

    // Check: value and class in, fail three cycles later
    input  logic [      W-1:0] value,
    input  logic [CLASS_W-1:0] value_class,
    output logic               fail
);

  localparam int unsigned SHIFT_W = $clog2(W + 1);
  localparam logic [SHIFT_W-1:0] SHIFT_FULL = SHIFT_W'(W);
  localparam int unsigned ZEROS_W = $clog2(SIZE_W);
  localparam int unsigned STEP_W = $clog2(W + 1);

  // A size d = odd * 2^k divides n < 2^W exactly when the low k bits of n are
  // zero and n * inverse(odd) mod 2^W <= floor((2^W - 1) / d) * 2^k.
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [W-1:0]       inverse;
    logic [W-1:0]       limit;
  } class_t;

  localparam class_t CLASS_PASS = '{shift: '0, inverse: {{(W - 1) {1'b0}}, 1'b1}, limit: '1};

  // ---------------------------------------------------------------------------
  // Constant derivation
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ALIGN,
    ST_SHIFT,
    ST_ITERATE,
    ST_STORE
  } state_e;

  state_e               state;
  logic   [CLASS_W-1:0] target;
  logic   [ SIZE_W-1:0] size;
  logic   [ZEROS_W-1:0] zeros;
  logic   [      W-1:0] odd;
  logic   [ SIZE_W-1:0] remainder;
  logic   [      W-1:0] quotient;
  logic   [      W-1:0] inverse;
  logic   [        W:0] residue;
  logic   [ STEP_W-1:0] step;

  logic   [ZEROS_W-1:0] zeros_found;
  logic   [SHIFT_W-1:0] zeros_wide;
  logic   [ SIZE_W-1:0] odd_found;
  logic   [   SIZE_W:0] remainder_shifted;
  logic                 quotient_bit;
  logic   [        W:0] residue_next;
  class_t               derived;

  // Trailing zeros of a nonzero size
  always_comb begin
    zeros_found = '0;
    for (int b = SIZE_W - 1; b >= 0; b--) begin
      if (size[b]) zeros_found = ZEROS_W'(b);
    end
  end

  assign odd_found         = size >> zeros;

  // Restoring division of 2^W - 1 by the size, one quotient bit per step
  assign remainder_shifted = {remainder, 1'b1};
  assign quotient_bit      = (remainder_shifted >= {1'b0, size});

  // Inverse modulo 2^W of the odd part, one bit per step. The residue holds
  // (odd * inverse - 1) / 2^i, so adding odd clears its low bit.
  assign residue_next      = residue[0] ? ((residue + {1'b0, odd}) >> 1) : (residue >> 1);

  always_comb begin
    zeros_wide = '0;
    zeros_wide[ZEROS_W-1:0] = zeros;
  end

  always_comb begin
    derived.shift   = (zeros_wide >= SHIFT_FULL) ? SHIFT_FULL : zeros_wide;
    derived.inverse = inverse;
    derived.limit   = quotient << zeros;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE:    if (write_valid) state <= ST_ALIGN;
        ST_ALIGN:   state <= ST_SHIFT;
        ST_SHIFT:   state <= ST_ITERATE;
        ST_ITERATE: if (step == STEP_W'(W - 1)) state <= ST_STORE;
        ST_STORE:   state <= ST_IDLE;
        default:    state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        target <= write_class;
        size   <= (write_size == '0) ? {{(SIZE_W - 1) {1'b0}}, 1'b1} : write_size;
      end

      ST_ALIGN: begin
        zeros <= zeros_found;
      end

      ST_SHIFT: begin
        odd       <= odd_found[W-1:0];
        remainder <= '0;
        quotient  <= '0;
        inverse   <= {1'b1, (W - 1)'(0)};
        residue   <= (W + 1)'(odd_found[SIZE_W-1:1]);
        step      <= '0;
      end

      ST_ITERATE: begin
        remainder <= quotient_bit ? SIZE_W'(remainder_shifted - {1'b0, size})
                                  : SIZE_W'(remainder_shifted);
        quotient <= {quotient[W-2:0], quotient_bit};
        if (step != STEP_W'(W - 1)) begin
          inverse <= {residue[0], inverse[W-1:1]};
          residue <= residue_next;
        end
        step <= step + 1'b1;
      end

      default: ;
    endcase
  end

  assign busy = (state != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Class table
  // ---------------------------------------------------------------------------
  class_t classes[CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) classes[c] <= CLASS_PASS;
    end else if (state == ST_STORE) begin
      classes[target] <= derived;
    end
  end

  // ---------------------------------------------------------------------------
  // Check pipeline
  // ---------------------------------------------------------------------------
  class_t         selected;
  logic   [W-1:0] value_q;
  logic   [W-1:0] inverse_q;
  logic   [W-1:0] limit_q   [3];
  logic           low_fail_q[3];
  logic   [W-1:0] product;

  assign selected = classes[value_class];

  always_ff @(posedge clk) begin
    value_q       <= value;
    inverse_q     <= selected.inverse;
    limit_q[0]    <= selected.limit;
    low_fail_q[0] <= |(value & ~({W{1'b1}} << selected.shift));
    for (int s = 1; s < 3; s++) begin
      limit_q[s]    <= limit_q[s-1];
      low_fail_q[s] <= low_fail_q[s-1];
    end
  end

  pbr_mult_pipe #(
      .A_W(W),
      .B_W(W),
      .P_W(W)
  ) u_mult (
      .clk(clk),
      .en (1'b1),
      .a  (value_q),
      .b  (inverse_q),
      .p  (product)
  );

  assign fail = low_fail_q[2] | (product > limit_q[2]);

endmodule
