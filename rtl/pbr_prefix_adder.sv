// =============================================================================
// pbr_prefix_adder.sv : two-operand adder with a Kogge-Stone carry tree
// =============================================================================

module pbr_prefix_adder #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  if (WIDTH < 2) begin : g_bad_width
    $error("the prefix adder needs at least two bits");
  end

  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] generate_bits;

  assign half_sum      = a ^ b;
  assign generate_bits = a & b;

  // The level outputs are kept, because synthesis otherwise trades the tree
  // for a ripple chain that passes its own estimate but not the timing
  // report. Every node drives two others, so the tree needs no buffers.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = 1 << level;

    logic [WIDTH-1:0] generate_in;
    logic [WIDTH-1:0] propagate_in;
    // The carry out of the top bit and the last propagate are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *)logic [WIDTH-1:0] generate_out;
    (* keep *)logic [WIDTH-1:0] propagate_out;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : g_first
      assign generate_in  = generate_bits;
      assign propagate_in = half_sum;
    end else begin : g_later
      assign generate_in  = g_level[level-1].generate_out;
      assign propagate_in = g_level[level-1].propagate_out;
    end

    always_comb begin
      generate_out  = generate_in;
      propagate_out = propagate_in;
      for (int i = SPAN; i < WIDTH; i++) begin
        generate_out[i]  = generate_in[i] | (propagate_in[i] & generate_in[i-SPAN]);
        propagate_out[i] = propagate_in[i] & propagate_in[i-SPAN];
      end
    end
  end

  // Sum with the carry out of the bits below
  assign sum = half_sum ^ {g_level[LEVELS-1].generate_out[WIDTH-2:0], 1'b0};

endmodule
