// =============================================================================
// pbr_commit_group_checker.sv : commit group joins and forwarding assertions
// =============================================================================

module pbr_commit_group_checker
  import pbr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  issue_valid,
    input logic                  issue_ready,
    input logic                  stat_valid,
    input logic [     SEQ_W-1:0] stat_seq,
    input logic                  verdict_valid,
    input logic                  verdict_ready,
    input logic                  key_valid,
    input logic [     SEQ_W-1:0] key_seq,
    input logic                  cost_valid,
    input logic [     SEQ_W-1:0] cost_seq,
    input logic                  valid4,
    input logic [     SEQ_W-1:0] seq4,
    input logic                  valid7,
    input logic [     SEQ_W-1:0] seq7,
    input logic                  valid8,
    input logic [     SEQ_W-1:0] seq8,
    input logic                  account_we,
    input logic                  release_valid,
    input logic [NOTIONAL_W-1:0] release_notional,
    input logic [NOTIONAL_W-1:0] reserved,
    input logic [NOTIONAL_W-1:0] reserved_next,
    input logic                  probe4,
    input logic                  key_active,
    input logic                  key_control,
    input logic                  probe8,
    input logic                  commit,
    input logic                  book_take,
    input logic                  trader_we,
    input logic                  firm_we,
    input logic                  room_pass
);

  // Pipeline channels never stall
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_ready);

  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_ready);

  // Joins line up by sequence number
  a_stat_present :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid == valid8);

  a_stat_seq :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> stat_seq == seq8);

  a_key_present :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid == valid4);

  a_key_seq :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_seq == seq4);

  a_cost_present :
  assert property (@(posedge clk) disable iff (!rst_n) cost_valid == valid7);

  a_cost_seq :
  assert property (@(posedge clk) disable iff (!rst_n) cost_valid |-> cost_seq == seq7);

  // Reserved notional never wraps
  a_reserve_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      account_we && !release_valid |-> reserved_next >= reserved);

  a_release_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      account_we && release_valid |-> reserved_next <= reserved);

  a_release_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      account_we && release_valid |-> release_notional <= reserved);

  // A probe names no risk state, so no lookup, write or credit follows it
  a_probe_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) probe4 |-> !key_active && !key_control);

  a_probe_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe8 |-> !commit && !book_take && !account_we && !trader_we && !firm_we && !room_pass);

endmodule

bind pbr_commit_group pbr_commit_group_checker u_pbr_commit_group_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .issue_valid     (issue.valid),
    .issue_ready     (issue.ready),
    .stat_valid      (stat.valid),
    .stat_seq        (stat.data.seq),
    .verdict_valid   (verdict.valid),
    .verdict_ready   (verdict.ready),
    .key_valid       (key_valid),
    .key_seq         (key.seq),
    .cost_valid      (cost_valid),
    .cost_seq        (cost.seq),
    .valid4          (u_verdict.valid_q[4]),
    .seq4            (u_verdict.op_q[4].seq),
    .valid7          (u_verdict.valid_q[7]),
    .seq7            (u_verdict.op_q[7].seq),
    .valid8          (u_verdict.valid_q[8]),
    .seq8            (u_verdict.op_q[8].seq),
    .account_we      (u_exposure.account_we),
    .release_valid   (u_verdict.cost_q.release_valid),
    .release_notional(u_verdict.cost_q.release_notional),
    .reserved        (u_exposure.reserved),
    .reserved_next   (u_exposure.reserved_next),
    .probe4          (u_verdict.valid_q[4] && u_verdict.op_q[4].kind == pbr_pkg::OP_PROBE),
    .key_active      (key.active),
    .key_control     (key_control),
    .probe8          (u_verdict.valid_q[8] && u_verdict.op_q[8].kind == pbr_pkg::OP_PROBE),
    .commit          (commit),
    .book_take       (u_order_book.take),
    .trader_we       (u_hierarchy.u_trader.level_we),
    .firm_we         (u_hierarchy.u_firm.level_we),
    .room_pass       (room_pass)
);
