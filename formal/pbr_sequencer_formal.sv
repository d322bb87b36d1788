// =============================================================================
// pbr_sequencer_formal.sv : sequencer ordering and credit proof harness
// =============================================================================

module pbr_sequencer_formal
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
    input logic                    issue_ready,
    input logic      [N_PORTS-1:0] resp_credit,
    input logic                    audit_credit,
    input logic                    pick
);

  localparam int unsigned REPORT_DEPTH = 16;
  localparam int unsigned FLIGHT_W = 6;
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
  assign issue_c.ready   = issue_ready;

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

  // Ingress writes its own port index and an order kind into each request
  for (genvar p = 0; p < N_PORTS; p++) begin : g_req_contract
    always_comb assume (req_data[p].port == PORT_W'(p));
    always_comb assume (req_data[p].kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED});
  end

  // Response and audit buffers return a credit only for a record they hold
  logic [N_PORTS-1:0][RESP_W-1:0] resp_out;
  logic [AUDIT_W-1:0]             audit_out;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_resp_contract
    always_comb assume (!resp_credit[p] || resp_out[p] != '0);
  end
  always_comb assume (!audit_credit || audit_out != '0);

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  logic               issue_fire;
  logic               issue_order;
  logic               issue_report;
  logic               issue_control;
  logic [N_PORTS-1:0] req_fire;
  logic               report_fire;
  logic               control_fire;
  logic               takes_audit;

  assign issue_fire = issue_c.valid && issue_ready;
  assign issue_order = issue_fire && !issue_c.data.generated
                    && issue_c.data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED};
  assign issue_report = issue_fire && issue_c.data.kind == OP_REPORT;
  assign issue_control = issue_fire && issue_c.data.kind == OP_CONTROL;
  assign req_fire = req_valid & req_ready;
  assign report_fire = report_valid && report_c.ready;
  assign control_fire = control_valid && control_c.ready;
  assign takes_audit = AUDIT_EN && (dut.pick_order || dut.pick_report
                    || (dut.pick_walk && dut.walk_cancel));

  // ---------------------------------------------------------------------------
  // Ops in flight, accepted but not yet issued
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][FLIGHT_W-1:0] port_flight;
  logic [FLIGHT_W-1:0] report_flight;
  logic [FLIGHT_W-1:0] control_flight;
  logic [FLIGHT_W-1:0] buffer_flight;
  logic [N_PORTS-1:0] port_leaves;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_flight
    assign port_leaves[p] = issue_order && issue_c.data.port == PORT_W'(p);

    always_ff @(posedge clk) begin
      if (!rst_n) port_flight[p] <= '0;
      else port_flight[p] <= port_flight[p] + FLIGHT_W'(req_fire[p]) - FLIGHT_W'(port_leaves[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_flight  <= '0;
      control_flight <= '0;
      buffer_flight  <= '0;
    end else begin
      report_flight  <= report_flight + FLIGHT_W'(report_fire) - FLIGHT_W'(issue_report);
      control_flight <= control_flight + FLIGHT_W'(control_fire) - FLIGHT_W'(issue_control);
      buffer_flight  <= buffer_flight + FLIGHT_W'(dut.pick_any) - FLIGHT_W'(issue_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Credits in use
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < N_PORTS; p++) begin : g_resp_out
    always_ff @(posedge clk) begin
      if (!rst_n) resp_out[p] <= '0;
      else resp_out[p] <= resp_out[p] + RESP_W'(req_fire[p]) - RESP_W'(resp_credit[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) audit_out <= '0;
    else audit_out <= audit_out + AUDIT_W'(takes_audit) - AUDIT_W'(audit_credit);
  end

  // ---------------------------------------------------------------------------
  // Watched op: one arbitrary port request or report followed to the issue
  // channel. Ops of the same source ahead of it are counted down as they leave.
  // ---------------------------------------------------------------------------
  logic                      watching;
  logic                      watched_report;
  logic      [   PORT_W-1:0] watched_port;
  logic      [ FLIGHT_W-1:0] ahead;
  op_kind_e                  watched_kind;
  rpt_kind_e                 watched_report_kind;
  logic      [   COID_W-1:0] watched_coid;
  logic      [    QTY_W-1:0] watched_qty;
  logic      [ACCOUNT_W-1:0] watched_account;
  logic                      watched_malformed;
  logic                      watched_leaves;
  logic                      source_leaves;
  logic                      pick_request;
  logic      [   PORT_W-1:0] pick_port;

  always_comb begin
    pick_request = 1'b0;
    pick_port    = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      if (req_fire[p]) begin
        pick_request = 1'b1;
        pick_port    = PORT_W'(p);
      end
    end
  end

  assign source_leaves  = watched_report ? issue_report : port_leaves[watched_port];
  assign watched_leaves = watching && ahead == '0 && source_leaves;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching            <= 1'b0;
      watched_report      <= 1'b0;
      watched_port        <= '0;
      ahead               <= '0;
      watched_kind        <= OP_NONE;
      watched_report_kind <= RPT_NONE;
      watched_coid        <= '0;
      watched_qty         <= '0;
      watched_account     <= '0;
      watched_malformed   <= 1'b0;
    end else if (!watching && pick && pick_request) begin
      watching        <= 1'b1;
      watched_report  <= 1'b0;
      watched_port    <= pick_port;
      ahead           <= port_flight[pick_port] - FLIGHT_W'(port_leaves[pick_port]);
      watched_kind    <= req_data[pick_port].kind;
      watched_coid    <= req_data[pick_port].coid;
      watched_qty     <= req_data[pick_port].qty;
      watched_account <= req_data[pick_port].account;
    end else if (!watching && pick && report_fire) begin
      watching            <= 1'b1;
      watched_report      <= 1'b1;
      ahead               <= report_flight - FLIGHT_W'(issue_report);
      watched_kind        <= OP_REPORT;
      watched_report_kind <= report_data.rpt;
      watched_port        <= report_data.port;
      watched_coid        <= report_data.coid;
      watched_qty         <= report_data.qty;
      watched_malformed   <= report_data.malformed;
    end else if (watching && source_leaves) begin
      if (ahead == '0) watching <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence numbers
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) issued <= '0;
    else if (issue_fire) issued <= issued + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Nothing issued that was not accepted, nothing accepted that is lost
      a_report_counted : assert (!issue_report || report_flight != '0);
      a_control_counted : assert (!issue_control || control_flight != '0);
      a_control_flight : assert (control_flight <= FLIGHT_W'(2));
      a_report_flight : assert (report_flight <= FLIGHT_W'(REPORT_DEPTH + 2));
      a_buffer_flight : assert (buffer_flight <= FLIGHT_W'(2));
      a_issue_valid : assert (issue_c.valid == (buffer_flight != '0));

      // Watched op leaves in its place with its own fields
      a_watched_kind : assert (!watched_leaves || issue_c.data.kind == watched_kind);
      a_watched_port : assert (!watched_leaves || issue_c.data.port == watched_port);
      a_watched_coid : assert (!watched_leaves || issue_c.data.coid == watched_coid);
      a_watched_qty : assert (!watched_leaves || issue_c.data.qty == watched_qty);
      a_watched_account :
      assert (!watched_leaves || watched_report || issue_c.data.account == watched_account);
      a_watched_report_kind :
      assert (!watched_leaves || !watched_report || issue_c.data.rpt == watched_report_kind);
      a_watched_malformed :
      assert (!watched_leaves || !watched_report
              || issue_c.data.fail[CHK_MALFORMED] == watched_malformed);
      a_watched_held :
      assert (!watching || ahead < (watched_report ? report_flight : port_flight[watched_port]));

      // One sequence number per issued op, from zero after reset
      a_seq_step : assert (!issue_c.valid || issue_c.data.seq == issued);

      // Credits stay within the buffers they count
      a_audit_credit : assert (audit_out <= AUDIT_W'(AUDIT_DEPTH));
    end
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_props
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_port_counted : assert (!port_leaves[p] || port_flight[p] != '0);
        a_port_flight : assert (port_flight[p] <= FLIGHT_W'(2));
        a_resp_credit : assert (resp_out[p] <= RESP_W'(RESP_DEPTH));
      end
    end
  end

  // Reachability, checked in cover mode
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_port_watched :
      cover (watched_leaves && !watched_report && ahead == '0 && port_flight[watched_port] == FLIGHT_W'(2));
      c_report_watched : cover (watched_leaves && watched_report && report_flight > FLIGHT_W'(2));
      c_audit_spent : cover (audit_out == AUDIT_W'(AUDIT_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening: where each counted op sits inside the sequencer
  // ---------------------------------------------------------------------------
  localparam int unsigned QUEUE_PTR_W = $clog2(REPORT_DEPTH);

  logic                       main_valid;
  logic                       skid_valid;
  op_t                        main_op;
  op_t                        skid_op;
  logic     [QUEUE_PTR_W-1:0] queue_head;
  logic     [QUEUE_PTR_W-1:0] queue_tail;
  logic     [QUEUE_PTR_W-1:0] queue_slot;
  rpt_req_t                   queued;
  logic                       main_report;
  logic                       skid_report;
  logic                       main_control;
  logic                       skid_control;
  logic     [   FLIGHT_W-1:0] buffered_reports;
  op_t                        watched_slot;
  logic                       watched_queued;

  assign main_valid       = dut.u_issue_buffer.main_valid;
  assign skid_valid       = dut.u_issue_buffer.skid_valid;
  assign main_op          = dut.u_issue_buffer.main_data;
  assign skid_op          = dut.u_issue_buffer.skid_data;
  assign queue_head       = dut.u_report_queue.head;
  assign queue_tail       = dut.u_report_queue.tail;
  assign main_report      = main_valid && main_op.kind == OP_REPORT;
  assign skid_report      = skid_valid && skid_op.kind == OP_REPORT;
  assign main_control     = main_valid && main_op.kind == OP_CONTROL;
  assign skid_control     = skid_valid && skid_op.kind == OP_CONTROL;
  assign buffered_reports = FLIGHT_W'(main_report) + FLIGHT_W'(skid_report);

  function automatic logic from_port(input logic valid, input op_t op,
                                     input logic [PORT_W-1:0] port);
    return valid && !op.generated && op.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED}
        && op.port == port;
  endfunction

  // The watched op is in the issue buffer, or still in the report queue
  always_comb begin
    watched_queued = 1'b0;
    queue_slot     = '0;
    if (watched_report) begin
      watched_queued = ahead >= buffered_reports;
      watched_slot   = (ahead == '0 && main_report) ? main_op : skid_op;
      queue_slot     = queue_head + QUEUE_PTR_W'(ahead - buffered_reports);
    end else begin
      watched_slot = (ahead == '0 && from_port(main_valid, main_op, watched_port)) ? main_op :
          skid_op;
    end
  end

  assign queued = dut.u_report_queue.u_storage.mem[queue_slot];

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_skid : assert (!skid_valid || main_valid);
      h_buffer : assert (buffer_flight == FLIGHT_W'(main_valid) + FLIGHT_W'(skid_valid));
      h_queue_count : assert (FLIGHT_W'(dut.report_count) <= FLIGHT_W'(REPORT_DEPTH));
      h_queue_tail : assert (queue_tail == queue_head + QUEUE_PTR_W'(dut.report_count));
      h_report_flight : assert (report_flight == FLIGHT_W'(dut.report_count) + buffered_reports);
      h_control_flight :
      assert (control_flight == FLIGHT_W'(main_control) + FLIGHT_W'(skid_control));
      h_seq_count : assert (dut.seq_count == issued + SEQ_W'(buffer_flight));
      h_seq_following : assert (dut.seq_following == dut.seq_count + 1'b1);
      h_main_seq : assert (!main_valid || main_op.seq == issued);
      h_skid_seq : assert (!skid_valid || skid_op.seq == issued + 1'b1);
      h_audit :
      assert (!AUDIT_EN || dut.g_audit_credit.audit_credits + AUDIT_W'(audit_out) == AUDIT_DEPTH);
      h_watched_kind :
      assert (!watching || (watched_report ? watched_kind == OP_REPORT
                                           : watched_kind inside {OP_NEW, OP_CANCEL, OP_REPLACE,
                                                                  OP_MALFORMED}));
      h_watched_slot :
      assert (!watching || watched_queued
              || (watched_slot.coid == watched_coid && watched_slot.qty == watched_qty
                  && watched_slot.kind == watched_kind && watched_slot.port == watched_port
                  && (watched_report || watched_slot.account == watched_account)
                  && (!watched_report || (watched_slot.rpt == watched_report_kind
                      && watched_slot.fail[CHK_MALFORMED] == watched_malformed))));
      h_watched_queued :
      assert (!watching || !watched_queued
              || (queued.coid == watched_coid && queued.qty == watched_qty
                  && queued.port == watched_port && queued.rpt == watched_report_kind
                  && queued.malformed == watched_malformed));
    end
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_help
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_port_flight :
        assert (port_flight[p] == FLIGHT_W'(from_port(
            main_valid, main_op, PORT_W'(p)
        )) + FLIGHT_W'(from_port(
            skid_valid, skid_op, PORT_W'(p)
        )));
        h_resp : assert (dut.resp_credits[p] + RESP_W'(resp_out[p]) == RESP_W'(RESP_DEPTH));
      end
    end
  end

endmodule
