// =============================================================================
// tb_sequencer.sv : sequencer and report ingest unit testbench
// =============================================================================

module tb_sequencer;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Rules under test
  // ---------------------------------------------------------------------------
  localparam int REPORT_DEPTH = 16;
  localparam int REPORT_HALF = 8;
  localparam int AGE_LIMIT = 16;
  localparam int HOLD_SLOTS = 3;
  localparam int WALK_SHARE = 4;
  localparam int WALK_SHARE_REPORT = 8;
  localparam int WATCHDOG = 400000;

  typedef enum int {
    SRC_NONE,
    SRC_CONTROL,
    SRC_REPORT,
    SRC_ORDER,
    SRC_WALK
  } source_e;

  typedef struct {
    bit        valid;
    int        port;
    bit [31:0] coid;
  } order_key_t;

  // ---------------------------------------------------------------------------
  // Reference model of the issue rules
  // ---------------------------------------------------------------------------
  class sequencer_model;
    int                resp_credits    [   N_PORTS];
    int                audit_credits;
    rpt_req_t          queue           [         $];
    int                age;
    bit                last_was_report;
    int                last_port;
    bit         [31:0] seq;
    order_key_t        history         [HOLD_SLOTS];
    int                walk_wait;
    bit                walk_ok;
    int                walk_held_count;

    // Outcome of the last pick
    source_e           source;
    int                port;
    op_t               op;
    int                held_count;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (resp_credits[p]) resp_credits[p] = RESP_DEPTH;
      audit_credits = AUDIT_DEPTH;
      queue.delete();
      age             = 0;
      last_was_report = 0;
      last_port       = N_PORTS - 1;
      seq             = 0;
      foreach (history[i]) history[i].valid = 0;
      held_count = 0;
      walk_wait  = 0;
      walk_ok    = 0;
      walk_held_count = 0;
    endfunction

    function bit hit(int key_port, bit [31:0] key_coid);
      foreach (history[i]) begin
        if (history[i].valid && history[i].port == key_port && history[i].coid == key_coid) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function bit audit_ok();
      return !AUDIT_EN || audit_credits > 0;
    endfunction

    // Choose the op of this cycle
    function void pick(bit enable, logic [N_PORTS-1:0] head_valid, req_t heads[N_PORTS],
                       bit control_valid, ctl_req_t control, bit walk_valid, walk_req_t walk,
                       bit [TIME_W-1:0] now);
      bit order_ok[N_PORTS];
      bit any_order;
      bit control_ok;
      bit report_ok;
      bit report_urgent;
      bit walk_due;

      any_order = 0;
      for (int p = 0; p < N_PORTS; p++) begin
        bit held;
        held = heads[p].kind != OP_MALFORMED && hit(p, heads[p].coid);
        if (head_valid[p] && held) held_count++;
        order_ok[p] = head_valid[p] && !held && resp_credits[p] > 0 && audit_ok();
        if (order_ok[p]) any_order = 1;
      end
      control_ok = control_valid &&
          !(control.ctl == CTL_READ_ORDER && hit(int'(control.port), control.coid));
      report_ok = queue.size() > 0 && audit_ok() &&
          !(!queue[0].malformed && hit(int'(queue[0].port), queue[0].coid));
      report_urgent = age >= AGE_LIMIT || (queue.size() > REPORT_HALF && !last_was_report);

      // Walker: a cancel is held and needs an audit credit, a probe neither
      walk_ok = walk_valid && (walk.probe || (!hit(int'(walk.port), walk.coid) && audit_ok()));
      if (walk_valid && !walk.probe && hit(int'(walk.port), walk.coid)) walk_held_count++;
      walk_due = walk_ok &&
          walk_wait >= ((queue.size() > REPORT_HALF) ? WALK_SHARE_REPORT - 1 : WALK_SHARE - 1);

      source = SRC_NONE;
      port = 0;
      if (enable) begin
        if (control_ok) begin
          source = SRC_CONTROL;
        end else if (report_ok && report_urgent) begin
          source = SRC_REPORT;
        end else if (walk_due) begin
          source = SRC_WALK;
        end else if (any_order) begin
          source = SRC_ORDER;
          for (int step = 1; step <= N_PORTS; step++) begin
            int candidate;
            candidate = (last_port + step) % N_PORTS;
            if (order_ok[candidate]) begin
              port = candidate;
              break;
            end
          end
        end else if (report_ok) begin
          source = SRC_REPORT;
        end else if (walk_ok) begin
          source = SRC_WALK;
        end
      end

      // Expected op
      op     = '0;
      op.seq = seq;
      op.now = now;
      case (source)
        SRC_CONTROL: begin
          op.kind     = OP_CONTROL;
          op.ctl      = control.ctl;
          op.port     = control.port;
          op.account  = control.account;
          op.trader   = control.trader;
          op.firm     = control.firm;
          op.sym_key  = control.sym_key;
          op.coid     = control.coid;
          op.position = control.position;
          op.hash     = control.hash;
        end
        SRC_REPORT: begin
          op.kind       = OP_REPORT;
          op.rpt        = queue[0].rpt;
          op.port       = queue[0].port;
          op.coid       = queue[0].coid;
          op.qty        = queue[0].qty;
          op.hash.book0 = queue[0].hash.book0;
          op.hash.book1 = queue[0].hash.book1;
          op.fail[0]    = queue[0].malformed;
        end
        SRC_ORDER: begin
          op.kind    = heads[port].kind;
          op.port    = heads[port].port;
          op.session = heads[port].session;
          op.account = heads[port].account;
          op.trader  = heads[port].trader;
          op.side    = heads[port].side;
          op.locate  = heads[port].locate;
          op.sym_key = heads[port].sym_key;
          op.coid    = heads[port].coid;
          op.qty     = heads[port].qty;
          op.price   = heads[port].price;
          op.fail    = heads[port].fail;
          op.hash    = heads[port].hash;
        end
        SRC_WALK: begin
          if (walk.probe) begin
            op.kind       = OP_PROBE;
            op.probe_cam  = walk.cam;
            op.hash.book0 = walk.bucket;
            op.hash.book1 = walk.bucket;
          end else begin
            op.kind       = OP_CANCEL;
            op.generated  = 1;
            op.port       = walk.port;
            op.coid       = walk.coid;
            op.hash.book0 = walk.book0;
            op.hash.book1 = walk.book1;
          end
        end
        default: ;
      endcase
    endfunction

    // Advance to the next cycle
    function void update(logic [N_PORTS-1:0] resp_pulse, bit audit_pulse, bit pushed,
                         rpt_req_t push_data, bit enable);
      order_key_t key;
      bit popped;
      key.valid = 0;
      key.port  = 0;
      key.coid  = 0;
      popped    = 0;
      case (source)
        SRC_ORDER: begin
          resp_credits[port]--;
          if (AUDIT_EN) audit_credits--;
          key.valid = op.kind != OP_MALFORMED;
          key.port  = port;
          key.coid  = op.coid;
        end
        SRC_REPORT: begin
          if (AUDIT_EN) audit_credits--;
          key.valid = !queue[0].malformed;
          key.port  = int'(queue[0].port);
          key.coid  = queue[0].coid;
          void'(queue.pop_front());
          popped = 1;
        end
        SRC_WALK: begin
          if (op.generated) begin
            if (AUDIT_EN) audit_credits--;
            key.valid = 1;
            key.port  = int'(op.port);
            key.coid  = op.coid;
          end
        end
        default: ;
      endcase

      // Slots that the walker could have taken and lost
      if (source == SRC_WALK) walk_wait = 0;
      else if (enable && walk_ok && walk_wait < WALK_SHARE_REPORT - 1) walk_wait++;

      if (source != SRC_NONE) seq++;
      if (source == SRC_ORDER) last_port = port;
      last_was_report = (source == SRC_REPORT);
      for (int i = HOLD_SLOTS - 1; i > 0; i--) history[i] = history[i-1];
      history[0] = key;

      for (int p = 0; p < N_PORTS; p++) begin
        if (resp_pulse[p]) resp_credits[p]++;
      end
      if (AUDIT_EN && audit_pulse) audit_credits++;

      // The head ages while it waits, and a new head starts at zero
      if (popped || queue.size() == 0) age = 0;
      else age++;
      if (pushed) queue.push_back(push_data);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic                    enable;
  logic      [ TIME_W-1:0] tod;
  logic                    s_tvalid;
  logic                    s_tready;
  logic      [  RPT_W-1:0] s_tdata;
  logic      [N_PORTS-1:0] resp_credit;
  logic                    audit_credit;
  logic      [  SEQ_W-1:0] next_seq;

  logic      [N_PORTS-1:0] req_valid;
  req_t                    req_data      [N_PORTS];
  logic      [N_PORTS-1:0] req_ready;
  logic                    control_valid;
  ctl_req_t                control_data;
  logic                    walk_valid;
  walk_req_t               walk_data;

  pbr_chan_if #(.T(req_t)) req_c[N_PORTS] ();
  pbr_chan_if #(.T(rpt_req_t)) report_c ();
  pbr_chan_if #(.T(ctl_req_t)) control_c ();
  pbr_chan_if #(.T(walk_req_t)) walk_c ();
  pbr_chan_if #(.T(op_t)) issue_c ();

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign req_c[p].valid = req_valid[p];
    assign req_c[p].data  = req_data[p];
    assign req_ready[p]   = req_c[p].ready;
  end

  assign control_c.valid = control_valid;
  assign control_c.data  = control_data;
  assign walk_c.valid    = walk_valid;
  assign walk_c.data     = walk_data;
  assign issue_c.ready   = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pbr_report_ingest u_report_ingest (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (enable),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata (s_tdata),
      .report  (report_c)
  );

  pbr_sequencer u_sequencer (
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
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int    orders_per_port;
  int    order_gap_percent;
  int    reports_total;
  int    report_gap_min;
  int    report_gap_max;
  int    controls_total;
  int    control_gap_percent;
  int    credit_delay_min;
  int    credit_delay_max;
  int    coid_pool;
  int    hold_resp_from;
  int    hold_resp_until;
  int    hold_audit_from;
  int    hold_audit_until;
  int    enable_cycle;
  int    walks_total;
  int    walk_gap_percent;
  int    walk_probe_percent;

  function automatic bit [31:0] random_range(int low, int high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  req_t                  port_queue     [N_PORTS] [$];
  logic      [RPT_W-1:0] report_records [      $];
  rpt_req_t              report_expected[      $];
  ctl_req_t              control_queue  [      $];
  walk_req_t             walk_queue     [      $];
  int                    report_wait;

  function automatic bit [31:0] pick_coid();
    return (coid_pool > 0) ? random_range(1, coid_pool) : $urandom;
  endfunction

  function automatic req_t make_request(int p, op_kind_e kind, bit [31:0] coid);
    req_t r;
    r            = '0;
    r.kind       = kind;
    r.port       = PORT_W'(p);
    r.session    = SESSION_W'($urandom);
    r.account    = ACCOUNT_W'($urandom);
    r.trader     = TRADER_W'($urandom);
    r.side       = side_e'(2'($urandom % 3));
    r.locate     = 1'($urandom);
    r.sym_key    = {$urandom, $urandom};
    r.coid       = coid;
    r.qty        = QTY_W'($urandom);
    r.price      = PRICE_W'({$urandom, $urandom});
    r.fail       = ($urandom % 4 == 0) ? check_map_t'($urandom) : '0;
    r.hash.book0 = BOOK_BKT_W'($urandom);
    r.hash.book1 = BOOK_BKT_W'($urandom);
    r.hash.pair0 = PAIR_BKT_W'($urandom);
    r.hash.pair1 = PAIR_BKT_W'($urandom);
    r.hash.sym0  = SYM_WAY_W'($urandom);
    r.hash.sym1  = SYM_WAY_W'($urandom);
    if (kind == OP_MALFORMED) r.fail = 32'h1;
    return r;
  endfunction

  function automatic op_kind_e random_kind();
    int roll;
    roll = $urandom % 10;
    if (roll < 5) return OP_NEW;
    if (roll < 7) return OP_CANCEL;
    if (roll < 9) return OP_REPLACE;
    return OP_MALFORMED;
  endfunction

  // Report record and the op that the ingest must make of it
  function automatic void make_report(int p, bit [31:0] coid);
    logic     [RPT_W-1:0] raw;
    rpt_req_t             parsed;
    bit       [      7:0] raw_type;
    bit       [      7:0] raw_port;
    bit       [     31:0] raw_qty;
    bit                   type_ok;
    int                   roll;

    roll     = $urandom % 20;
    raw_type = 8'(random_range(1, 7));
    raw_port = 8'(p);
    raw_qty  = random_range(1, 1000);
    if (roll == 0) raw_type = 8'(($urandom % 2 == 1) ? 0 : random_range(8, 255));
    if (roll == 1) raw_port = 8'(random_range(N_PORTS, 255));
    if (roll == 2) begin
      raw_type = 8'(RPT_FILL);
      raw_qty  = 0;
    end
    if (roll == 3) begin
      raw_type = 8'(RPT_FILL);
      raw_qty  = (QTY_W < 32) ? ($urandom | (32'h1 << QTY_W)) : $urandom;
    end

    raw = {$urandom, $urandom, $urandom, $urandom};
    raw[7:0] = raw_type;
    raw[15:8] = raw_port;
    raw[63:32] = coid;
    raw[95:64] = raw_qty;

    type_ok = raw_type >= 1 && raw_type <= 7;
    parsed = '0;
    parsed.port = PORT_W'(raw_port);
    parsed.coid = coid;
    parsed.qty = QTY_W'(raw_qty);
    parsed.malformed = !type_ok || int'(raw_port) >= N_PORTS
        || (raw_type == 8'(RPT_FILL) && (raw_qty == 0 || 64'(raw_qty) >= (64'd1 << QTY_W)));

    // A malformed report of any cause has type 0
    parsed.rpt = parsed.malformed ? RPT_NONE : rpt_kind_e'(raw_type[3:0]);
    parsed.hash.book0 = hash_book(1'b0, parsed.port, coid);
    parsed.hash.book1 = hash_book(1'b1, parsed.port, coid);
    report_records.push_back(raw);
    report_expected.push_back(parsed);
  endfunction

  function automatic ctl_req_t make_control(int p, bit [31:0] coid);
    ctl_req_t c;
    c            = '0;
    c.ctl        = ctl_kind_e'(3'(random_range(1, 7)));
    c.port       = PORT_W'(p);
    c.account    = ACCOUNT_W'($urandom);
    c.trader     = TRADER_W'($urandom);
    c.firm       = FIRM_W'($urandom);
    c.sym_key    = {$urandom, $urandom};
    c.coid       = coid;
    c.position   = POS_W'({$urandom, $urandom});
    c.hash.pair0 = PAIR_BKT_W'($urandom);
    c.hash.pair1 = PAIR_BKT_W'($urandom);
    c.hash.book0 = BOOK_BKT_W'($urandom);
    return c;
  endfunction

  // Probe of a bucket or the CAM, or a generated cancel on a pool key
  function automatic walk_req_t make_walk(int p, bit [31:0] coid);
    walk_req_t w;
    w = '0;
    if ($urandom % 100 < walk_probe_percent) begin
      w.probe = 1'b1;
      w.cam   = ($urandom % 8 == 0);
      if (!w.cam) w.bucket = BOOK_BKT_W'($urandom);
    end else begin
      w.port  = PORT_W'(p);
      w.coid  = coid;
      w.book0 = hash_book(1'b0, PORT_W'(p), coid);
      w.book1 = hash_book(1'b1, PORT_W'(p), coid);
    end
    return w;
  endfunction

  // Same order key several times in a row on the first and last port
  function automatic void fill_hazard_traffic();
    for (int p = 0; p < N_PORTS; p++) begin
      if (p != 0 && p != N_PORTS - 1) continue;
      for (int i = 0; i < orders_per_port / 5; i++) begin
        bit [31:0] coid;
        coid = pick_coid();
        port_queue[p].push_back(make_request(p, OP_NEW, coid));
        port_queue[p].push_back(make_request(p, OP_CANCEL, coid));
        port_queue[p].push_back(make_request(p, OP_MALFORMED, coid));
        port_queue[p].push_back(make_request(p, OP_REPLACE, coid));
        port_queue[p].push_back(make_request(p, OP_NEW, pick_coid()));
      end
    end
  endfunction

  function automatic void fill_traffic();
    if (test_name == "hazard") begin
      fill_hazard_traffic();
    end else begin
      for (int p = 0; p < N_PORTS; p++) begin
        for (int i = 0; i < orders_per_port; i++) begin
          port_queue[p].push_back(make_request(p, random_kind(), pick_coid()));
        end
      end
    end
    for (int i = 0; i < reports_total; i++) begin
      if (test_name == "hazard") make_report(($urandom % 2 == 1) ? 0 : N_PORTS - 1, pick_coid());
      else make_report($urandom % N_PORTS, pick_coid());
    end
    for (int i = 0; i < controls_total; i++) begin
      control_queue.push_back(make_control($urandom % N_PORTS, pick_coid()));
    end
    for (int i = 0; i < walks_total; i++) begin
      walk_queue.push_back(make_walk($urandom % N_PORTS, pick_coid()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Credit returns, at most one pulse per cycle and source
  // ---------------------------------------------------------------------------
  longint                       resp_due              [N_PORTS] [$];
  longint                       audit_due             [      $];

  // ---------------------------------------------------------------------------
  // Monitor, model and checks (sampled on the falling edge)
  // ---------------------------------------------------------------------------
  sequencer_model               model;
  longint                       cycle;
  longint                       time_cycle;
  int                           reset_at;
  bit                           reset_seen;
  int                           lost_total;
  int                           reports_in_ingest;
  int                           report_refusals;
  int                           issued_since_reset;
  int                           errors;
  bit                           expect_valid;
  op_t                          expect_op;
  int                           issued_total;
  int                           issued_reports;
  int                           issued_controls;
  int                           issued_walks;
  int                           walk_run;
  int                           walk_run_max;
  int                           walk_run_report_max;
  int                           grants                [N_PORTS];
  int                           max_spread;
  int                           report_age_max;
  int                           report_age_limit_hits;
  int                           half_turns;
  int                           hold_distance_min;
  int                           distance_four;
  int                           credit_stalls;
  int                           audit_stalls;
  longint                       last_issue_of         [string];
  bit                           next_req_valid        [N_PORTS];
  bit                           next_control_valid;
  bit                           next_walk_valid;
  bit                           next_s_tvalid;
  logic           [N_PORTS-1:0] next_resp_credit;
  bit                           next_audit_credit;

  function automatic string key_name(int p, bit [31:0] coid);
    return $sformatf("%0d:%0d", p, coid);
  endfunction

  function automatic void check_issue();
    string key;
    bit    has_key;
    if (issue_c.valid !== expect_valid) begin
      $error("cycle %0d: issue valid %b, model %b", cycle, issue_c.valid, expect_valid);
      errors++;
      return;
    end
    if (!expect_valid) return;
    if (issue_c.data !== expect_op) begin
      $error("cycle %0d: issued op differs\n  dut   %p\n  model %p", cycle, issue_c.data,
             expect_op);
      errors++;
    end
    if (issue_c.data.seq != 32'(issued_since_reset)) begin
      $error("cycle %0d: seq %0d, expected %0d", cycle, issue_c.data.seq, issued_since_reset);
      errors++;
    end
    issued_total++;
    issued_since_reset++;

    // Same-key distance, measured here on the issue stream alone
    has_key = 0;
    if (issue_c.data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE}) has_key = 1;
    if (issue_c.data.kind == OP_REPORT && !issue_c.data.fail[0]) has_key = 1;
    if (has_key) begin
      key = key_name(int'(issue_c.data.port), issue_c.data.coid);
      if (last_issue_of.exists(key)) begin
        longint distance;
        distance = cycle - last_issue_of[key];
        if (distance < 4) begin
          $error("cycle %0d: key %s issued %0d slots after the last op on it", cycle, key,
                 distance);
          errors++;
        end
        if (distance == 4) distance_four++;
        if (distance < longint'(hold_distance_min)) hold_distance_min = int'(distance);
      end
      last_issue_of[key] = cycle;
    end
  endfunction

  function automatic void check_report_parse(rpt_req_t seen);
    rpt_req_t want;
    if (report_expected.size() == 0) begin
      $error("cycle %0d: report op with no report sent", cycle);
      errors++;
      return;
    end
    want = report_expected.pop_front();
    if (seen !== want) begin
      $error("cycle %0d: report op differs\n  dut   %p\n  model %p", cycle, seen, want);
      errors++;
    end
  endfunction

  // Ops and reports inside the DUT when reset hits are lost
  function automatic void on_reset();
    if (expect_valid) lost_total++;
    expect_valid = 0;
    lost_total += model.queue.size() + reports_in_ingest;
    for (int i = 0; i < reports_in_ingest; i++) void'(report_expected.pop_front());
    reports_in_ingest = 0;
    model.reset();
    last_issue_of.delete();
    issued_since_reset = 0;
    foreach (resp_due[p]) resp_due[p].delete();
    audit_due.delete();
    for (int p = 0; p < N_PORTS; p++) next_req_valid[p] = port_queue[p].size() > 0;
    next_control_valid = control_queue.size() > 0;
    next_walk_valid    = walk_queue.size() > 0;
    walk_run           = 0;
    next_s_tvalid      = report_records.size() > 0;
    next_resp_credit   = '0;
    next_audit_credit  = 0;
  endfunction

  always @(negedge clk) begin
    time_cycle++;
    if (!rst_n) begin
      if (!reset_seen) on_reset();
      reset_seen = 1;
    end else begin
      logic [N_PORTS-1:0] ready_expected;
      bit                 report_push;
      reset_seen = 0;
      cycle++;
      if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);

      // Issue channel against the pick of the previous cycle
      check_issue();

      // Report ingest output
      report_push = report_c.valid && report_c.ready;
      if (report_push) check_report_parse(report_c.data);
      reports_in_ingest += int'(s_tvalid && s_tready) - int'(report_push);
      if (enable && s_tvalid && !s_tready) report_refusals++;
      if (enable == 1'b0 && s_tready) begin
        $error("cycle %0d: report stream ready before init", cycle);
        errors++;
      end

      // Pick of this cycle
      model.pick(enable, req_valid, req_data, control_valid, control_data, walk_valid, walk_data,
                 tod);
      ready_expected = '0;
      if (model.source == SRC_ORDER) ready_expected[model.port] = 1'b1;
      if (req_ready !== ready_expected) begin
        $error("cycle %0d: port ready %b, model %b", cycle, req_ready, ready_expected);
        errors++;
      end
      if (control_c.ready !== (model.source == SRC_CONTROL)) begin
        $error("cycle %0d: control ready %b, model source %s", cycle, control_c.ready,
               model.source.name());
        errors++;
      end
      if (walk_c.ready !== (model.source == SRC_WALK)) begin
        $error("cycle %0d: walk ready %b, model source %s", cycle, walk_c.ready,
               model.source.name());
        errors++;
      end
      if (next_seq !== model.seq) begin
        $error("cycle %0d: next_seq %0d, model %0d", cycle, next_seq, model.seq);
        errors++;
      end

      // Measures
      if (model.source == SRC_REPORT) begin
        issued_reports++;
        if (model.age > report_age_max) report_age_max = model.age;
        if (model.age == AGE_LIMIT) report_age_limit_hits++;
        if (model.queue.size() > REPORT_HALF && !model.last_was_report && model.age < AGE_LIMIT
            && (req_valid != '0)) begin
          half_turns++;
        end
      end
      if (model.source == SRC_CONTROL) issued_controls++;

      // Walker share, measured on the DUT's own handshakes: slots in a row
      // in which a probe waited while a port op went
      if (walk_c.ready) issued_walks++;
      if (enable && walk_valid && walk_data.probe && !walk_c.ready && !control_valid) begin
        walk_run++;
        if (model.queue.size() > REPORT_HALF) begin
          if (walk_run > walk_run_report_max) walk_run_report_max = walk_run;
        end else if (walk_run > walk_run_max) begin
          walk_run_max = walk_run;
        end
      end else begin
        walk_run = 0;
      end
      if (model.source == SRC_ORDER) begin
        int low;
        int high;
        grants[model.port]++;
        low  = grants[0];
        high = grants[0];
        foreach (grants[p]) begin
          if (grants[p] < low) low = grants[p];
          if (grants[p] > high) high = grants[p];
        end
        if (high - low > max_spread) max_spread = high - low;
      end
      for (int p = 0; p < N_PORTS; p++) begin
        if (req_valid[p] && model.resp_credits[p] == 0) credit_stalls++;
      end
      if (AUDIT_EN && model.audit_credits == 0 && (req_valid != '0)) audit_stalls++;

      expect_valid = (model.source != SRC_NONE);
      expect_op    = model.op;

      // Credits taken this cycle come back after the set delay
      if (model.source == SRC_ORDER) begin
        resp_due[model.port].push_back(cycle + longint'(random_range(
                                       credit_delay_min, credit_delay_max)));
      end
      if (model.source inside {SRC_ORDER, SRC_REPORT} || (model.source == SRC_WALK
          && model.op.generated)) begin
        audit_due.push_back(cycle + longint'(random_range(credit_delay_min, credit_delay_max)));
      end

      model.update(resp_credit, audit_credit, report_push, report_c.data, enable);

      plan_next_cycle();
    end
  end

  // Next drive values, applied on the rising edge
  function automatic void plan_next_cycle();
    bit resp_held;
    bit audit_held;
    resp_held  = cycle >= longint'(hold_resp_from) && cycle < longint'(hold_resp_until);
    audit_held = cycle >= longint'(hold_audit_from) && cycle < longint'(hold_audit_until);

    for (int p = 0; p < N_PORTS; p++) begin
      if (req_valid[p] && req_ready[p]) void'(port_queue[p].pop_front());
      if (req_valid[p] && !req_ready[p]) next_req_valid[p] = 1;
      else next_req_valid[p] = port_queue[p].size() > 0 && ($urandom % 100 >= order_gap_percent);
      next_resp_credit[p] = !resp_held && resp_due[p].size() > 0 && resp_due[p][0] <= cycle;
      if (next_resp_credit[p]) void'(resp_due[p].pop_front());
    end
    next_audit_credit = !audit_held && audit_due.size() > 0 && audit_due[0] <= cycle;
    if (next_audit_credit) void'(audit_due.pop_front());

    if (walk_valid && walk_c.ready) void'(walk_queue.pop_front());
    if (walk_valid && !walk_c.ready) next_walk_valid = 1;
    else next_walk_valid = walk_queue.size() > 0 && ($urandom % 100 >= walk_gap_percent);

    if (control_valid && control_c.ready) void'(control_queue.pop_front());
    if (control_valid && !control_c.ready) next_control_valid = 1;
    else next_control_valid = control_queue.size() > 0 && ($urandom % 100 < control_gap_percent);

    if (s_tvalid && s_tready) begin
      void'(report_records.pop_front());
      report_wait = random_range(report_gap_min, report_gap_max);
    end
    if (s_tvalid && !s_tready) begin
      next_s_tvalid = 1;
    end else if (report_records.size() > 0 && report_wait <= 0) begin
      next_s_tvalid = 1;
    end else begin
      next_s_tvalid = 0;
      report_wait--;
    end
  endfunction

  // Mid-traffic reset of three cycles
  function automatic bit reset_window();
    return reset_at > 0 && time_cycle >= longint'(reset_at) && time_cycle < longint'(reset_at) + 3;
  endfunction

  always @(posedge clk) begin
    bit reset_next;
    reset_next = !(time_cycle < 6 || reset_window());
    rst_n <= reset_next;
    if (!reset_next) begin
      req_valid     <= '0;
      control_valid <= 1'b0;
      control_data  <= '0;
      walk_valid    <= 1'b0;
      walk_data     <= '0;
      s_tvalid      <= 1'b0;
      s_tdata       <= '0;
      resp_credit   <= '0;
      audit_credit  <= 1'b0;
      tod           <= 64'h0000_0100_0000_0000;
      for (int p = 0; p < N_PORTS; p++) req_data[p] <= '0;
    end else begin
      for (int p = 0; p < N_PORTS; p++) begin
        req_valid[p] <= next_req_valid[p];
        if (port_queue[p].size() > 0) req_data[p] <= port_queue[p][0];
      end
      control_valid <= next_control_valid;
      walk_valid    <= next_walk_valid;
      walk_data     <= (walk_queue.size() > 0) ? walk_queue[0] : '0;
      control_data  <= (control_queue.size() > 0) ? control_queue[0] : '0;
      s_tvalid      <= next_s_tvalid;
      s_tdata       <= (report_records.size() > 0) ? report_records[0] : '0;
      resp_credit   <= next_resp_credit;
      audit_credit  <= next_audit_credit;
      tod           <= tod + 64'(random_range(1, 9));
    end
    enable <= reset_next && (cycle >= longint'(enable_cycle));
  end

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic void configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    orders_per_port     = 200;
    order_gap_percent   = 30;
    reports_total       = 200;
    report_gap_min      = 0;
    report_gap_max      = 12;
    controls_total      = 0;
    control_gap_percent = 20;
    credit_delay_min    = 11;
    credit_delay_max    = 30;
    coid_pool           = 0;
    hold_resp_from      = 0;
    hold_resp_until     = 0;
    hold_audit_from     = 0;
    hold_audit_until    = 0;
    enable_cycle        = 30;
    reset_at            = 0;
    walks_total         = 0;
    walk_gap_percent    = 0;
    walk_probe_percent  = 50;
    case (test_name)
      "fairness": begin
        order_gap_percent    = 0;
        reports_total    = 0;
        credit_delay_min = 11;
        credit_delay_max = 11;
      end
      "control": begin
        order_gap_percent = 0;
        controls_total    = 200;
        coid_pool         = 8;
      end
      "report_age": begin
        order_gap_percent    = 0;
        orders_per_port  = 1200 / N_PORTS;
        reports_total    = 40;
        report_gap_min   = 25;
        report_gap_max   = 40;
        credit_delay_min = 2;
        credit_delay_max = 2;
      end
      "report_half": begin
        order_gap_percent    = 0;
        orders_per_port  = 800 / N_PORTS;
        reports_total    = 300;
        report_gap_min   = 0;
        report_gap_max   = 1;
        credit_delay_min = 2;
        credit_delay_max = 2;
      end
      "hazard": begin
        order_gap_percent = 0;
        reports_total     = 150;
        report_gap_max    = 6;
        coid_pool         = 6;
      end
      "credits": begin
        order_gap_percent    = 0;
        orders_per_port  = 400;
        hold_resp_from   = 200;
        hold_resp_until  = 700;
        hold_audit_from  = 800;
        hold_audit_until = 1000;
        credit_delay_min = 11;
        credit_delay_max = 20;
      end
      "reset": begin
        controls_total    = 60;
        coid_pool         = 16;
        order_gap_percent = 10;
        report_gap_max    = 2;
        reset_at          = 400;
        enable_cycle      = 0;
      end
      "random": begin
        controls_total    = 60;
        coid_pool         = 16;
        order_gap_percent = 40;
      end
      "walk": begin
        controls_total    = 60;
        coid_pool         = 12;
        order_gap_percent = 30;
        walks_total       = 500;
        walk_gap_percent  = 20;
      end
      "walk_share": begin
        order_gap_percent  = 0;
        orders_per_port    = 1600 / N_PORTS;
        reports_total      = 0;
        credit_delay_min   = 2;
        credit_delay_max   = 2;
        walks_total        = 300;
        walk_probe_percent = 100;
      end
      "walk_report": begin
        order_gap_percent  = 0;
        orders_per_port    = 1600 / N_PORTS;
        reports_total      = 400;
        report_gap_min     = 0;
        report_gap_max     = 1;
        credit_delay_min   = 2;
        credit_delay_max   = 2;
        walks_total        = 150;
        walk_probe_percent = 100;
      end
      "walk_reset": begin
        controls_total    = 60;
        coid_pool         = 16;
        order_gap_percent = 10;
        report_gap_max    = 2;
        reset_at          = 400;
        enable_cycle      = 0;
        walks_total       = 300;
        walk_gap_percent  = 10;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  function automatic void final_checks();
    int expected_total;
    expected_total = N_PORTS * orders_per_port + reports_total + controls_total + walks_total;
    if (test_name == "hazard") begin
      expected_total = ((N_PORTS > 1) ? 2 : 1) * (orders_per_port / 5) * 5 + reports_total;
    end
    expected_total -= lost_total;
    if (issued_total != expected_total) begin
      $error("issued %0d ops, sent %0d", issued_total, expected_total);
      errors++;
    end
    if (report_expected.size() != 0) begin
      $error("%0d reports never reached the sequencer", report_expected.size());
      errors++;
    end
    case (test_name)
      "fairness": begin
        if (max_spread > 1) begin
          $error("round-robin spread %0d between ports under equal load", max_spread);
          errors++;
        end
      end
      "control": begin
        if (issued_controls != controls_total) begin
          $error("%0d control ops issued of %0d", issued_controls, controls_total);
          errors++;
        end
      end
      "report_age": begin
        if (report_age_max > AGE_LIMIT) begin
          $error("a report waited %0d cycles at the head", report_age_max);
          errors++;
        end
        if (report_age_limit_hits < reports_total / 2) begin
          $error("only %0d reports went out on the age limit under full load",
                 report_age_limit_hits);
          errors++;
        end
      end
      "report_half": begin
        if (half_turns == 0 || report_refusals == 0) begin
          $error("half-full rule used %0d times, full queue refused %0d times", half_turns,
                 report_refusals);
          errors++;
        end
      end
      "walk": begin
        if (issued_walks != walks_total || model.walk_held_count == 0) begin
          $error("%0d walker ops issued of %0d, %0d walker holds", issued_walks, walks_total,
                 model.walk_held_count);
          errors++;
        end
      end
      "walk_share": begin
        if (walk_run_max > WALK_SHARE - 1 || walk_run_max == 0) begin
          $error("walker waited %0d slots in a row behind the ports", walk_run_max);
          errors++;
        end
      end
      "walk_report": begin
        if (walk_run_report_max > WALK_SHARE_REPORT || walk_run_report_max < WALK_SHARE) begin
          $error("walker waited %0d slots in a row with the report queue over half",
                 walk_run_report_max);
          errors++;
        end
      end
      "reset", "walk_reset": begin
        if (lost_total == 0 || issued_since_reset == 0) begin
          $error("reset hit no traffic (lost %0d, issued after %0d)", lost_total,
                 issued_since_reset);
          errors++;
        end
      end
      "hazard": begin
        if (model.held_count == 0 || distance_four == 0) begin
          $error("hazard hold not exercised (held %0d, distance 4 seen %0d)", model.held_count,
                 distance_four);
          errors++;
        end
      end
      "credits": begin
        if (credit_stalls == 0 || (AUDIT_EN && audit_stalls == 0)) begin
          $error("credits never ran out (port %0d, audit %0d)", credit_stalls, audit_stalls);
          errors++;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic bit traffic_done();
    for (int p = 0; p < N_PORTS; p++) begin
      if (port_queue[p].size() > 0) return 0;
    end
    return report_records.size() == 0 && control_queue.size() == 0 && walk_queue.size() == 0
        && model.queue.size() == 0 && !report_c.valid;
  endfunction

  initial begin
    configure();
    model              = new();
    cycle              = 0;
    time_cycle         = 0;
    reset_seen         = 0;
    lost_total         = 0;
    reports_in_ingest  = 0;
    report_refusals    = 0;
    issued_since_reset = 0;
    errors             = 0;
    hold_distance_min  = 1000;
    foreach (grants[p]) grants[p] = 0;
    foreach (next_req_valid[p]) next_req_valid[p] = 0;
    next_control_valid  = 0;
    next_walk_valid     = 0;
    walk_run            = 0;
    walk_run_max        = 0;
    walk_run_report_max = 0;
    issued_walks        = 0;
    next_s_tvalid       = 0;
    next_resp_credit    = '0;
    next_audit_credit   = 0;
    report_wait         = 0;
    rst_n               = 1'b0;
    fill_traffic();

    do @(posedge clk); while (!(cycle > longint'(enable_cycle) && traffic_done()));
    repeat (20) @(posedge clk);
    final_checks();
    $display(
        "issued %0d ops (%0d reports, %0d control, %0d walker), hold min distance %0d, spread %0d",
        issued_total, issued_reports, issued_controls, issued_walks, hold_distance_min, max_spread);
    $display("walker longest wait %0d slots, %0d with the report queue over half", walk_run_max,
             walk_run_report_max);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
