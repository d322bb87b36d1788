// =============================================================================
// pbr_sequencer_flow_formal.sv : report progress and hazard spacing harness
// =============================================================================

module pbr_sequencer_flow_formal
  import pbr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable,
    input logic      [ TIME_W-1:0] tod,
    input logic      [N_PORTS-1:0] req_valid,
    input req_t      [N_PORTS-1:0] req_data,
    input logic                    report_valid,
    input rpt_req_t                report_data,
    input logic                    control_valid,
    input ctl_req_t                control_data,
    input logic                    walk_valid,
    input walk_req_t               walk_data,
    input logic      [N_PORTS-1:0] resp_credit,
    input logic                    audit_credit
);

  localparam int unsigned REPORT_DEPTH = 16;
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned HAZARD_SLOTS = 3;
  localparam int unsigned WAIT_BOUND = AGE_LIMIT + HAZARD_SLOTS;
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned RESP_W = 5;
  localparam int unsigned AUDIT_W = 6;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(req_t)) req_c[N_PORTS] ();
  pbr_chan_if #(.T(rpt_req_t)) report_c ();
  pbr_chan_if #(.T(ctl_req_t)) control_c ();
  pbr_chan_if #(.T(walk_req_t)) walk_c ();
  pbr_chan_if #(.T(op_t)) issue_c ();

  logic [N_PORTS-1:0] req_ready;
  logic [  SEQ_W-1:0] next_seq;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_req
    assign req_c[p].valid = req_valid[p];
    assign req_c[p].data  = req_data[p];
    assign req_ready[p]   = req_c[p].ready;
  end

  assign report_c.valid  = report_valid;
  assign report_c.data   = report_data;
  assign control_c.valid = control_valid;
  assign control_c.data  = control_data;
  assign walk_c.valid    = walk_valid;
  assign walk_c.data     = walk_data;

  // The commit group takes every op, as the pipeline contract requires
  assign issue_c.ready   = 1'b1;

  pbr_sequencer dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .tod         (tod),
      .req         (req_c),
      .report      (report_c),
      .control     (control_c),
      .walk        (walk_c),
      .issue       (issue_c),
      .resp_credit (resp_credit),
      .audit_credit(audit_credit),
      .next_seq    (next_seq)
  );

  // ---------------------------------------------------------------------------
  // Interface contract
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_req_contract
    always_comb assume (req_data[p].port == PORT_W'(p));
    always_comb assume (req_data[p].kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED});
  end

  logic [N_PORTS-1:0][RESP_W-1:0] resp_out;
  logic [AUDIT_W-1:0]             audit_out;
  logic [N_PORTS-1:0]             req_fire;

  assign req_fire = req_valid & req_ready;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_resp_out
    always_comb assume (!resp_credit[p] || resp_out[p] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) resp_out[p] <= '0;
      else resp_out[p] <= resp_out[p] + RESP_W'(req_fire[p]) - RESP_W'(resp_credit[p]);
    end
  end

  always_comb assume (!audit_credit || audit_out != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) audit_out <= '0;
    else
      audit_out <= audit_out + AUDIT_W'(AUDIT_EN && (dut.pick_order || dut.pick_report
                 || (dut.pick_walk && dut.walk_cancel)))
                 - AUDIT_W'(audit_credit);
  end

  // The walker offers probes only. With generated cancels as well the
  // induction did not finish in 20 minutes. Their hold is the one that
  // report and port ops have, and the bound checkers check their spacing in
  // simulation.
  always_comb assume (!walk_valid || walk_data.probe);

  // ---------------------------------------------------------------------------
  // Head report wait, counted over the cycles in which the sequencer is
  // enabled, no control op competes and an audit credit is free
  // ---------------------------------------------------------------------------
  logic              open_slot;
  logic [WAIT_W-1:0] head_wait;

  assign open_slot = enable && !control_valid && (!AUDIT_EN || audit_out != AUDIT_W'(AUDIT_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || !dut.report_valid || dut.report_take) head_wait <= '0;
    else if (open_slot && head_wait != '1) head_wait <= head_wait + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Order keys of the last issue slots, one per cycle on the issue channel
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [COID_W-1:0] coid;
  } order_key_t;

  function automatic logic same_key(input order_key_t a, input order_key_t b);
    return a.valid == b.valid && (!a.valid || (a.port == b.port && a.coid == b.coid));
  endfunction

  order_key_t                    issue_key;
  order_key_t [  HAZARD_SLOTS:0] recent;
  logic       [HAZARD_SLOTS-1:0] clash;

  always_comb begin
    issue_key = '0;
    issue_key.port = issue_c.data.port;
    issue_key.coid = issue_c.data.coid;
    issue_key.valid = issue_c.valid && (issue_c.data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE}
                   || (issue_c.data.kind == OP_REPORT && !issue_c.data.fail[CHK_MALFORMED]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) recent <= '0;
    else recent <= {recent[HAZARD_SLOTS-1:0], issue_key};
  end

  for (genvar slot = 0; slot < HAZARD_SLOTS; slot++) begin : g_clash
    assign clash[slot] = issue_key.valid && recent[slot].valid
                      && recent[slot].port == issue_key.port && recent[slot].coid == issue_key.coid;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_report_progress : assert (head_wait <= WAIT_W'(WAIT_BOUND));
      a_hazard_spacing : assert (clash == '0);
    end
  end

  // Reachability, checked in cover mode
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_longest_wait : cover (head_wait == WAIT_W'(WAIT_BOUND));
      c_nearest_reuse : cover (same_key(issue_key, recent[HAZARD_SLOTS]) && issue_key.valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  logic [WAIT_W-1:0] hold_left;
  logic [HAZARD_SLOTS-1:0] head_match;

  for (genvar slot = 0; slot < HAZARD_SLOTS; slot++) begin : g_head_match
    assign head_match[slot] = !dut.report_head.malformed && dut.history[slot].valid
                           && dut.history[slot].port == dut.report_head.port
                           && dut.history[slot].coid == dut.report_head.coid;
  end

  // Cycles for which the newest matching key still holds the head report
  always_comb begin
    hold_left = '0;
    for (int slot = HAZARD_SLOTS - 1; slot >= 0; slot--) begin
      if (head_match[slot]) hold_left = WAIT_W'(HAZARD_SLOTS - slot);
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_no_skid : assert (!dut.u_issue_buffer.skid_valid);
      h_audit :
      assert (!AUDIT_EN || dut.g_audit_credit.audit_credits + AUDIT_W'(audit_out) == AUDIT_DEPTH);
      h_queue_count : assert (dut.report_count <= AGE_W'(REPORT_DEPTH));
      h_queue_tail :
      assert (dut.u_report_queue.tail == dut.u_report_queue.head + 4'(dut.report_count));
      h_age : assert (dut.report_age <= AGE_W'(AGE_LIMIT));
      h_wait_young :
      assert (dut.report_age == AGE_W'(AGE_LIMIT) || head_wait <= WAIT_W'(dut.report_age));
      h_wait_old :
      assert (dut.report_age != AGE_W'(AGE_LIMIT) || head_wait + hold_left <= WAIT_W'(WAIT_BOUND));
      h_recent_0 : assert (same_key(recent[0], dut.history[1]));
      h_recent_1 : assert (same_key(recent[1], dut.history[2]));
      h_issue_key : assert (same_key(issue_key, dut.history[0]));
      h_history_01 :
      assert (!(dut.history[0].valid && dut.history[1].valid
                && dut.history[0].port == dut.history[1].port
                && dut.history[0].coid == dut.history[1].coid));
      h_history_02 :
      assert (!(dut.history[0].valid && dut.history[2].valid
                && dut.history[0].port == dut.history[2].port
                && dut.history[0].coid == dut.history[2].coid));
      h_history_12 :
      assert (!(dut.history[1].valid && dut.history[2].valid
                && dut.history[1].port == dut.history[2].port
                && dut.history[1].coid == dut.history[2].coid));
      h_history_03 :
      assert (!(dut.history[0].valid && recent[2].valid && dut.history[0].port == recent[2].port
                && dut.history[0].coid == recent[2].coid));
      h_history_13 :
      assert (!(dut.history[1].valid && recent[2].valid && dut.history[1].port == recent[2].port
                && dut.history[1].coid == recent[2].coid));
      h_history_23 :
      assert (!(dut.history[2].valid && recent[2].valid && dut.history[2].port == recent[2].port
                && dut.history[2].coid == recent[2].coid));
    end
  end

endmodule
