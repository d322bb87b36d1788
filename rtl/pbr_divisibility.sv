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
  logic   [   SIZE_W:0] remainder;
  logic   [      W-1:0] quotient;
  logic   [      W-1:0] inverse;
  logic   [        W:0] residue_sum;
  logic   [        W:0] residue_carry;
  logic   [ STEP_W-1:0] step;

  logic   [ZEROS_W-1:0] zeros_found;
  logic   [SHIFT_W-1:0] zeros_wide;
  logic   [ SIZE_W-1:0] odd_found;
  logic   [   SIZE_W:0] remainder_next;
  logic                 inverse_bit;
  logic   [        W:0] addend;
  class_t               derived;

  // Trailing zeros of a nonzero size
  always_comb begin
    zeros_found = '0;
    for (int b = SIZE_W - 1; b >= 0; b--) begin
      if (size[b]) zeros_found = ZEROS_W'(b);
    end
  end

  assign odd_found = size >> zeros;

  // Non-restoring division of 2^W - 1 by the size. The signed remainder picks
  // add or subtract from its own sign bit, and the sign of the result is the
  // inverted quotient bit. Both sums are formed in carry-select chunks while
  // the sign is still fanning out, and the sign only picks between them.
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = (SIZE_W + CHUNK_W) / CHUNK_W;
  localparam int unsigned PAD_W = CHUNKS * CHUNK_W;

  logic [PAD_W-1:0] shifted;
  logic [PAD_W-1:0] operand[2];
  logic [PAD_W-1:0] total[2];

  assign shifted    = PAD_W'({remainder[SIZE_W-1:0], 1'b1});
  assign operand[0] = PAD_W'({1'b0, size});
  assign operand[1] = ~PAD_W'({1'b0, size});

  // Sum 0 adds the size, sum 1 subtracts it
  for (genvar v = 0; v < 2; v++) begin : g_sum
    // The carry out of the padded top chunk is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CHUNKS:0] carry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign carry[0] = (v == 1);

    for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
      logic [CHUNK_W:0] plain;
      logic [CHUNK_W:0] plus_one;

      assign plain = {1'b0, shifted[k*CHUNK_W+:CHUNK_W]} + {1'b0, operand[v][k*CHUNK_W+:CHUNK_W]};
      assign plus_one = {1'b0, shifted[k*CHUNK_W+:CHUNK_W]}
          + {1'b0, operand[v][k*CHUNK_W+:CHUNK_W]} + 1'b1;
      assign total[v][k*CHUNK_W+:CHUNK_W] = carry[k] ? plus_one[CHUNK_W-1:0] : plain[CHUNK_W-1:0];
      assign carry[k+1] = carry[k] ? plus_one[CHUNK_W] : plain[CHUNK_W];
    end
  end

  assign remainder_next = remainder[SIZE_W] ? total[0][SIZE_W:0] : total[1][SIZE_W:0];

  // Inverse modulo 2^W of the odd part, one bit per step. The residue
  // (odd * inverse - 1) / 2^i is kept in carry-save form, because only its
  // low bit is ever needed and that bit is exact without carry propagation.
  assign inverse_bit = residue_sum[0] ^ residue_carry[0];
  assign addend = inverse_bit ? (W + 1)'(odd) : '0;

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
        odd           <= odd_found[W-1:0];
        remainder     <= '0;
        quotient      <= '0;
        inverse       <= {1'b1, (W - 1)'(0)};
        residue_sum   <= (W + 1)'(odd_found[SIZE_W-1:1]);
        residue_carry <= '0;
        step          <= '0;
      end

      ST_ITERATE: begin
        remainder <= remainder_next;
        quotient  <= {quotient[W-2:0], ~remainder_next[SIZE_W]};
        if (step != STEP_W'(W - 1)) begin
          inverse <= {inverse_bit, inverse[W-1:1]};
          residue_sum <= (residue_sum ^ residue_carry ^ addend) >> 1;
          residue_carry <= (residue_sum & residue_carry) | (residue_sum & addend)
              | (residue_carry & addend);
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
  // The class word is registered before the block products. The high half of
  // the product sum and the limit compare then share the last cycle.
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
      .A_W       (W),
      .B_W       (W),
      .P_W       (W),
      .SUM_STAGES(2),
      .OUT_REG   (1'b0)
  ) u_mult (
      .clk(clk),
      .en (1'b1),
      .a  (value_q),
      .b  (inverse_q),
      .p  (product)
  );

  // Limit minus product on a prefix adder, with the carry in through a low
  // bit set in both operands. The sign bit flags a product above the limit.
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [W+1:0] limit_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(W + 2)
  ) u_limit_bound (
      .a  ({1'b0, limit_q[2], 1'b1}),
      .b  ({1'b1, ~product, 1'b1}),
      .sum(limit_difference)
  );

  assign fail = low_fail_q[2] | limit_difference[W+1];

endmodule
