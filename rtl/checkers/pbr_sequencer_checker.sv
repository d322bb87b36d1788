// =============================================================================
// pbr_sequencer_checker.sv : sequencer issue rule assertions
// =============================================================================

module pbr_sequencer_checker
  import pbr_pkg::*;
#(
    parameter int unsigned RESP_CREDIT_W = 4,
    parameter int unsigned AGE_W         = 5,
    parameter int unsigned AGE_LIMIT     = 16,
    parameter int unsigned WALK_WAIT_W   = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      enable,
    input logic                                      issue_valid,
    input logic                                      issue_ready,
    input logic [      SEQ_W-1:0]                    issue_seq,
    input logic [      SEQ_W-1:0]                    next_seq,
    input logic                                      pick_control,
    input logic                                      pick_report,
    input logic                                      pick_order,
    input logic                                      pick_walk,
    input logic                                      can_issue,
    input logic                                      control_ok,
    input logic                                      report_ok,
    input logic                                      report_held,
    input logic                                      control_held,
    input logic [    N_PORTS-1:0]                    order_grant,
    input logic [    N_PORTS-1:0]                    order_held,
    input logic [    N_PORTS-1:0][RESP_CREDIT_W-1:0] resp_credits,
    input logic [      AGE_W-1:0]                    report_age,
    input logic                                      report_urgent,
    input logic                                      report_half,
    input logic                                      any_order,
    input logic                                      walk_ok,
    input logic                                      walk_due,
    input logic                                      walk_cancel,
    input logic                                      walk_held,
    input logic [WALK_WAIT_W-1:0]                    walk_wait
);

  // Consumers never stall
  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_ready);

  // Nothing in reset or before init
  a_no_issue_disabled :
  assert property (@(posedge clk)
      !rst_n || !enable |-> !(pick_control || pick_report || pick_order || pick_walk));

  // One source per slot
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pick_control, pick_report, pick_order, pick_walk}
  ));

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) pick_order |-> $onehot(order_grant));

  // Control first
  a_control_first :
  assert property (@(posedge clk) disable iff (!rst_n) can_issue && control_ok |-> pick_control);

  // Report age bound
  a_report_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      can_issue && !control_ok && report_ok && report_age == AGE_W'(AGE_LIMIT) |-> pick_report);

  // Held ops stay back
  a_report_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pick_report |-> !report_held);

  a_control_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pick_control |-> !control_held);

  a_order_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pick_order |-> (order_grant & order_held)
      == '0);

  // Walker share: a due walker op goes after control and the report rules,
  // and a walker op goes whenever nothing else can
  a_walk_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      can_issue && !control_ok && walk_due && !(report_ok && report_urgent) |-> pick_walk);

  a_walk_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      can_issue && !control_ok && walk_ok && !report_ok && !any_order |-> pick_walk);

  // Due after three lost slots, or seven with the report queue over half
  a_walk_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_ok && walk_wait >= (report_half ? WALK_WAIT_W'(7) : WALK_WAIT_W'(3)) |-> walk_due);

  a_walk_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_due |-> walk_wait >= (report_half ? WALK_WAIT_W'(7) : WALK_WAIT_W'(3)));

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pick_walk && walk_cancel |-> !walk_held);

  a_walk_only_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n) pick_walk |-> walk_ok);

  // Response credits
  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_credits[p] <= RESP_CREDIT_W'(RESP_DEPTH));

    a_credit_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_order && order_grant[p] |-> resp_credits[p] != '0);
  end

  // Sequence numbers follow the issue slots
  logic             seen;
  logic [SEQ_W-1:0] last_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (issue_valid && issue_ready) begin
      seen     <= 1'b1;
      last_seq <= issue_seq;
    end
  end

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && seen |-> issue_seq == last_seq + 1'b1);

  a_next_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_control || pick_report || pick_order) |=> issue_valid && issue_seq == $past(
      next_seq
  ));

endmodule

bind pbr_sequencer pbr_sequencer_checker #(
    .RESP_CREDIT_W(RESP_CREDIT_W),
    .AGE_W        (AGE_W),
    .AGE_LIMIT    (AGE_LIMIT),
    .WALK_WAIT_W  (WALK_WAIT_W)
) u_pbr_sequencer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .issue_valid  (issue.valid),
    .issue_ready  (issue.ready),
    .issue_seq    (issue.data.seq),
    .next_seq     (next_seq),
    .pick_control (pick_control),
    .pick_report  (pick_report),
    .pick_order   (pick_order),
    .pick_walk    (pick_walk),
    .can_issue    (can_issue),
    .control_ok   (control_ok),
    .report_ok    (report_ok),
    .report_held  (report_held),
    .control_held (control_held),
    .order_grant  (order_grant),
    .order_held   (order_held),
    .resp_credits (resp_credits),
    .report_age   (report_age),
    .report_urgent(report_urgent),
    .report_half  (report_count > REPORT_COUNT_W'(REPORT_HALF)),
    .any_order    (any_order),
    .walk_ok      (walk_ok),
    .walk_due     (walk_due),
    .walk_cancel  (walk_cancel),
    .walk_held    (walk_held),
    .walk_wait    (walk_wait)
);
