// =============================================================================
// pbr_sequencer.sv : op issue, credits and hazard hold
// =============================================================================

module pbr_sequencer
  import pbr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              enable,
    input logic [TIME_W-1:0] tod,

    // Sources
    pbr_chan_if.dst req[N_PORTS],
    pbr_chan_if.dst report,
    pbr_chan_if.dst control,
    pbr_chan_if.dst walk,

    // Issue channel, op valid at c2
    pbr_chan_if.src issue,

    // Credit returns
    input logic [N_PORTS-1:0] resp_credit,
    input logic               audit_credit,

    // Sequence number that the next issued op receives
    output logic [SEQ_W-1:0] next_seq
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned REPORT_DEPTH = 16;
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned REPORT_HALF = REPORT_DEPTH / 2;
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned HAZARD_SLOTS = 3;
  localparam int unsigned RESP_CREDIT_W = $clog2(RESP_DEPTH + 1);
  localparam int unsigned AUDIT_CREDIT_W = $clog2(AUDIT_DEPTH + 1);

  // Walker share: slots lost before the walker goes ahead of the ports
  localparam int unsigned WALK_SHARE = 4;
  localparam int unsigned WALK_SHARE_REPORT = 8;
  localparam int unsigned WALK_WAIT_W = $clog2(WALK_SHARE_REPORT);

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [COID_W-1:0] coid;
  } order_key_t;

  typedef order_key_t [HAZARD_SLOTS-1:0] key_history_t;

  function automatic logic key_held(input key_history_t recent, input logic [PORT_W-1:0] port,
                                    input logic [COID_W-1:0] coid);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < HAZARD_SLOTS; slot++) begin
      if (recent[slot].valid && recent[slot].port == port && recent[slot].coid == coid) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] request_valid;
  req_t               request       [N_PORTS];
  logic [N_PORTS-1:0] order_grant;
  logic               pick_order;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign request_valid[p] = req[p].valid;
    assign request[p]       = req[p].data;
    assign req[p].ready     = pick_order & order_grant[p];
  end

  // ---------------------------------------------------------------------------
  // Report queue
  // ---------------------------------------------------------------------------
  // The queue sits on this side of the report channel so that its fill and
  // the age of its head are known where the issue order is decided.
  logic                          report_room;
  logic                          report_valid;
  logic                          report_take;
  rpt_req_t                      report_head;
  logic     [REPORT_COUNT_W-1:0] report_count;

  pbr_fifo #(
      .T    (rpt_req_t),
      .DEPTH(REPORT_DEPTH)
  ) u_report_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report.valid && report.ready),
      .in_ready (report_room),
      .in_data  (report.data),
      .out_valid(report_valid),
      .out_ready(report_take),
      .out_data (report_head),
      .count    (report_count)
  );

  assign report.ready = rst_n && report_room;

  // Head age
  logic [AGE_W-1:0] report_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_age <= '0;
    end else if (!report_valid || report_take) begin
      report_age <= '0;
    end else if (report_age != AGE_W'(AGE_LIMIT)) begin
      report_age <= report_age + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][RESP_CREDIT_W-1:0] resp_credits;
  logic                                  audit_ok;
  logic                                  pick_report;
  logic                                  pick_walk;
  logic                                  walk_cancel;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_resp_credit
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        resp_credits[p] <= RESP_CREDIT_W'(RESP_DEPTH);
      end else begin
        resp_credits[p] <= resp_credits[p] + RESP_CREDIT_W'(resp_credit[p])
                         - RESP_CREDIT_W'(req[p].ready);
      end
    end
  end

  if (AUDIT_EN) begin : g_audit_credit
    logic [AUDIT_CREDIT_W-1:0] audit_credits;
    logic                      takes_audit;

    assign takes_audit = pick_order || pick_report || (pick_walk && walk_cancel);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        audit_credits <= AUDIT_CREDIT_W'(AUDIT_DEPTH);
      end else begin
        audit_credits <= audit_credits + AUDIT_CREDIT_W'(audit_credit)
                       - AUDIT_CREDIT_W'(takes_audit);
      end
    end
    assign audit_ok = (audit_credits != '0);
  end else begin : g_no_audit_credit
    // Credit returns are tied off when the audit stream is not built
    logic unused_audit_credit;
    assign unused_audit_credit = audit_credit;
    assign audit_ok            = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Hazard hold
  // ---------------------------------------------------------------------------
  key_history_t               history;
  logic         [N_PORTS-1:0] order_held;
  logic                       report_held;
  logic                       control_held;
  logic                       walk_held;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_hold
    assign order_held[p] = (request[p].kind != OP_MALFORMED) && key_held(
        history, PORT_W'(p), request[p].coid
    );
  end

  assign report_held = !report_head.malformed && key_held(
      history, report_head.port, report_head.coid
  );
  assign control_held = (control.data.ctl == CTL_READ_ORDER) && key_held(
      history, control.data.port, control.data.coid
  );

  // A generated cancel is held like a strategy op, a probe names no order
  assign walk_cancel = !walk.data.probe;
  assign walk_held = walk_cancel && key_held(history, walk.data.port, walk.data.coid);

  // ---------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------
  logic               issue_room;
  logic               can_issue;
  logic [N_PORTS-1:0] order_ok;
  logic               any_order;
  logic               control_ok;
  logic               report_ok;
  logic               report_urgent;
  logic               report_first;
  logic               last_was_report;
  logic               walk_ok;
  logic               walk_due;
  logic               pick_control;
  logic               pick_any;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_order_ok
    assign order_ok[p] = request_valid[p] && !order_held[p] && (resp_credits[p] != '0) && audit_ok;
  end

  assign can_issue = rst_n && enable && issue_room;
  assign any_order = |order_ok;
  assign control_ok = control.valid && !control_held;
  assign report_ok = report_valid && !report_held && audit_ok;
  assign walk_ok = walk.valid && !walk_held && (!walk_cancel || audit_ok);

  // Report priority
  assign report_urgent = (report_age == AGE_W'(AGE_LIMIT))
                      || (report_count > REPORT_COUNT_W'(REPORT_HALF) && !last_was_report);
  assign report_first = !any_order || report_urgent;

  // Control first, then the report rules, then a walker op that is due, then
  // the ports, then any report, and the walker last
  assign pick_control = can_issue && control_ok;
  assign pick_report = can_issue && !control_ok && report_ok && (report_urgent
                    || (!any_order && !walk_due));
  assign pick_walk = can_issue && !control_ok && walk_ok && !(report_ok && report_urgent)
                  && (walk_due || (!any_order && !report_ok));
  assign pick_order = can_issue && !control_ok && !(report_ok && report_first) && !walk_due
                   && any_order;
  assign pick_any = pick_control || pick_report || pick_walk || pick_order;

  assign control.ready = pick_control;
  assign report_take = pick_report;
  assign walk.ready = pick_walk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_was_report <= 1'b0;
    end else begin
      last_was_report <= pick_report;
    end
  end

  // Walker share
  // Slots in which the walker had an issuable op and another source went.
  // The walker is due after three of them, or seven while the report queue
  // is more than half full.
  logic [WALK_WAIT_W-1:0] walk_wait;

  assign walk_due = walk_ok && (walk_wait >= ((report_count > REPORT_COUNT_W'(REPORT_HALF)) ?
      WALK_WAIT_W'(WALK_SHARE_REPORT - 1) : WALK_WAIT_W'(WALK_SHARE - 1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_wait <= '0;
    end else if (pick_walk) begin
      walk_wait <= '0;
    end else if (can_issue && walk_ok && walk_wait != WALK_WAIT_W'(WALK_SHARE_REPORT - 1)) begin
      walk_wait <= walk_wait + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin over ports
  // ---------------------------------------------------------------------------
  logic [ PORT_W-1:0] last_port;
  logic [N_PORTS-1:0] after_last;
  logic [N_PORTS-1:0] upper_ok;
  logic [N_PORTS-1:0] search;
  logic [ PORT_W-1:0] grant_port;

  assign after_last  = ~((N_PORTS'(2) << last_port) - 1'b1);

  assign upper_ok    = order_ok & after_last;
  assign search      = (upper_ok != '0) ? upper_ok : order_ok;
  assign order_grant = search & (~search + 1'b1);

  always_comb begin
    grant_port = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      if (order_grant[p]) grant_port = grant_port | PORT_W'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_port <= PORT_W'(N_PORTS - 1);
    end else if (pick_order) begin
      last_port <= grant_port;
    end
  end

  // ---------------------------------------------------------------------------
  // Key history, one entry per issue slot
  // ---------------------------------------------------------------------------
  order_key_t issued_key;
  req_t       granted;

  always_comb begin
    granted = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      if (order_grant[p]) granted = granted | request[p];
    end
  end

  always_comb begin
    issued_key = '0;
    if (pick_order) begin
      issued_key.valid = (granted.kind != OP_MALFORMED);
      issued_key.port  = grant_port;
      issued_key.coid  = granted.coid;
    end else if (pick_report) begin
      issued_key.valid = !report_head.malformed;
      issued_key.port  = report_head.port;
      issued_key.coid  = report_head.coid;
    end else if (pick_walk) begin
      issued_key.valid = walk_cancel;
      issued_key.port  = walk.data.port;
      issued_key.coid  = walk.data.coid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= {history[HAZARD_SLOTS-2:0], issued_key};
    end
  end

  // ---------------------------------------------------------------------------
  // Op assembly
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] seq_count;
  op_t              op;

  always_comb begin
    op     = '0;
    op.seq = seq_count;
    op.now = tod;
    if (pick_control) begin
      op.kind     = OP_CONTROL;
      op.ctl      = control.data.ctl;
      op.port     = control.data.port;
      op.account  = control.data.account;
      op.trader   = control.data.trader;
      op.firm     = control.data.firm;
      op.sym_key  = control.data.sym_key;
      op.coid     = control.data.coid;
      op.position = control.data.position;
      op.hash     = control.data.hash;
    end else if (pick_report) begin
      op.kind                = OP_REPORT;
      op.rpt                 = report_head.rpt;
      op.port                = report_head.port;
      op.coid                = report_head.coid;
      op.qty                 = report_head.qty;
      op.hash.book0          = report_head.hash.book0;
      op.hash.book1          = report_head.hash.book1;
      op.fail[CHK_MALFORMED] = report_head.malformed;
    end else if (pick_walk && !walk_cancel) begin
      op.kind       = OP_PROBE;
      op.probe_cam  = walk.data.cam;
      op.hash.book0 = walk.data.bucket;
      op.hash.book1 = walk.data.bucket;
    end else if (pick_walk) begin
      op.kind       = OP_CANCEL;
      op.generated  = 1'b1;
      op.port       = walk.data.port;
      op.coid       = walk.data.coid;
      op.hash.book0 = walk.data.book0;
      op.hash.book1 = walk.data.book1;
    end else begin
      op.kind         = granted.kind;
      op.port         = granted.port;
      op.session      = granted.session;
      op.account      = granted.account;
      op.trader       = granted.trader;
      op.side         = granted.side;
      op.locate       = granted.locate;
      op.short_exempt = granted.short_exempt;
      op.sym_key      = granted.sym_key;
      op.coid         = granted.coid;
      op.qty          = granted.qty;
      op.price        = granted.price;
      op.fail         = granted.fail;
      op.hash         = granted.hash;
    end
  end

  // Sequence number
  // The incremented value is held in its own register and its adder output
  // is kept, because synthesis otherwise folds the late pick into the
  // increment's carry chain.
  logic [SEQ_W-1:0] seq_following;
  (* keep *)logic [SEQ_W-1:0] seq_after_following;

  assign seq_after_following = seq_following + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_count     <= '0;
      seq_following <= SEQ_W'(1);
    end else if (pick_any) begin
      seq_count     <= seq_following;
      seq_following <= seq_after_following;
    end
  end

  assign next_seq = seq_count;

  // ---------------------------------------------------------------------------
  // Issue buffer
  // ---------------------------------------------------------------------------
  pbr_eb2 #(
      .T(op_t)
  ) u_issue_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_any),
      .in_ready (issue_room),
      .in_data  (op),
      .out_valid(issue.valid),
      .out_ready(issue.ready),
      .out_data (issue.data)
  );

endmodule
