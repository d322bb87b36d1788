// =============================================================================
// pbr_exposure_checker.sv : pair table worst case and release assertions
// =============================================================================

module pbr_exposure_checker
  import pbr_pkg::*;
(
    // Read only in builds that contain the pair table
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    // Op in c5, after the bucket read
    input logic                 active_c5,
    input logic [ACCOUNT_W-1:0] account_c5,
    input logic [    KEY_W-1:0] sym_key_c5,

    // Release of the op in c7
    input logic release_c7,

    // Op in c8
    input logic active_c8,
    input logic in_range_c8,
    input logic commit
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WIDE_W = POS_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // The pair table sits in a generate block of the unit, so its signals are
  // reached by upward name and only in builds that contain it.
  if (PAIR_LIMIT_EN) begin : g_pair_checks

    localparam int unsigned BANKS = 2;
    localparam int unsigned SLOTS = BANKS * PAIR_WAYS;

    // -------------------------------------------------------------------------
    // Worst cases carried with each write
    // -------------------------------------------------------------------------
    wide_t write_long;
    wide_t write_short;
    wide_t last_long;
    wide_t last_short;

    always_comb begin
      write_long  = wide_t'(g_pair.pair_write.entry.position) +
          wide_t'({1'b0, g_pair.pair_write.entry.open_buys});
      write_short = wide_t'({1'b0, g_pair.pair_write.entry.open_sells}) -
          wide_t'(g_pair.pair_write.entry.position);
      last_long   = wide_t'(g_pair.last_write.entry.position) +
          wide_t'({1'b0, g_pair.last_write.entry.open_buys});
      last_short  = wide_t'({1'b0, g_pair.last_write.entry.open_sells}) -
          wide_t'(g_pair.last_write.entry.position);
    end

    a_write_long :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_pair.pair_write.we |-> g_pair.pair_write.worst_long == write_long);

    a_write_short :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_pair.pair_write.we |-> g_pair.pair_write.worst_short == write_short);

    a_last_long :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_pair.last_write.we |-> g_pair.last_write.worst_long == last_long);

    a_last_short :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_pair.last_write.we |-> g_pair.last_write.worst_short == last_short);

    // -------------------------------------------------------------------------
    // Releases
    // -------------------------------------------------------------------------
    logic release_c8;
    logic applied_release;

    always_ff @(posedge clk) begin
      release_c8 <= release_c7;
    end

    assign applied_release = active_c8 & in_range_c8 & commit & release_c8;

    a_release_hit :
    assert property (@(posedge clk) disable iff (!rst_n) applied_release |-> g_pair.view.hit);

    a_release_buys :
    assert property (@(posedge clk) disable iff (!rst_n)
        applied_release && g_pair.pair_write.we |->
        g_pair.pair_write.entry.open_buys <= g_pair.view.open_buys);

    a_release_sells :
    assert property (@(posedge clk) disable iff (!rst_n)
        applied_release && g_pair.pair_write.we |->
        g_pair.pair_write.entry.open_sells <= g_pair.view.open_sells);

    // -------------------------------------------------------------------------
    // One way per pair key across both candidate buckets
    // -------------------------------------------------------------------------
    logic [SLOTS-1:0] key_hits;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar w = 0; w < PAIR_WAYS; w++) begin : g_way
        assign key_hits[b*PAIR_WAYS+w] = g_pair.rdata[b][w].valid &
            (g_pair.rdata[b][w].account == account_c5) &
            (g_pair.rdata[b][w].sym_key == sym_key_c5);
      end
    end

    a_single_way :
    assert property (@(posedge clk) disable iff (!rst_n) active_c5 |-> $onehot0(key_hits));

  end

endmodule

bind pbr_exposure pbr_exposure_checker u_pbr_exposure_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .active_c5  (active[FIRST+1]),
    .account_c5 (ctx[FIRST+1].account),
    .sym_key_c5 (ctx[FIRST+1].sym_key),
    .release_c7 (cost.release_valid),
    .active_c8  (active[LAST]),
    .in_range_c8(ctx[LAST].in_range),
    .commit     (commit)
);
