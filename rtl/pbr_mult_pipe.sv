// =============================================================================
// pbr_mult_pipe.sv : pipelined unsigned multiplier in square blocks
// =============================================================================

module pbr_mult_pipe #(
    parameter int unsigned A_W        = 64,
    parameter int unsigned B_W        = 32,
    parameter int unsigned P_W        = A_W + B_W,
    parameter int unsigned SUM_STAGES = 1,
    parameter bit          OUT_REG    = 1'b1,
    parameter int unsigned BLOCK_W    = 8
) (
    input  logic           clk,
    input  logic           en,
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic [P_W-1:0] p
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned A_BLOCKS = (A_W + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned B_BLOCKS = (B_W + BLOCK_W - 1) / BLOCK_W;
  localparam bit RANK_BY_B = (B_BLOCKS <= A_BLOCKS);
  localparam int unsigned RANKS = RANK_BY_B ? B_BLOCKS : A_BLOCKS;
  localparam int unsigned LANES = 2 * RANKS;
  localparam int unsigned WIDE_W = P_W + 2 * BLOCK_W;

  // Operands left after each 3:2 compressor level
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

  localparam int unsigned LEVELS = levels_needed(LANES);

  if (SUM_STAGES < 1 || SUM_STAGES > 6) begin : g_bad_stages
    $error("SUM_STAGES must be 1 to 6");
  end
  if (!OUT_REG && SUM_STAGES < 2) begin : g_bad_output
    $error("an unregistered output needs two or more sum stages");
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  logic [A_BLOCKS*BLOCK_W-1:0] a_wide;
  logic [B_BLOCKS*BLOCK_W-1:0] b_wide;
  logic [       2*BLOCK_W-1:0] partial[A_BLOCKS][B_BLOCKS];

  always_comb begin
    a_wide = '0;
    b_wide = '0;
    a_wide[A_W-1:0] = a;
    b_wide[B_W-1:0] = b;
  end

  for (genvar i = 0; i < A_BLOCKS; i++) begin : g_row
    for (genvar j = 0; j < B_BLOCKS; j++) begin : g_col
      if (BLOCK_W * (i + j) < P_W) begin : g_kept
        logic [2*BLOCK_W-1:0] product;
        always_ff @(posedge clk) begin
          if (en) product <= a_wide[i*BLOCK_W+:BLOCK_W] * b_wide[j*BLOCK_W+:BLOCK_W];
        end
        assign partial[i][j] = product;
      end else begin : g_dropped
        assign partial[i][j] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Products on diagonals of equal parity never overlap, so each lane is a
  // plain concatenation and needs no adder.
  logic [P_W-1:0] lane[LANES];

  always_comb begin
    logic [WIDE_W-1:0] placed[LANES];
    for (int l = 0; l < LANES; l++) placed[l] = '0;
    for (int i = 0; i < A_BLOCKS; i++) begin
      for (int j = 0; j < B_BLOCKS; j++) begin
        if (BLOCK_W * (i + j) < P_W) begin
          placed[2*(RANK_BY_B?j : i)+((i+j)%2)][BLOCK_W*(i+j)+:2*BLOCK_W] = partial[i][j];
        end
      end
    end
    for (int l = 0; l < LANES; l++) lane[l] = placed[l][P_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Compressor tree
  // ---------------------------------------------------------------------------
  logic [P_W-1:0] tree[LEVELS+1][LANES]  /* verilator split_var */;

  for (genvar l = 0; l < LANES; l++) begin : g_leaf
    assign tree[0][l] = lane[l];
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_COUNT = after_levels(LANES, level);
    localparam int unsigned GROUPS = IN_COUNT / 3;
    localparam int unsigned OUT_COUNT = after_levels(LANES, level + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;
      logic [P_W-2:0] majority;
      assign x = tree[level][3*g];
      assign y = tree[level][3*g+1];
      assign z = tree[level][3*g+2];
      assign majority = (x[P_W-2:0] & y[P_W-2:0]) | (x[P_W-2:0] & z[P_W-2:0])
          | (y[P_W-2:0] & z[P_W-2:0]);
      assign tree[level+1][2*g] = x ^ y ^ z;
      assign tree[level+1][2*g+1] = {majority, 1'b0};
    end

    for (genvar r = 0; r < IN_COUNT - 3 * GROUPS; r++) begin : g_pass
      assign tree[level+1][2*GROUPS+r] = tree[level][3*GROUPS+r];
    end

    for (genvar u = OUT_COUNT; u < LANES; u++) begin : g_unused
      assign tree[level+1][u] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Final add
  // ---------------------------------------------------------------------------
  // The carry-propagate add is cut into one chunk per sum stage, lowest
  // first, with the carry registered between chunks. Without the output
  // register the last chunk is left to the caller's cycle.
  localparam int unsigned CHUNK_W = (P_W + SUM_STAGES - 1) / SUM_STAGES;

  if ((SUM_STAGES - 1) * CHUNK_W >= P_W) begin : g_bad_chunks
    $error("more sum stages than product chunks");
  end

  for (genvar s = 0; s < SUM_STAGES; s++) begin : g_sum
    localparam int unsigned LOW = s * CHUNK_W;
    localparam int unsigned HIGH = (LOW + CHUNK_W < P_W) ? LOW + CHUNK_W : P_W;
    localparam int unsigned WIDTH = HIGH - LOW;

    logic           carry_in;
    logic [WIDTH:0] chunk;
    logic [P_W-1:0] finished;

    // Bits outside the chunk, and the top carry, are pruned where unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [P_W-1:0] x;
    logic [P_W-1:0] y;
    logic [P_W-1:0] done;
    logic           carry_out;
    /* verilator lint_on UNUSEDSIGNAL */

    if (s == 0) begin : g_first
      assign x        = tree[LEVELS][0];
      assign y        = tree[LEVELS][1];
      assign done     = '0;
      assign carry_in = 1'b0;
    end else begin : g_later
      always_ff @(posedge clk) begin
        if (en) begin
          x        <= g_sum[s-1].x;
          y        <= g_sum[s-1].y;
          done     <= g_sum[s-1].finished;
          carry_in <= g_sum[s-1].carry_out;
        end
      end
    end

    // Each chunk is added on a prefix adder with the carry in through a low
    // bit. Synthesis builds a plain add as a ripple chain where it guesses
    // there is time, which is too slow for the last chunk when the output is
    // not registered.
    // The low bit only carries in
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDTH+1:0] chunk_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    pbr_prefix_adder #(
        .WIDTH(WIDTH + 2)
    ) u_chunk (
        .a  ({1'b0, x[HIGH-1:LOW], 1'b1}),
        .b  ({1'b0, y[HIGH-1:LOW], carry_in}),
        .sum(chunk_sum)
    );

    assign chunk = chunk_sum[WIDTH+1:1];

    always_comb begin
      finished = done;
      finished[HIGH-1:LOW] = chunk[WIDTH-1:0];
    end

    assign carry_out = chunk[WIDTH];
  end

  if (OUT_REG) begin : g_out_reg
    always_ff @(posedge clk) begin
      if (en) p <= g_sum[SUM_STAGES-1].finished;
    end
  end else begin : g_out_comb
    assign p = g_sum[SUM_STAGES-1].finished;
  end

endmodule
