// =============================================================================
// tb_response.sv : response and audit generator unit testbench
// =============================================================================

module tb_response;

  import pbr_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam int EVENT_SLOTS = 2;

  // ---------------------------------------------------------------------------
  // Reference encodings
  // ---------------------------------------------------------------------------
  function automatic bit [4:0] lowest_failed(bit [31:0] fail);
    for (int b = 0; b < 32; b++) begin
      if (fail[b]) return 5'(b);
    end
    return 5'd0;
  endfunction

  function automatic bit answered(op_kind_e kind);
    return kind == OP_NEW || kind == OP_CANCEL || kind == OP_REPLACE || kind == OP_MALFORMED;
  endfunction

  function automatic bit audited(op_kind_e kind);
    return answered(kind) || kind == OP_REPORT;
  endfunction

  function automatic bit [7:0] type_byte(op_kind_e kind);
    case (kind)
      OP_NEW:     return 8'h01;
      OP_CANCEL:  return 8'h02;
      OP_REPLACE: return 8'h03;
      default:    return 8'h00;
    endcase
  endfunction

  // Response beats, low beat first
  function automatic bit [127:0] response_beats(verdict_t v);
    bit [63:0] beat0;
    bit [63:0] beat1;
    bit [ 7:0] status;
    bit [ 4:0] reason;
    status = v.approve ? 8'h01 : 8'h02;
    reason = v.approve ? 5'd0 : lowest_failed(v.fail);
    beat0  = {v.seq, 8'h00, type_byte(v.kind), 3'b000, reason, status};
    beat1  = {v.fail, (v.kind == OP_MALFORMED) ? 32'd0 : v.coid};
    return {beat1, beat0};
  endfunction

  function automatic bit [AUDIT_W-1:0] audit_of_verdict(verdict_t v);
    bit [ 7:0][63:0] lane;
    bit [95:0]       amount;
    bit              report;
    report = (v.kind == OP_REPORT);
    amount = report ? 96'(v.released) : 96'(v.notional);
    lane = '0;
    lane[0] = {
      v.seq, 8'(v.session), 8'(v.port), report ? 8'(v.rpt) : 8'(v.kind), report ? 8'h02 : 8'h01
    };
    lane[1] = v.now;
    // Bitmap, reason and approval belong to decisions alone
    if (report) lane[2] = {8'd0, 8'(v.side), 16'(v.account), 32'd0};
    else lane[2] = {v.approve, 2'b00, lowest_failed(v.fail), 8'(v.side), 16'(v.account), v.fail};
    lane[3] = v.sym_key;
    lane[4] = {32'(v.qty), v.coid};
    lane[5] = 64'(signed'(v.price));
    lane[6] = amount[63:0];
    // Reports carry no trader, firm or details
    lane[7] = report ? {22'd0, v.rpt_outcome, 8'(v.rpt), amount[95:64]} : {
      6'(v.firm),
      v.kill_fail,
      v.short_fail,
      v.rate_fail,
      1'b0,
      v.credit_fail,
      12'(v.trader),
      amount[95:64]
    };
    return lane;
  endfunction

  function automatic bit [AUDIT_W-1:0] audit_of_event(audit_evt_t e);
    bit [7:0][63:0] lane;
    lane    = '0;
    lane[0] = {e.seq_first, 16'd0, (e.kind == AUD_LIMIT_WRITE) ? 8'(e.table_id) : 8'd0, e.kind};
    lane[1] = e.now;
    lane[2] = {32'd0, e.index};
    lane[3] = e.data[63:0];
    // Lane 4 holds shadow words 2 and 3, or the symbol command fields
    if (e.kind == AUD_LIMIT_WRITE || e.kind == AUD_SYMBOL) lane[4] = e.data[127:64];
    // Shadow words 4 to 7 belong to limit writes alone
    if (e.kind == AUD_LIMIT_WRITE) begin
      lane[5] = e.data[191:128];
      lane[6] = e.data[255:192];
    end
    return lane;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic       [N_PORTS-1:0]                  m_tvalid;
  logic       [N_PORTS-1:0]                  m_tready;
  logic       [N_PORTS-1:0][     AXIS_W-1:0] m_tdata;
  logic       [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_tkeep;
  logic       [N_PORTS-1:0]                  m_tlast;
  logic       [N_PORTS-1:0]                  resp_credit;
  logic                                      audit_tvalid;
  logic                                      audit_tready;
  logic       [AUDIT_W-1:0]                  audit_tdata;
  logic                                      audit_credit;

  logic                                      verdict_valid;
  verdict_t                                  verdict_data;
  logic                                      event_valid;
  audit_evt_t                                event_data;

  pbr_chan_if #(.T(verdict_t)) verdict_c ();
  pbr_chan_if #(.T(audit_evt_t)) event_c ();

  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;
  assign event_c.valid   = event_valid;
  assign event_c.data    = event_data;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pbr_response u_response (
      .clk        (clk),
      .rst_n      (rst_n),
      .verdict    (verdict_c),
      .m_tvalid   (m_tvalid),
      .m_tready   (m_tready),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .resp_credit(resp_credit)
  );

  if (AUDIT_EN) begin : g_audit
    pbr_audit u_audit (
        .clk         (clk),
        .rst_n       (rst_n),
        .verdict     (verdict_c),
        .evt         (event_c),
        .m_tvalid    (audit_tvalid),
        .m_tready    (audit_tready),
        .m_tdata     (audit_tdata),
        .audit_credit(audit_credit)
    );
  end else begin : g_no_audit
    assign event_c.ready = 1'b1;
    assign audit_tvalid  = 1'b0;
    assign audit_tdata   = '0;
    assign audit_credit  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int    verdicts_total;
  int    verdict_percent;
  int    ready_percent;
  int    audit_ready_percent;
  int    event_percent;
  int    stall_from;
  int    stall_until;
  int    reset_at;

  function automatic void configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verdicts_total      = 3000;
    verdict_percent     = 90;
    ready_percent       = 70;
    audit_ready_percent = 80;
    event_percent       = 2;
    stall_from          = 0;
    stall_until         = 0;
    reset_at            = 0;
    case (test_name)
      "random": ;
      "idle": begin
        verdicts_total      = 400;
        verdict_percent     = 4;
        ready_percent       = 100;
        audit_ready_percent = 100;
      end
      "stall": begin
        event_percent = 10;
        stall_from = 300;
        stall_until = 900;
      end
      "reset": begin
        reset_at = 600;
      end
      "full": begin
        verdict_percent     = 100;
        ready_percent       = 100;
        audit_ready_percent = 100;
        event_percent       = 0;
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  function automatic bit [31:0] random_range(int low, int high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic verdict_t make_verdict(bit [31:0] seq, op_kind_e kind, int port);
    verdict_t v;
    int       roll;
    v = '0;
    v.seq = seq;
    v.kind = kind;
    v.now = {$urandom, $urandom};
    v.port = PORT_W'(port);
    v.session = SESSION_W'($urandom);
    v.account = ACCOUNT_W'($urandom);
    v.side = side_e'(2'($urandom % 3));
    v.sym_key = {$urandom, $urandom};
    v.coid = $urandom;
    v.qty = QTY_W'($urandom);
    v.price = PRICE_W'({$urandom, $urandom});
    v.notional = NOTIONAL_W'({$urandom, $urandom, $urandom});
    v.released = NOTIONAL_W'({$urandom, $urandom, $urandom});
    v.rpt = rpt_kind_e'(4'(random_range(1, 7)));
    v.rpt_outcome = rpt_outcome_e'(2'($urandom));
    v.ctl = ctl_kind_e'(3'(random_range(1, 5)));
    v.ctl_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    roll = $urandom % 4;
    if (roll == 0) v.fail = 32'(1) << ($urandom % 32);
    else if (roll == 1) v.fail = $urandom;
    else v.fail = '0;
    if (kind == OP_MALFORMED) v.fail = 32'h1;
    v.approve = (v.fail == '0);

    // Buckets behind RATE, never empty when it failed
    if (v.fail[CHK_RATE]) v.rate_fail = rate_map_t'(random_range(1, 15));

    // Short-sale parts behind SHORT_SALE, never both bid parts
    if (v.fail[CHK_SHORT_SALE]) v.short_fail = short_map_t'(random_range(1, 5));

    // Levels behind CREDIT and KILL_ACCOUNT, and the op's trader and firm,
    // which a malformed frame, a field error or an unknown order does not have
    if (v.fail[CHK_CREDIT]) v.credit_fail = hier_map_t'(random_range(1, 7));
    if (v.fail[CHK_KILL_ACCOUNT]) v.kill_fail = hier_map_t'(random_range(1, 7));
    v.trader = TRADER_W'(random_range(0, N_TRADERS - 1));
    v.firm   = FIRM_W'(random_range(0, N_FIRMS - 1));
    if (kind != OP_REPORT && ((v.fail & 32'h3F) != '0 || v.fail[CHK_UNKNOWN_ID])) begin
      v.trader = '0;
      v.firm   = '0;
    end

    if (kind == OP_CONTROL) v.ctl_ok = 1'($urandom);
    return v;
  endfunction

  function automatic op_kind_e random_kind();
    int roll;
    roll = $urandom % 12;
    if (roll < 4) return OP_NEW;
    if (roll < 6) return OP_CANCEL;
    if (roll < 8) return OP_REPLACE;
    if (roll < 9) return OP_MALFORMED;
    if (roll < 11) return OP_REPORT;
    return OP_CONTROL;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  bit         [      127:0] expect_resp        [N_PORTS] [$];
  bit                       second_beat        [N_PORTS];
  bit         [AUDIT_W-1:0] expect_decision    [      $];
  bit         [AUDIT_W-1:0] expect_event       [      $];
  int                       resp_credits       [N_PORTS];
  int                       audit_credits;
  bit                       expect_first       [N_PORTS];
  int                       events_held;
  longint                   cycle;
  int                       errors;
  int                       sent;
  int                       sent_events;
  int                       responses_seen;
  int                       audits_seen;
  int                       events_seen;
  int                       event_refusals;
  int                       audit_blocked;
  longint                   time_cycle;
  int                       lost_records;
  bit         [       31:0] seq;

  bit                       next_verdict_valid;
  verdict_t                 next_verdict;
  bit                       next_event_valid;
  audit_evt_t               next_event;
  bit                       next_event_load;
  logic       [N_PORTS-1:0] next_ready;
  bit                       next_audit_ready;

  function automatic void check_responses();
    for (int p = 0; p < N_PORTS; p++) begin
      bit fire;
      fire = m_tvalid[p] && m_tready[p];
      if (expect_first[p] && !m_tvalid[p]) begin
        $error("cycle %0d: port %0d first beat not valid in the cycle after its verdict", cycle, p);
        errors++;
      end
      expect_first[p] = 0;
      if (resp_credit[p] !== (fire && m_tlast[p])) begin
        $error("cycle %0d: port %0d credit pulse %b, last beat fire %b", cycle, p, resp_credit[p],
               fire && m_tlast[p]);
        errors++;
      end
      if (!fire) continue;
      if (expect_resp[p].size() == 0) begin
        $error("cycle %0d: port %0d beat with no record expected", cycle, p);
        errors++;
        continue;
      end
      if (m_tkeep[p] !== '1 || m_tlast[p] !== second_beat[p]) begin
        $error("cycle %0d: port %0d tkeep %h tlast %b on beat %0d", cycle, p, m_tkeep[p],
               m_tlast[p], second_beat[p]);
        errors++;
      end
      if (m_tdata[p] !== expect_resp[p][0][64*second_beat[p]+:64]) begin
        $error("cycle %0d: port %0d beat %0d data %h, expected %h", cycle, p, second_beat[p],
               m_tdata[p], expect_resp[p][0][64*second_beat[p]+:64]);
        errors++;
      end
      if (second_beat[p]) begin
        void'(expect_resp[p].pop_front());
        resp_credits[p]++;
        responses_seen++;
      end
      second_beat[p] = !second_beat[p];
    end
  endfunction

  function automatic void check_audit();
    bit fire;
    bit credited;
    fire     = audit_tvalid && audit_tready;
    credited = fire && (audit_tdata[7:0] == 8'h01 || audit_tdata[7:0] == 8'h02);
    if (audit_credit !== credited) begin
      $error("cycle %0d: audit credit %b, credited record leaving %b", cycle, audit_credit,
             credited);
      errors++;
    end
    if (!fire) return;
    if (credited) begin
      if (expect_decision.size() == 0 || audit_tdata !== expect_decision[0]) begin
        $error("cycle %0d: audit record differs\n  dut   %h\n  model %h", cycle, audit_tdata,
               (expect_decision.size() > 0) ? expect_decision[0] : '0);
        errors++;
      end
      if (expect_decision.size() > 0) void'(expect_decision.pop_front());
      audit_credits++;
      audits_seen++;
    end else begin
      if (expect_event.size() == 0 || audit_tdata !== expect_event[0]) begin
        $error("cycle %0d: event record differs\n  dut   %h\n  model %h", cycle, audit_tdata,
               (expect_event.size() > 0) ? expect_event[0] : '0);
        errors++;
      end
      if (expect_event.size() > 0) void'(expect_event.pop_front());
      events_held--;
      events_seen++;
    end
  endfunction

  // Records inside the DUT when reset hits are lost
  function automatic void on_reset();
    lost_records += expect_decision.size() + expect_event.size();
    for (int p = 0; p < N_PORTS; p++) begin
      lost_records += expect_resp[p].size();
      expect_resp[p].delete();
      second_beat[p]  = 0;
      expect_first[p] = 0;
      resp_credits[p] = RESP_DEPTH;
    end
    expect_decision.delete();
    expect_event.delete();
    audit_credits      = AUDIT_DEPTH;
    events_held        = 0;
    next_verdict_valid = 0;
    next_event_valid   = 0;
    next_event_load    = 0;
  endfunction

  // Mid-traffic reset of three cycles
  function automatic bit reset_window();
    return reset_at > 0 && time_cycle >= longint'(reset_at) && time_cycle < longint'(reset_at) + 3;
  endfunction

  always @(negedge clk) begin
    time_cycle++;
    if (!rst_n && cycle > 0) on_reset();
    if (rst_n) begin
      cycle++;
      if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);

      // A free reserved entry must show as ready
      if (AUDIT_EN && events_held < EVENT_SLOTS && event_c.ready !== 1'b1) begin
        $error("cycle %0d: event ready low with %0d events held", cycle, events_held);
        errors++;
      end

      // Outputs of this cycle
      check_responses();
      if (AUDIT_EN) check_audit();

      // Verdict of this cycle
      if (verdict_c.ready !== 1'b1) begin
        $error("cycle %0d: verdict ready low", cycle);
        errors++;
      end
      if (verdict_valid) begin
        int p;
        p = int'(verdict_data.port);
        if (answered(verdict_data.kind)) begin
          if (expect_resp[p].size() == 0) expect_first[p] = 1;
          expect_resp[p].push_back(response_beats(verdict_data));
        end
        if (AUDIT_EN && audited(verdict_data.kind)) begin
          expect_decision.push_back(audit_of_verdict(verdict_data));
        end
      end

      // Event handshake
      if (AUDIT_EN) begin
        if (event_valid && event_c.ready) begin
          expect_event.push_back(audit_of_event(event_data));
          events_held++;
        end
        if (event_valid && !event_c.ready) event_refusals++;
      end

      plan_next_cycle();
    end
  end

  function automatic void plan_next_cycle();
    bit stalled;
    stalled = cycle >= longint'(stall_from) && cycle < longint'(stall_until);

    // Verdict, only with the credits the sequencer would hold
    next_verdict_valid = 0;
    if (sent < verdicts_total && ($urandom % 100 < verdict_percent)) begin
      op_kind_e kind;
      int       p;
      bit       resp_ok;
      bit       audit_ok;
      kind = random_kind();
      p    = $urandom % N_PORTS;
      resp_ok  = !answered(kind) || resp_credits[p] > 0;
      audit_ok = !AUDIT_EN || !audited(kind) || audit_credits > 0;
      if (!audit_ok) audit_blocked++;
      if (resp_ok && audit_ok) begin
        next_verdict_valid = 1;
        next_verdict       = make_verdict(seq, kind, p);
        seq++;
        sent++;
        if (answered(kind)) resp_credits[p]--;
        if (AUDIT_EN && audited(kind)) audit_credits--;
      end
    end

    // Event, held until taken
    next_event_load = 0;
    if (event_valid && !event_c.ready) begin
      next_event_valid = 1;
    end else begin
      next_event_valid = sent < verdicts_total && ($urandom % 100 < event_percent);
      if (next_event_valid) begin
        next_event = '0;
        next_event.kind = audit_kind_e'(8'(random_range(3, 5)));
        next_event.table_id = cfg_table_e'(4'(random_range(1, 10)));
        next_event.index = $urandom;
        next_event.seq_first = seq + 32'(random_range(0, 3));
        next_event.now = {$urandom, $urandom};
        next_event.data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        next_event_load = 1;
        sent_events++;
      end
    end

    for (int p = 0; p < N_PORTS; p++) begin
      next_ready[p] = !stalled && ($urandom % 100 < ready_percent);
    end
    next_audit_ready = !stalled && ($urandom % 100 < audit_ready_percent);
  endfunction

  always @(posedge clk) begin
    bit reset_next;
    reset_next = !(time_cycle < 6 || reset_window());
    rst_n <= reset_next;
    if (!reset_next) begin
      verdict_valid <= 1'b0;
      verdict_data  <= '0;
      event_valid   <= 1'b0;
      event_data    <= '0;
      m_tready      <= '0;
      audit_tready  <= 1'b0;
    end else begin
      verdict_valid <= next_verdict_valid;
      if (next_verdict_valid) verdict_data <= next_verdict;
      event_valid <= next_event_valid;
      if (next_event_load) event_data <= next_event;
      m_tready     <= next_ready;
      audit_tready <= next_audit_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  function automatic bit drained();
    for (int p = 0; p < N_PORTS; p++) begin
      if (expect_resp[p].size() > 0) return 0;
    end
    return expect_decision.size() == 0 && expect_event.size() == 0 && !event_valid;
  endfunction

  initial begin
    configure();
    rst_n         = 1'b0;
    cycle         = 0;
    time_cycle    = 0;
    lost_records  = 0;
    errors        = 0;
    sent          = 0;
    sent_events   = 0;
    seq           = 0;
    events_held   = 0;
    audit_blocked = 0;
    audit_credits = AUDIT_DEPTH;
    foreach (resp_credits[p]) resp_credits[p] = RESP_DEPTH;
    foreach (second_beat[p]) second_beat[p] = 0;
    foreach (expect_first[p]) expect_first[p] = 0;
    next_verdict_valid = 0;
    next_event_valid   = 0;
    next_event_load    = 0;
    next_ready         = '0;
    next_audit_ready   = 0;

    do @(posedge clk); while (!(sent == verdicts_total && drained()));
    repeat (20) @(posedge clk);

    if (!drained() || m_tvalid != '0 || audit_tvalid) begin
      $error("records left over at the end");
      errors++;
    end
    // One record per cycle must drain when the audit stream is always ready
    if (AUDIT_EN && test_name == "full" && audit_blocked != 0) begin
      $error("audit credits ran out %0d times with the stream always ready", audit_blocked);
      errors++;
    end
    if (test_name == "reset" && lost_records == 0) begin
      $error("reset hit no records in flight");
      errors++;
    end
    if (AUDIT_EN && test_name == "stall" && event_refusals == 0) begin
      $error("event buffer never filled during the audit stall");
      errors++;
    end
    $display("%0d verdicts, %0d responses, %0d audit records, %0d events", sent, responses_seen,
             audits_seen, events_seen);
    $display("%0d cycles with an event refused, %0d records lost in reset", event_refusals,
             lost_records);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
