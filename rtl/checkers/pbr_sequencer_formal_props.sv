// =============================================================================
// pbr_sequencer_formal_props.sv : sequencer ordering, credit and progress twins
// =============================================================================

module pbr_sequencer_formal_props
  import pbr_pkg::*;
#(
    parameter int unsigned REPORT_DEPTH = 16,
    parameter int unsigned AGE_LIMIT    = 16,
    parameter int unsigned HAZARD_SLOTS = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   can_issue,
    input logic     [N_PORTS-1:0] request_valid,
    input req_t                   request        [N_PORTS],
    input logic     [N_PORTS-1:0] order_grant,
    input logic                   pick_order,
    input logic                   pick_report,
    input logic                   pick_walk,
    input logic                   walk_cancel,
    input logic                   pick_any,
    input logic                   report_in_valid,
    input logic                   report_in_ready,
    input rpt_req_t               report_in_data,
    input logic                   control_valid,
    input logic                   control_ready,
    input logic                   audit_ok,
    input logic                   report_valid,
    input logic                   report_take,
    input logic                   issue_valid,
    input logic                   issue_ready,
    // Whole records come in, and only their identifying fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                    issue_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [N_PORTS-1:0] resp_credit,
    input logic                   audit_credit
);

  localparam int unsigned PORT_SLOTS = 4;
  localparam int unsigned REPORT_SLOTS = 32;
  localparam int unsigned WAIT_BOUND = AGE_LIMIT + HAZARD_SLOTS;
  localparam int unsigned COUNT_W = 8;

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  logic               issue_fire;
  logic               issue_report;
  logic               issue_control;
  logic [N_PORTS-1:0] req_fire;
  logic [N_PORTS-1:0] port_leaves;
  logic               report_in_fire;
  logic               control_fire;

  assign issue_fire     = issue_valid && issue_ready;
  assign issue_report   = issue_fire && issue_data.kind == OP_REPORT;
  assign issue_control  = issue_fire && issue_data.kind == OP_CONTROL;
  assign req_fire       = request_valid & order_grant & {N_PORTS{pick_order}};
  assign report_in_fire = report_in_valid && report_in_ready;
  assign control_fire   = control_valid && control_ready;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_leaves
    assign port_leaves[p] = issue_fire && issue_data.port == PORT_W'(p) && !issue_data.generated
                         && issue_data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED};
  end

  // ---------------------------------------------------------------------------
  // Accepted requests per port, in acceptance order
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    req_t               slots  [PORT_SLOTS];
    logic [        1:0] head;
    logic [        1:0] tail;
    logic [COUNT_W-1:0] count;
    /* verilator lint_off UNUSEDSIGNAL */
    req_t               oldest;
    /* verilator lint_on UNUSEDSIGNAL */

    assign oldest = slots[head];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head  <= '0;
        tail  <= '0;
        count <= '0;
      end else begin
        if (req_fire[p]) begin
          slots[tail] <= request[p];
          tail        <= tail + 1'b1;
        end
        if (port_leaves[p]) head <= head + 1'b1;
        count <= count + COUNT_W'(req_fire[p]) - COUNT_W'(port_leaves[p]);
      end
    end

    // Nothing issued that was not accepted, in acceptance order
    a_port_counted :
    assert property (@(posedge clk) disable iff (!rst_n) port_leaves[p] |-> count != '0);

    a_port_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_leaves[p] |-> issue_data.kind == oldest.kind && issue_data.coid == oldest.coid
        && issue_data.qty == oldest.qty && issue_data.account == oldest.account
        && issue_data.trader == oldest.trader);

    a_port_flight :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(2));
  end

  // ---------------------------------------------------------------------------
  // Accepted reports, in acceptance order
  // ---------------------------------------------------------------------------
  rpt_req_t               report_slots  [REPORT_SLOTS];
  logic     [        4:0] report_head;
  logic     [        4:0] report_tail;
  logic     [COUNT_W-1:0] report_count;
  /* verilator lint_off UNUSEDSIGNAL */
  rpt_req_t               report_oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [COUNT_W-1:0] control_count;
  logic     [COUNT_W-1:0] buffer_count;

  assign report_oldest = report_slots[report_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_head   <= '0;
      report_tail   <= '0;
      report_count  <= '0;
      control_count <= '0;
      buffer_count  <= '0;
    end else begin
      if (report_in_fire) begin
        report_slots[report_tail] <= report_in_data;
        report_tail               <= report_tail + 1'b1;
      end
      if (issue_report) report_head <= report_head + 1'b1;
      report_count  <= report_count + COUNT_W'(report_in_fire) - COUNT_W'(issue_report);
      control_count <= control_count + COUNT_W'(control_fire) - COUNT_W'(issue_control);
      buffer_count  <= buffer_count + COUNT_W'(pick_any) - COUNT_W'(issue_fire);
    end
  end

  a_report_counted :
  assert property (@(posedge clk) disable iff (!rst_n) issue_report |-> report_count != '0);

  a_report_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_report |-> issue_data.rpt == report_oldest.rpt && issue_data.port == report_oldest.port
      && issue_data.coid == report_oldest.coid && issue_data.qty == report_oldest.qty
      && issue_data.fail[CHK_MALFORMED] == report_oldest.malformed);

  a_report_flight :
  assert property (@(posedge clk) disable iff (!rst_n) report_count <= COUNT_W'(REPORT_DEPTH + 2));

  a_control_counted :
  assert property (@(posedge clk) disable iff (!rst_n) issue_control |-> control_count != '0);

  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count <= COUNT_W'(2) && issue_valid == (buffer_count != '0));

  // ---------------------------------------------------------------------------
  // Sequence numbers count the issued ops from reset
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) issued <= '0;
    else if (issue_fire) issued <= issued + 1'b1;
  end

  a_seq_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_data.seq == issued);

  // ---------------------------------------------------------------------------
  // Credits in use never exceed the buffers they count
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][COUNT_W-1:0] resp_out;
  logic [COUNT_W-1:0] audit_out;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_resp
    always_ff @(posedge clk) begin
      if (!rst_n) resp_out[p] <= '0;
      else resp_out[p] <= resp_out[p] + COUNT_W'(req_fire[p]) - COUNT_W'(resp_credit[p]);
    end

    a_resp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) resp_out[p] <= COUNT_W'(RESP_DEPTH));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) audit_out <= '0;
    else
      audit_out <= audit_out + COUNT_W'(AUDIT_EN && (pick_order || pick_report
                 || (pick_walk && walk_cancel)))
                 - COUNT_W'(AUDIT_EN && audit_credit);
  end

  a_audit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) audit_out <= COUNT_W'(AUDIT_DEPTH));

  // ---------------------------------------------------------------------------
  // Head report leaves within the bound, counted over open issue slots
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] head_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !report_valid || report_take) head_wait <= '0;
    else if (can_issue && !control_valid && audit_ok) head_wait <= head_wait + 1'b1;
  end

  a_report_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && head_wait == COUNT_W'(WAIT_BOUND) && can_issue && !control_valid && audit_ok
      |-> report_take);

  // ---------------------------------------------------------------------------
  // No two ops on one order within the hazard window at the issue channel
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [COID_W-1:0] coid;
  } order_key_t;

  order_key_t                    issue_key;
  order_key_t [HAZARD_SLOTS-1:0] recent;
  logic       [HAZARD_SLOTS-1:0] clash;

  always_comb begin
    issue_key.valid = issue_valid && (issue_data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE}
                   || (issue_data.kind == OP_REPORT && !issue_data.fail[CHK_MALFORMED]));
    issue_key.port = issue_data.port;
    issue_key.coid = issue_data.coid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) recent <= '0;
    else recent <= {recent[HAZARD_SLOTS-2:0], issue_key};
  end

  for (genvar slot = 0; slot < HAZARD_SLOTS; slot++) begin : g_clash
    assign clash[slot] = recent[slot].valid && recent[slot].port == issue_key.port
                      && recent[slot].coid == issue_key.coid;
  end

  a_hazard_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue_key.valid |-> clash == '0);

endmodule

bind pbr_sequencer pbr_sequencer_formal_props u_pbr_sequencer_formal_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .can_issue      (can_issue),
    .request_valid  (request_valid),
    .request        (request),
    .order_grant    (order_grant),
    .pick_order     (pick_order),
    .pick_report    (pick_report),
    .pick_walk      (pick_walk),
    .walk_cancel    (walk_cancel),
    .pick_any       (pick_any),
    .report_in_valid(report.valid),
    .report_in_ready(report.ready),
    .report_in_data (report.data),
    .control_valid  (control.valid),
    .control_ready  (control.ready),
    .audit_ok       (audit_ok),
    .report_valid   (report_valid),
    .report_take    (report_take),
    .issue_valid    (issue.valid),
    .issue_ready    (issue.ready),
    .issue_data     (issue.data),
    .resp_credit    (resp_credit),
    .audit_credit   (audit_credit)
);
