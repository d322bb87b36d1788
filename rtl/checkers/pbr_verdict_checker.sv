// =============================================================================
// pbr_verdict_checker.sv : verdict bitmap and detail field assertions
// =============================================================================

module pbr_verdict_checker
  import pbr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     verdict_valid,
    input verdict_t verdict_data,
    input logic     commit_valid,
    input op_kind_e commit_kind,
    input logic     commit
);

  logic order_kind;

  assign order_kind = verdict_data.kind inside {OP_NEW, OP_REPLACE, OP_CANCEL};

  // Bucket field follows RATE
  a_rate_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> (verdict_data.rate_fail != '0) == verdict_data.fail[CHK_RATE]);

  // Short-sale parts follow SHORT_SALE, and a bid is either usable or not
  a_short_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_data.fail[CHK_SHORT_SALE] |-> verdict_data.short_fail == '0);

  a_short_bid :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> !(verdict_data.short_fail[SHORT_AT_BID] &&
                          verdict_data.short_fail[SHORT_NO_BID]));

  // SELF_TRADE only on new orders and replaces, and only with the level table
  a_self_trade_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.fail[CHK_SELF_TRADE] |->
      STP_EN && verdict_data.kind inside {OP_NEW, OP_REPLACE});

  // Any failed check rejects an order message
  a_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && order_kind && !verdict_data.generated |->
      verdict_data.approve == (verdict_data.fail == '0));

  // ---------------------------------------------------------------------------
  // Probes and generated cancels
  // ---------------------------------------------------------------------------
  a_probe_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_kind == OP_PROBE |-> !commit);

  a_probe_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.kind == OP_PROBE |->
      !verdict_data.approve && verdict_data.fail == '0 && !verdict_data.generated);

  a_generated_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.generated |-> verdict_data.kind == OP_CANCEL);

  // Only a sent cancel is approved, and only in a killed scope
  a_generated_approve :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.generated |->
      verdict_data.approve == (verdict_data.gen_outcome == GEN_SENT));

  a_generated_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.generated && verdict_data.approve |->
      verdict_data.cancel_scope != '0);

  a_generated_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_data.generated |->
      verdict_data.fail == '0 && verdict_data.qty == '0 && verdict_data.price == '0);

endmodule

bind pbr_verdict pbr_verdict_checker u_pbr_verdict_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict_valid(verdict_valid),
    .verdict_data (verdict_data),
    .commit_valid (commit_valid),
    .commit_kind  (op.kind),
    .commit       (commit)
);
