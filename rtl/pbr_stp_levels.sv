// =============================================================================
// pbr_stp_levels.sv : self-trade price levels of each pair slot
// =============================================================================

module pbr_stp_levels
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Init sweep
    input logic                  sweep,
    input logic [PAIR_BKT_W-1:0] sweep_bucket,

    // Op in c4
    input logic [PAIR_BKT_W-1:0] lookup_bucket0,
    input logic [PAIR_BKT_W-1:0] lookup_bucket1,

    // Op in c5
    input logic                 tag_valid,
    input logic [ACCOUNT_W-1:0] tag_account,
    input logic [    KEY_W-1:0] tag_sym_key,

    // Op in c6, slot of its pair after the c5 forwarding
    input logic       found,
    input logic       found_bank,
    input logic [1:0] found_way,
    input logic       three_match,

    // Op in c7
    input logic        two_match,
    input logic        check,
    input stp_change_t change,

    // Op in c8
    input  logic                 op_active,
    input  logic [ACCOUNT_W-1:0] op_account,
    input  logic [    KEY_W-1:0] op_sym_key,
    input  logic                 writes_on_hold,
    input  logic                 writes_on_commit,
    input  logic                 commit,
    input  logic                 stp_enable,
    output logic                 self_trade_fail,
    output logic [  LEVEL_W-1:0] stp_level,
    output logic                 commit_empty,

    // Pair way write at c9
    input logic                  write_we,
    input logic                  write_bank,
    input logic [           1:0] write_way,
    input logic [PAIR_BKT_W-1:0] write_bucket
);

  localparam int unsigned SLOTS = BANKS * PAIR_WAYS;

  // ---------------------------------------------------------------------------
  // Op key and buckets carried to c7
  // ---------------------------------------------------------------------------
  logic [PAIR_BKT_W-1:0] bucket0_q[5:6];
  logic [PAIR_BKT_W-1:0] bucket1_q[5:6];
  logic                  active_q [6:7];
  logic [ ACCOUNT_W-1:0] account_q[6:7];
  logic [     KEY_W-1:0] sym_key_q[6:7];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q[6] <= 1'b0;
      active_q[7] <= 1'b0;
    end else begin
      active_q[6] <= tag_valid;
      active_q[7] <= active_q[6];
    end
  end

  always_ff @(posedge clk) begin
    bucket0_q[5] <= lookup_bucket0;
    bucket1_q[5] <= lookup_bucket1;
    bucket0_q[6] <= bucket0_q[5];
    bucket1_q[6] <= bucket1_q[5];
    account_q[6] <= tag_account;
    sym_key_q[6] <= tag_sym_key;
    account_q[7] <= account_q[6];
    sym_key_q[7] <= sym_key_q[6];
  end

  // ---------------------------------------------------------------------------
  // Level RAMs, one per bank and way
  // ---------------------------------------------------------------------------
  // Only the slot that the tag compare found is read. The words are written
  // with the pair ways, from the same last-write registers.
  levels_t             last_levels;
  logic                read_found;
  logic    [SLOTS-1:0] read_slot;
  logic    [SLOTS-1:0] slot_q;
  logic                found_q;
  levels_t             rdata       [BANKS][PAIR_WAYS];

  assign read_found = active_q[6] & found;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < PAIR_WAYS; w++) begin : g_way
      logic way_we;

      assign read_slot[b*PAIR_WAYS+w] = read_found & (found_bank == 1'(b)) & (found_way == 2'(w));
      assign way_we = write_we & (write_bank == 1'(b)) & (write_way == 2'(w));

      pbr_ram_1r1w #(
          .DEPTH(PAIR_BUCKETS),
          .WIDTH(LEVELS_W)
      ) u_way (
          .clk  (clk),
          .we   (sweep | way_we),
          .waddr(sweep ? sweep_bucket : write_bucket),
          .wdata(sweep ? LEVELS_W'(0) : last_levels),
          .re   (read_slot[b*PAIR_WAYS+w]),
          .raddr(b == 0 ? bucket0_q[6] : bucket1_q[6]),
          .rdata(rdata[b][w])
      );
    end
  end

  always_ff @(posedge clk) begin
    slot_q  <= read_slot;
    found_q <= read_found;
  end

  // ---------------------------------------------------------------------------
  // Forwarding at c7, youngest write last
  // ---------------------------------------------------------------------------
  // The write of the op three ahead lands in the read cycle, which returns
  // the old word, so it is kept here for one cycle.
  levels_t ram_levels;
  levels_t three_levels;
  logic    three_hit;
  levels_t older;

  always_comb begin
    ram_levels = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_q[s]) ram_levels |= rdata[s/PAIR_WAYS][s%PAIR_WAYS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      three_hit <= 1'b0;
    end else begin
      three_hit <= active_q[6] & three_match;
    end
  end

  always_ff @(posedge clk) begin
    three_levels <= last_levels;
  end

  // A slot that the compare did not find starts all free
  always_comb begin
    older = found_q ? ram_levels : '0;
    if (three_hit) older = three_levels;
    if (two_match) older = last_levels;
  end

  // The op one ahead is in c8 with its commit still open, so it offers both
  // outcomes and the match is made here against its key
  levels_t outcome_commit;
  levels_t outcome_hold;
  logic    ahead_match;
  levels_t candidate      [2];

  assign ahead_match = active_q[7] & op_active & (account_q[7] == op_account) &
      (sym_key_q[7] == op_sym_key);

  always_comb begin
    candidate[0] = (ahead_match & writes_on_hold) ? outcome_hold : older;
    candidate[1] = (ahead_match & writes_on_commit) ? outcome_commit : older;
  end

  // ---------------------------------------------------------------------------
  // Cross test and outcomes for both candidates
  // ---------------------------------------------------------------------------
  logic                  crosses        [2];
  logic    [LEVEL_W-1:0] level          [2];
  logic                  set_price      [2];
  // The add is applied at c8 from the registered outcome, to keep the price
  // select of the taken level out of the c7 compares
  /* verilator lint_off UNUSEDSIGNAL */
  levels_t               commit_record  [2];
  /* verilator lint_on UNUSEDSIGNAL */
  levels_t               hold_record    [2];
  logic                  commit_is_empty[2];

  logic                  crosses_q      [2];
  logic    [LEVEL_W-1:0] level_q        [2];
  logic                  set_price_q    [2];
  levels_t               hold_q         [2];
  logic                  commit_empty_q [2];
  logic                  add_q;
  logic                  sell_q;
  logic    [PRICE_W-1:0] price_q;

  for (genvar c = 0; c < 2; c++) begin : g_candidate
    pbr_stp_level_update u_update (
        .record       (candidate[c]),
        .change       (change),
        .check        (check),
        .crosses      (crosses[c]),
        .level        (level[c]),
        .set_price    (set_price[c]),
        .commit_record(commit_record[c]),
        .hold_record  (hold_record[c]),
        .commit_empty (commit_is_empty[c])
    );
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      crosses_q[c]      <= crosses[c];
      level_q[c]        <= level[c];
      set_price_q[c]    <= set_price[c];
      hold_q[c]         <= hold_record[c];
      commit_empty_q[c] <= commit_is_empty[c];
    end
    add_q   <= change.add;
    sell_q  <= change.sell;
    price_q <= change.price;
  end

  // ---------------------------------------------------------------------------
  // Select by the commit of the op that was one ahead, at c8
  // ---------------------------------------------------------------------------
  logic previous_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_commit <= 1'b0;
    end else begin
      previous_commit <= op_active & commit;
    end
  end

  assign self_trade_fail = stp_enable & (previous_commit ? crosses_q[1] : crosses_q[0]);
  assign stp_level       = previous_commit ? level_q[1] : level_q[0];
  assign outcome_hold    = previous_commit ? hold_q[1] : hold_q[0];
  assign outcome_commit  = add_q ? add_version(
      outcome_hold, sell_q, stp_level, previous_commit ? set_price_q[1] : set_price_q[0], price_q
  ) : outcome_hold;
  assign commit_empty    = previous_commit ? commit_empty_q[1] : commit_empty_q[0];

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    last_levels <= commit ? outcome_commit : outcome_hold;
  end

endmodule
