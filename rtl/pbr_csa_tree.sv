// =============================================================================
// pbr_csa_tree.sv : carry-save reduction of many operands to two
// =============================================================================

module pbr_csa_tree #(
    parameter int unsigned COUNT = 3,
    parameter int unsigned WIDTH = 32
) (
    input  logic [COUNT-1:0][WIDTH-1:0] operands,
    output logic [WIDTH-1:0]            sum,
    output logic [WIDTH-1:0]            carry
);

  // Operands left after so many levels of 3:2 compressors
  function automatic int unsigned after_levels(int unsigned n, int unsigned levels);
    int unsigned count;
    count = n;
    for (int level = 0; level < levels; level++) begin
      if (count > 2) count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned levels_needed(int unsigned n);
    int unsigned levels;
    levels = 0;
    while (after_levels(n, levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = levels_needed(COUNT);
  localparam int unsigned SLOTS = (COUNT > 2) ? COUNT : 2;

  if (COUNT < 1) begin : g_bad_count
    $error("a carry-save tree needs at least one operand");
  end

  logic [SLOTS-1:0][WIDTH-1:0] leaves;

  always_comb begin
    leaves = '0;
    for (int i = 0; i < COUNT; i++) leaves[i] = operands[i];
  end

  // ---------------------------------------------------------------------------
  // Compressor levels
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_COUNT = after_levels(COUNT, level);
    localparam int unsigned GROUPS = IN_COUNT / 3;

    logic [SLOTS-1:0][WIDTH-1:0] taken;
    // Slots past the operands left at this level stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SLOTS-1:0][WIDTH-1:0] reduced;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == 0) begin : g_first
      assign taken = leaves;
    end else begin : g_later
      assign taken = g_level[level-1].reduced;
    end

    always_comb begin
      reduced = '0;
      for (int g = 0; g < GROUPS; g++) begin
        reduced[2*g] = taken[3*g] ^ taken[3*g+1] ^ taken[3*g+2];
        reduced[2*g+1] = {
          (taken[3*g][WIDTH-2:0] & taken[3*g+1][WIDTH-2:0]) |
              (taken[3*g][WIDTH-2:0] & taken[3*g+2][WIDTH-2:0]) |
              (taken[3*g+1][WIDTH-2:0] & taken[3*g+2][WIDTH-2:0]),
          1'b0
        };
      end
      for (int r = 3 * GROUPS; r < IN_COUNT; r++) reduced[r-GROUPS] = taken[r];
    end
  end

  if (LEVELS == 0) begin : g_direct
    assign sum   = leaves[0];
    assign carry = leaves[1];
  end else begin : g_reduced
    assign sum   = g_level[LEVELS-1].reduced[0];
    assign carry = g_level[LEVELS-1].reduced[1];
  end

endmodule
