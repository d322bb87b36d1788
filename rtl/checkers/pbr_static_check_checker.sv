// =============================================================================
// pbr_static_check_checker.sv : static check pipeline assertions
// =============================================================================

module pbr_static_check_checker
  import pbr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    issue_valid,
    input logic                    issue_ready,
    input logic       [ SEQ_W-1:0] issue_seq,
    input op_kind_e                issue_kind,
    input side_e                   issue_side,
    input logic                    sym_valid,
    input logic                    sym_ready,
    input logic       [ SEQ_W-1:0] sym_seq,
    input logic                    result_valid,
    input logic                    result_ready,
    input logic       [ SEQ_W-1:0] result_seq,
    input check_map_t              result_fail,
    input short_map_t              result_short_fail,
    input logic                    cfg_valid,
    input cfg_table_e              cfg_table_id,
    input logic                    cfg_sweep,
    input logic                    cfg_busy,
    input logic                    s_ref_tready,
    input logic       [TIME_W-1:0] tod,
    input logic                    read_valid,
    input logic                    read_reference,
    input logic       [TIME_W-1:0] read_time,
    input logic                    read_quote,
    input logic       [TIME_W-1:0] read_quote_time
);

  // Derivation of the widest class constants, with margin
  localparam int unsigned BUSY_LIMIT = 80;

  logic                          issue_fire;
  logic [$clog2(BUSY_LIMIT+1):0] busy_cycles;

  assign issue_fire = issue_valid & issue_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_cycles <= '0;
    else if (!cfg_busy) busy_cycles <= '0;
    else if (32'(busy_cycles) <= BUSY_LIMIT) busy_cycles <= busy_cycles + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // No stall after issue
  // ---------------------------------------------------------------------------
  property p_issue_taken;
    @(posedge clk) disable iff (!rst_n) issue_valid |-> issue_ready;
  endproperty
  a_issue_taken :
  assert property (p_issue_taken);

  property p_sym_ready;
    @(posedge clk) disable iff (!rst_n) sym_ready;
  endproperty
  a_sym_ready :
  assert property (p_sym_ready);

  property p_result_taken;
    @(posedge clk) disable iff (!rst_n) result_valid |-> result_ready;
  endproperty
  a_result_taken :
  assert property (p_result_taken);

  // ---------------------------------------------------------------------------
  // Stage alignment
  // ---------------------------------------------------------------------------
  property p_sym_at_c4;
    @(posedge clk) disable iff (!rst_n) ##2 (sym_valid == $past(
        issue_fire, 2
    ));
  endproperty
  a_sym_at_c4 :
  assert property (p_sym_at_c4);

  property p_sym_seq;
    @(posedge clk) disable iff (!rst_n) ##2 sym_valid |-> (sym_seq == $past(
        issue_seq, 2
    ));
  endproperty
  a_sym_seq :
  assert property (p_sym_seq);

  property p_result_at_c8;
    @(posedge clk) disable iff (!rst_n) ##6 (result_valid == $past(
        issue_fire, 6
    ));
  endproperty
  a_result_at_c8 :
  assert property (p_result_at_c8);

  property p_result_seq;
    @(posedge clk) disable iff (!rst_n) ##6 result_valid |-> (result_seq == $past(
        issue_seq, 6
    ));
  endproperty
  a_result_seq :
  assert property (p_result_seq);

  // Bits 21 and up belong to the commit group
  property p_result_bits;
    @(posedge clk) disable iff (!rst_n) result_valid |-> ((result_fail & COMMIT_MASK) == '0);
  endproperty
  a_result_bits :
  assert property (p_result_bits);

  // ---------------------------------------------------------------------------
  // Short-sale detail
  // ---------------------------------------------------------------------------
  property p_short_detail_with_bit;
    @(posedge clk) disable iff (!rst_n)
        result_valid |-> ((result_short_fail != '0) == result_fail[CHK_SHORT_SALE]);
  endproperty
  a_short_detail_with_bit :
  assert property (p_short_detail_with_bit);

  property p_short_one_bid_part;
    @(posedge clk) disable iff (!rst_n)
        result_valid |-> !(result_short_fail[SHORT_AT_BID] && result_short_fail[SHORT_NO_BID]);
  endproperty
  a_short_one_bid_part :
  assert property (p_short_one_bid_part);

  property p_short_sale_only;
    @(posedge clk) disable iff (!rst_n) ##6 result_valid && result_fail[CHK_SHORT_SALE] |-> $past(
        (issue_kind == OP_NEW || issue_kind == OP_REPLACE) && issue_side == SIDE_E_SHORT, 6
    );
  endproperty
  a_short_sale_only :
  assert property (p_short_sale_only);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  property p_class_commit_idle;
    @(posedge clk) disable iff (!rst_n)
        cfg_valid && (cfg_table_id == CFG_TICK_CLASS || cfg_table_id == CFG_LOT_CLASS)
        |-> !cfg_busy;
  endproperty
  a_class_commit_idle :
  assert property (p_class_commit_idle);

  property p_busy_bounded;
    @(posedge clk) disable iff (!rst_n) 32'(busy_cycles) <= BUSY_LIMIT;
  endproperty
  a_busy_bounded :
  assert property (p_busy_bounded);

  property p_no_reference_in_sweep;
    @(posedge clk) disable iff (!rst_n) cfg_sweep |-> !s_ref_tready;
  endproperty
  a_no_reference_in_sweep :
  assert property (p_no_reference_in_sweep);

  // ---------------------------------------------------------------------------
  // Reference time
  // ---------------------------------------------------------------------------
  // The entry read at c4 reaches c6. Its update time may not be later than the
  // reading op's now, the time of day at its c1 five cycles earlier.
  property p_reference_not_late;
    @(posedge clk) disable iff (!rst_n) read_valid && read_reference |-> read_time <= $past(
        tod, 5
    );
  endproperty
  a_reference_not_late :
  assert property (p_reference_not_late);

  property p_quote_not_late;
    @(posedge clk) disable iff (!rst_n) read_valid && read_quote |-> read_quote_time <= $past(
        tod, 5
    );
  endproperty
  a_quote_not_late :
  assert property (p_quote_not_late);

endmodule

bind pbr_static_check pbr_static_check_checker u_pbr_static_check_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .issue_valid      (issue.valid),
    .issue_ready      (issue.ready),
    .issue_seq        (issue.data.seq),
    .issue_kind       (issue.data.kind),
    .issue_side       (issue.data.side),
    .sym_valid        (sym.valid),
    .sym_ready        (sym.ready),
    .sym_seq          (sym.data.seq),
    .result_valid     (result.valid),
    .result_ready     (result.ready),
    .result_seq       (result.data.seq),
    .result_fail      (result.data.fail),
    .result_short_fail(result.data.short_fail),
    .cfg_valid        (cfg.valid),
    .cfg_table_id     (cfg.table_id),
    .cfg_sweep        (cfg.sweep),
    .cfg_busy         (cfg_busy),
    .s_ref_tready     (s_ref_tready),
    .tod              (tod),
    .read_valid       (valid[6]),
    .read_reference   (stage[6].reference_valid),
    .read_time        (stage[6].written),
    .read_quote       (stage[6].quote.seen),
    .read_quote_time  (stage[6].quote.written)
);
