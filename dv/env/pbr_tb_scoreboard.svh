// =============================================================================
// pbr_tb_scoreboard.svh : ordering, outcome and copy checks
// =============================================================================

// -----------------------------------------------------------------------------
// One decided frame, waiting for its turn in sequence order
// -----------------------------------------------------------------------------
class pbr_tb_decision;
  pbr_tb_frame    frame;
  pbr_tb_response response;
endclass

class pbr_tb_latency;
  int unsigned samples[string][int];
endclass

// -----------------------------------------------------------------------------
// Another placement of the held reports, with its own model
// -----------------------------------------------------------------------------
// A number with no record, and the first and last cycles it can have been
// issued in
typedef struct packed {
  longint seq;
  longint first;
  longint last;
} pbr_tb_slot_t;

class pbr_tb_placement;
  pbr_tb_model      model;
  pbr_tb_report     reports[$];
  pbr_tb_slot_t     slots  [$];
  pbr_tb_evaluation result;
  longint           origin;
  longint           bound;
endclass

class pbr_tb_scoreboard;
  pbr_tb_model                  model;
  pbr_tb_coverage               coverage;
  pbr_tb_walks                  walks;
  int unsigned                  errors;
  int unsigned                  max_errors                                              = 30;

  // Frames whose last beat was accepted, per port, awaiting a response
  pbr_tb_frame                  inflight[int unsigned]                         [$];

  // Responses by sequence number, awaiting the model
  pbr_tb_decision               decided[longint];
  longint                       last_seq[int unsigned];
  longint                       max_seen_seq                                            = -1;
  longint                       max_audit_seq                                           = -1;
  longint                       next_seq;

  // Invisible ops: reports in stream order, control ops
  pbr_tb_report                 reports                                    [$];
  longint                       control_cycles                             [$];
  pbr_tb_control                control_ops                                [$];
  pbr_tb_audit                  audits[longint];
  pbr_tb_audit                  symbol_records                             [$];
  logic                 [159:0] symbol_expected                            [$];

  // Session copies: expected and seen, by session and source port
  pbr_tb_frame                  expected_copies[int unsigned][int unsigned]        [$];
  pbr_tb_copy                   seen_copies[int unsigned][int unsigned]            [$];

  // Results
  longint unsigned              decisions_checked;
  longint unsigned              approvals_checked;
  longint unsigned              reports_checked;
  longint unsigned              copies_checked;
  longint unsigned              ambiguous_decisions;
  longint unsigned              stale_from_range;
  longint unsigned              self_trade_tested;
  longint unsigned              self_trade_crossed;
  longint unsigned              quotes_stored;
  longint unsigned              short_sales_tested;

  // Levels named by CREDIT and KILL_ACCOUNT rejects, by HIER_* level, and
  // ops on orders kept with a firm their account has left, by moved_op_e
  longint unsigned              credit_levels_failed                       [3];
  longint unsigned              kill_levels_failed                         [3];
  longint unsigned              moved_ops                                  [4];
  longint unsigned              credit_details                             [8];
  longint unsigned              kill_details                               [8];

  // Approved versions by how their level took them, indexed by level_add_e
  longint unsigned              level_adds                                 [4];

  // Approvals by port and by session, and failed bits by check
  longint unsigned              port_approvals[int unsigned];
  longint unsigned              session_approvals[int unsigned];
  longint unsigned              check_failures[int unsigned];

  // Last sequence number of an op on each account, order and pair
  longint                       account_seq[int unsigned];
  longint                       order_seq[longint];
  longint                       pair_seq[string];
  longint                       trader_seq[int unsigned];
  longint                       firm_seq[int unsigned];

  // Approved messages in sequence order, for the arbiter check
  bit                           check_fairness;
  pbr_tb_frame                  approved_frames                            [$];
  int unsigned                  fairness_worst;

  // Kill records seen, by scope
  int unsigned                  kill_records[int unsigned];

  // Pin edges as driven, not yet counted by a pin record
  pbr_tb_change                 pin_edges                                  [$];
  longint unsigned              pin_edges_driven;
  longint unsigned              pin_edges_recorded;
  int unsigned                  pin_records;
  int unsigned                  pin_records_merged;
  longint unsigned              pin_count_max;
  logic                 [ 63:0] pin_record_time;
  longint                       pin_record_seq;

  // Time of day by cycle, for the issue window of a decision, and back
  logic                 [ 63:0] tod_history[longint];
  longint                       cycle_of_tod[logic                [63:0]];

  // Issue cycle (or its earliest bound) of the last op applied in
  // sequence order
  longint                       last_issue_cycle;
  pbr_tb_latency                latency;
  bit                           measure_latency;
  bit                           measure_egress;
  bit                           verbose;
  longint                       max_report_delay;
  longint                       window_start;
  longint                       window_end;
  longint                       window_count;
  virtual pbr_tb_sys_if         sys;

  // Without audit: numbers with no record that a walker op or a report
  // still held can have taken, in sequence order, with their issue windows
  pbr_tb_slot_t                 slots                                      [$];
  longint                       report_bound;
  longint                       control_history                            [$];
  longint unsigned              reports_forced;
  longint unsigned              reports_commuted;

  // Other placements that match every output so far
  pbr_tb_placement              placements                                 [$];
  longint unsigned              placements_opened;
  longint unsigned              placements_closed;
  longint unsigned              placements_taken;
  longint unsigned              placements_merged;
  int unsigned                  placements_most;
  longint unsigned              placements_split;
  bit                           placements_overflowed;

  function new(virtual pbr_tb_sys_if sys);
    this.sys = sys;
    model = new();
    coverage = new();
    walks = new(model, coverage, sys);
    walks.scoreboard = this;
    latency = new();
    verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    measure_egress = 1;
    reset();
  endfunction

  function void reset();
    pbr_tb_model::change_log.delete();
    pbr_tb_model::change_count = 0;
    model.reset();
    inflight.delete();
    decided.delete();
    last_seq.delete();
    reports.delete();
    control_cycles.delete();
    control_ops.delete();
    audits.delete();
    account_seq.delete();
    order_seq.delete();
    pair_seq.delete();
    trader_seq.delete();
    firm_seq.delete();
    approved_frames.delete();
    kill_records.delete();
    pin_edges.delete();
    pin_record_time = 0;
    pin_record_seq  = -1;
    symbol_records.delete();
    symbol_expected.delete();
    expected_copies.delete();
    seen_copies.delete();
    for (int p = 0; p < N_PORTS; p++) last_seq[p] = -1;
    max_seen_seq = -1;
    max_audit_seq = -1;
    next_seq = 0;
    last_issue_cycle = -1;
    placements_overflowed = 0;
    clear_slots();
    walks.reset();
  endfunction

  function void clear_slots();
    placements.delete();
    slots.delete();
    report_bound = -1;
    control_history.delete();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_errors) $error("[%0d] %s", sys.cycle, text);
  endfunction

  function void record_tod();
    tod_history[sys.cycle] = sys.tod;
    cycle_of_tod[sys.tod]  = sys.cycle;
    if (tod_history.exists(sys.cycle - 400_000)) begin
      cycle_of_tod.delete(tod_history[sys.cycle-400_000]);
      tod_history.delete(sys.cycle - 400_000);
    end
  endfunction

  // Issue cycle of a decision or report record, from its time of day
  function longint issue_cycle_of(pbr_tb_audit record);
    if (cycle_of_tod.exists(record.time_of_day())) return cycle_of_tod[record.time_of_day()];
    fail($sformatf("seq %0d: audit time %0d is the time of no cycle", record.seq(),
                   record.time_of_day()));
    return record.cycle;
  endfunction

  function logic [63:0] tod_at(longint cycle);
    if (tod_history.exists(cycle)) return tod_history[cycle];
    return sys.tod - 64'((sys.cycle - cycle) * TOD_STEP);
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs from agents
  // ---------------------------------------------------------------------------
  function void frame_sent(pbr_tb_frame frame);
    inflight[frame.port].push_back(frame);
    walks.frame_sent(frame);
  endfunction

  function void report_sent(pbr_tb_report report);
    reports.push_back(report);
    foreach (placements[i]) placements[i].reports.push_back(report);
    walks.report_sent();
    advance();
  endfunction

  function void reference_sent(pbr_tb_ref_update update);
    pbr_tb_change change = model.reference_change(update);
    if (change == null) return;
    model.add_change(change);
    if (change.table_id == TABLE_QUOTE) begin
      logic [127:0] record = update.pack();
      quotes_stored++;
      coverage.sample_quote(change.data[QUOTE_RESTRICTED], change.data[QUOTE_BID_VALID],
                            pbr_tb_model::bid_clamped(record[127:64]));
    end
  endfunction

  function void control_issued(pbr_tb_control op = null);
    control_cycles.push_back(sys.cycle);
    control_history.push_back(sys.cycle);
    if (control_history.size() > 64) void'(control_history.pop_front());
    walks.control_issued();
    control_ops.push_back(op);
  endfunction

  // A control op takes sequence number n. One issued while traffic runs
  // gets its expected result from the model at that point.
  function void place_control(longint n);
    pbr_tb_control op;
    void'(control_cycles.pop_front());
    if (control_ops.size() == 0) return;
    op = control_ops.pop_front();
    if (op == null) return;
    op.seq = n;
    if (op.kind == CTL_OP_READ_PAIR || op.kind == CTL_OP_LOAD_POSITION) begin
      string names[$];
      names.push_back(pbr_tb_model::pair_key(op.account, op.key));
      split_before(names, 0, n);
    end
    model.control_expect(op);

    // A position load changes every placement
    if (op.kind == CTL_OP_LOAD_POSITION)
      foreach (placements[i]) begin
        pbr_tb_control twin = new();
        twin.kind = op.kind;
        twin.account = op.account;
        twin.key = op.key;
        twin.position = op.position;
        placements[i].model.control_expect(twin);
      end
  endfunction

  function void response_seen(pbr_tb_response response);
    pbr_tb_decision decision;
    if (!response.framing_ok) fail($sformatf("port %0d: response record framing", response.port));
    if (!inflight.exists(response.port) || inflight[response.port].size() == 0) begin
      fail($sformatf(
           "port %0d: response with no frame in flight: %s", response.port, response.describe()));
      return;
    end
    decision = new();
    decision.frame = inflight[response.port].pop_front();
    decision.frame.response_cycle = response.first_cycle;
    decision.frame.seq = longint'(response.seq);
    decision.response = response;
    if (longint'(response.seq) <= last_seq[response.port])
      fail($sformatf(
           "port %0d: sequence %0d after %0d", response.port, response.seq, last_seq[response.port]
           ));
    if (decided.exists(longint'(response.seq)))
      fail($sformatf("sequence %0d used twice", response.seq));
    last_seq[response.port] = longint'(response.seq);
    if (longint'(response.seq) > max_seen_seq) max_seen_seq = longint'(response.seq);
    decided[longint'(response.seq)] = decision;
    if (response.first_cycle >= window_start && response.first_cycle < window_end) window_count++;
    if (measure_latency) begin
      string name = $sformatf(
          "response %s %0d beats", decision.frame.type_name(), decision.frame.beats.size()
      );
      latency.samples[name][int'(response.first_cycle-decision.frame.last_cycle)]++;
    end
    advance();
  endfunction

  function void copy_seen(pbr_tb_copy copy);
    if (!copy.framing_ok)
      fail($sformatf("session %0d: tkeep or TID changed inside a message", copy.session));
    if (copy.tid >= N_PORTS) begin
      fail($sformatf("session %0d: TID %0d out of range", copy.session, copy.tid));
      return;
    end
    if (pbr_tb_walks::is_generated(copy.beats) && !strategy_head(copy)) begin
      walks.message_seen(copy);
      return;
    end
    seen_copies[copy.session][copy.tid].push_back(copy);
    match_copies(copy.session, copy.tid);
  endfunction

  // Whether a message is the next approved strategy message of its port
  // and session
  function bit strategy_head(pbr_tb_copy copy);
    if (!expected_copies.exists(copy.session) || !expected_copies[copy.session].exists(copy.tid))
      return 0;
    if (expected_copies[copy.session][copy.tid].size() == 0) return 0;
    return expected_copies[copy.session][copy.tid][0].beats == copy.beats;
  endfunction

  function void audit_seen(pbr_tb_audit record);
    if (!AUDIT_EN) begin
      fail("audit record on a build without audit");
      return;
    end
    coverage.sample_audit(record.kind(), record.waited);
    case (record.kind())
      AUD_DECISION, AUD_REPORT, AUDIT_KIND_GENERATED: begin
        if (audits.exists(longint'(record.seq())))
          fail($sformatf("audit sequence %0d twice", record.seq()));
        audits[longint'(record.seq())] = record;
        if (longint'(record.seq()) > max_seen_seq) max_seen_seq = longint'(record.seq());
        if (longint'(record.seq()) > max_audit_seq) max_audit_seq = longint'(record.seq());
      end
      AUD_LIMIT_WRITE, AUD_KILL: match_change(record);
      AUD_SYMBOL: begin
        symbol_records.push_back(record);
        match_symbols();
      end
      default: fail($sformatf("audit record of unknown kind %0h", record.kind()));
    endcase
    advance();
  endfunction

  function void report_violations();
    foreach (model.violations[i]) fail(model.violations[i]);
    model.violations.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Kill pin records
  // ---------------------------------------------------------------------------
  // Each edge of the pin as driven is owed to exactly one pin record. The
  // synchronizer delays every edge alike, so the records count the driven
  // edges in order.
  function void pin_edge(pbr_tb_change change);
    pin_edges_driven++;
    if (AUDIT_EN) pin_edges.push_back(change);
  endfunction

  // A record stands for its count of the oldest uncounted edges. The first
  // of them is seen exactly from the record's sequence number, the others
  // from then on by the 16-cycle rule.
  function void match_pin_record(pbr_tb_audit record);
    logic [63:0] value = record.key_or_value();
    longint unsigned count = longint'(value[63:32]);
    pbr_tb_change first;
    pbr_tb_change last;
    logic [63:0] expected_time;
    kill_records[32'(AUDIT_SCOPE_PIN)]++;
    pin_records++;
    if (record.sub_kind() !== 8'h00 || value[31:1] !== '0 || count == 0) begin
      fail($sformatf(
           "pin record: table ID %0d value %h, expected a count of at least 1",
           record.sub_kind(),
           value
           ));

      // Matched as one edge, so that later records line up
      if (count == 0) count = 1;
    end
    if (count > longint'(pin_edges.size())) begin
      fail($sformatf(
           "pin record counts %0d edges, %0d driven and not yet counted", count, pin_edges.size()));
      count = longint'(pin_edges.size());
      if (count == 0) return;
    end
    if (count > 1) pin_records_merged++;
    if (count > pin_count_max) pin_count_max = count;
    pin_edges_recorded += count;
    first = pin_edges[0];
    last = pin_edges[count-1];
    first.seq_first = longint'(record.seq());
    for (longint unsigned e = 1; e < count; e++) begin
      pin_edges[e].expect_audit   = 0;
      pin_edges[e].seq_not_before = longint'(record.seq());
    end
    for (longint unsigned e = 0; e < count; e++) void'(pin_edges.pop_front());
    if (value[0] !== last.data[0])
      fail($sformatf(
           "pin record of %0d edges from cycle %0d: value %0d, expected %0d",
           count,
           first.response_cycle,
           value[0],
           last.data[0]
           ));

    // Time and sequence number are those of the first edge. The pin passes
    // two flops, so global kill changes in the second cycle after the pin is
    // first sampled, and the record carries the time of day of that cycle.
    expected_time = tod_at(first.response_cycle + 2);
    if (record.time_of_day() !== expected_time)
      fail($sformatf(
           "pin record of the edge sampled at cycle %0d: time %0d, expected %0d",
           first.response_cycle,
           record.time_of_day(),
           expected_time
           ));
    if (record.time_of_day() <= pin_record_time || longint'(record.seq()) < pin_record_seq)
      fail($sformatf(
           "pin record time %0d seq %0d after a record of time %0d seq %0d",
           record.time_of_day(),
           record.seq(),
           pin_record_time,
           pin_record_seq
           ));
    pin_record_time = record.time_of_day();
    pin_record_seq  = longint'(record.seq());
    if (verbose)
      $display(
          "[%0d] pin record value %0d count %0d seq %0d time %0d, first edge at %0d",
          sys.cycle,
          value[0],
          count,
          record.seq(),
          record.time_of_day(),
          first.response_cycle
      );
  endfunction

  // Limit-write and kill records name the first op that sees the change
  function void match_change(pbr_tb_audit record);
    if (record.kind() == AUD_KILL && record.index() == 32'(AUDIT_SCOPE_PIN)) begin
      match_pin_record(record);
      return;
    end
    if (record.kind() == AUD_KILL) kill_records[record.index()]++;
    if (verbose)
      $display(
          "[%0d] audit kind %0d table %0d index %0d value %h seq %0d",
          sys.cycle,
          record.kind(),
          record.sub_kind(),
          record.index(),
          record.key_or_value(),
          record.seq()
      );
    foreach (model.pending[i]) begin
      pbr_tb_change change = model.pending[i];
      bit same;
      if (!change.expect_audit || change.seq_first >= 0) continue;
      if (record.kind() == AUD_LIMIT_WRITE)
        same = ((change.audit_kind == AUD_LIMIT_WRITE && change.audit_sub_kind == record.sub_kind()) ||
                (change.table_id == TABLE_ACCOUNT_KILL && record.sub_kind() == 8'(CFG_ACCOUNT_KILL))) &&
            change.index == record.index();
      else same = change.audit_kind == AUD_KILL && 32'(change.audit_sub_kind) == record.index();
      if (same) begin
        change.seq_first = longint'(record.seq());
        if (record.kind() == AUD_LIMIT_WRITE && change.check_words &&
            record.raw[192+:256] !== change.audit_words)
          fail($sformatf(
               "limit-write record of table %0d index %0d: shadow words %h, expected %h",
               record.sub_kind(),
               record.index(),
               record.raw[192+:256],
               change.audit_words
               ));
        if (record.kind() == AUD_KILL && (record.sub_kind() !== 8'h00 || record.key_or_value() !== change.audit_value))
          fail($sformatf(
               "kill record of scope %0d: table ID %0d value %h, expected %h",
               record.index(),
               record.sub_kind(),
               record.key_or_value(),
               change.audit_value
               ));
        return;
      end
    end
    fail($sformatf(
         "audit record of kind %0d table %0d index %0d value %h matches no write",
         record.kind(),
         record.sub_kind(),
         record.index(),
         record.key_or_value()
         ));
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol command records, matched in command order
  // ---------------------------------------------------------------------------
  function void symbol_done(logic [1:0] command, logic [63:0] key, int unsigned index,
                            logic [2:0] status);
    symbol_expected.push_back({29'(index), status, key, 64'(command)});
    match_symbols();
  endfunction

  function void match_symbols();
    while (symbol_expected.size() > 0 && symbol_records.size() > 0) begin
      logic [159:0] expected = symbol_expected.pop_front();
      pbr_tb_audit record = symbol_records.pop_front();
      logic [1:0] command = expected[1:0];
      logic [63:0] key = expected[127:64];
      logic [2:0] status = expected[130:128];
      logic [31:0] index = 32'(expected[159:131]);
      if (record.key_or_value() !== key || record.raw[256+:2] !== command ||
          record.raw[256+8+:3] !== status ||
          (command == SYM_INSERT && status == SYM_DONE && record.index() !== index))
        fail($sformatf(
             "symbol record key %h command %0d status %0d index %0d, expected %h %0d %0d %0d",
             record.key_or_value(),
             record.raw[256+:2],
             record.raw[256+8+:3],
             record.index(),
             key,
             command,
             status,
             index
             ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Session copies, matched per session and source port
  // ---------------------------------------------------------------------------
  function void match_copies(int unsigned session, int unsigned port);
    while (expected_copies.exists(
        session
    ) && expected_copies[session].exists(
        port
    ) && expected_copies[session][port].size() > 0 && seen_copies.exists(
        session
    ) && seen_copies[session].exists(
        port
    ) && seen_copies[session][port].size() > 0) begin
      pbr_tb_frame expected = expected_copies[session][port].pop_front();
      pbr_tb_copy  copy = seen_copies[session][port].pop_front();
      copies_checked++;
      expected.copy_cycle = copy.first_cycle;
      expected.copy_valid_cycle = copy.valid_cycle;
      if (copy.beats != expected.beats) begin
        int first = 0;
        while (first < copy.beats.size() && first < expected.beats.size() &&
               copy.beats[first] == expected.beats[first])
          first++;
        fail($sformatf(
             "session %0d port %0d: copy of %0d beats differs from %s at beat %0d: %h, expected %h",
             session, port, copy.beats.size(), expected.describe(), first,
             (first < copy.beats.size()) ? copy.beats[first] : 64'h0,
             (first < expected.beats.size()) ? expected.beats[first] : 64'h0));
      end
      if (measure_latency && measure_egress) begin
        string name = $sformatf("egress %0d beats", expected.beats.size());
        int cycles = int'(copy.first_cycle - expected.last_cycle);
        latency.samples[name][cycles]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence-order processing
  // ---------------------------------------------------------------------------
  // An op with no response took sequence number n when a later op has been
  // seen and no port can still answer with n
  function bit invisible(longint n);
    if (max_seen_seq <= n) return 0;

    // Decision and report records leave in sequence order, so with audit a
    // number is free of them only once a later record has been seen. A
    // response can run ahead of a record held up on the audit stream.
    if (AUDIT_EN && max_audit_seq <= n) return 0;
    for (int p = 0; p < N_PORTS; p++)
    if (last_seq[p] < n && inflight.exists(p) && inflight[p].size() > 0) return 0;
    return 1;
  endfunction

  // Waits on limit-write and kill records that the audit stream will name
  function bit waiting_for_audit();
    if (!AUDIT_EN) return 0;
    foreach (model.pending[i]) begin
      pbr_tb_change change = model.pending[i];
      if (change.expect_audit && change.seq_first < 0) begin
        if (change.response_cycle >= 0 && sys.cycle > change.response_cycle + 20000) begin
          fail($sformatf("no audit record for write %s", change.describe()));
          change.expect_audit = 0;
          continue;
        end
        return 1;
      end
    end
    return 0;
  endfunction

  // A control op is issued in the cycle before its CTL_OP write response is
  // first valid. A report can wait this long in its queue.
  localparam longint CONTROL_ISSUE_EARLY = 1;
  localparam longint CONTROL_ISSUE_LATE = -1;
  localparam longint REPORT_WAIT_MAX = 300;

  // Cycles in which the decision at n can have been issued
  function void decision_window(longint n, output longint first, output longint last);
    pbr_tb_decision decision = decided[n];
    if (AUDIT_EN) begin
      first = issue_cycle_of(audits[n]);
      last  = first;
      return;
    end
    first = decision.frame.last_cycle + 1;
    last  = decision.response.valid_cycle - longint'(STAGE_OUTPUT) + 1;
    if (last < first) last = first;
  endfunction

  // Cycles in which an op with no record at n can have been issued: after
  // the last op applied and before the next one seen
  function void gap_window(longint n, output longint first, output longint last);
    longint k = n;
    first = last_issue_cycle;
    last  = sys.cycle;
    if (AUDIT_EN) begin
      if (audits.next(k) != 0) last = issue_cycle_of(audits[k]);
    end else if (decided.next(k) != 0) begin
      longint unused;
      decision_window(k, unused, last);
    end
  endfunction

  // Bookkeeping after each op applied in sequence order. Only an op whose
  // issue cycle is known from its record or response moves the start of the
  // next gap's window, because a control op or a report without audit is
  // placed at the first gap it fits.
  function void applied(longint cycle, bit known = 1);
    walks.after_op(cycle);
    if (known && cycle > last_issue_cycle) last_issue_cycle = cycle;
    if (!AUDIT_EN) walks.place_messages();
  endfunction

  function void advance();
    forever begin
      longint n = next_seq;
      longint first, last;
      if (decided.exists(n)) begin
        if (AUDIT_EN && !audits.exists(n)) return;
        if (waiting_for_audit()) return;
        decision_window(n, first, last);
        walks.before_op(last);
        process_decision(decided[n], n);
        decided.delete(n);
        applied(first);
      end else if (AUDIT_EN && audits.exists(n)) begin
        if (audits[n].kind() == AUDIT_KIND_GENERATED) begin
          if (waiting_for_audit()) return;
          first = issue_cycle_of(audits[n]);
          walks.before_op(first);
          walks.process_record(audits[n], n, first);
          audits.delete(n);
          applied(first);
        end else if (audits[n].kind() != AUD_REPORT) begin
          return;
        end else if (reports.size() == 0) begin
          fail($sformatf("audit report record %0d with no report sent", n));
          audits.delete(n);
        end else begin
          if (waiting_for_audit()) return;
          first = issue_cycle_of(audits[n]);
          walks.before_op(first);
          process_report(reports.pop_front(), n);
          applied(first);
        end
      end else if (invisible(n)) begin
        bit walk, control_first;
        string names[$];
        gap_window(n, first, last);
        walk = walks.possible(first, last);
        control_first = control_cycles.size() > 0 &&
            (AUDIT_EN || reports.size() == 0 || control_cycles[0] < reports[0].accept_cycle ||
             (slots.size() > 0 && first <= control_cycles[0] + CONTROL_ISSUE_LATE &&
              last >= control_cycles[0] - CONTROL_ISSUE_EARLY));

        // While a walk can be active, a number with no record is a control
        // op or a report only when its issue window allows, and otherwise
        // a probe or a generated cancel that did not commit
        if (control_first && (!walk || (first <= control_cycles[0] + CONTROL_ISSUE_LATE &&
                                        last >= control_cycles[0] - CONTROL_ISSUE_EARLY))) begin
          if (waiting_for_audit()) return;
          first = control_cycles[0];
          walks.before_op(first + CONTROL_ISSUE_LATE);
          place_control(n);
          applied(first - CONTROL_ISSUE_EARLY, 0);
        end else if (!AUDIT_EN && reports.size() > 0 && !walk) begin
          if (waiting_for_audit()) return;
          first = reports[0].accept_cycle + 1;

          // The reports still held all follow the earlier numbers, which
          // walker ops took
          slots.delete();
          split_before(names, 1, n);
          others_report(n, last);
          report_bound = report_deadline(reports[0], report_bound);
          if (last < report_bound) report_bound = last;
          walks.before_op(first + REPORT_WAIT_MAX);
          process_report(reports.pop_front(), n);
          applied(first, 0);
        end else if (walk) begin
          walks.sequence_gaps++;
          coverage.sample_walk(WALK_GAP);
          if (!AUDIT_EN) begin
            pbr_tb_slot_t slot = '{seq: n, first: first, last: last};
            slots.push_back(slot);
            foreach (placements[i]) placements[i].slots.push_back(slot);
          end
        end else return;
      end else return;
      next_seq++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Held reports without audit
  // ---------------------------------------------------------------------------
  // During a walk a number with no record is a walker op or a report. The
  // reports stay held in queue order, and each decision fixes how many of
  // them came before it: the fewest that make the model match its
  // response. A held report that changes the state differently on the two
  // sides of the decision, and also matches before it, opens another
  // placement with its own model. Every placement is carried along until an
  // output contradicts it. The check fails when none is left, or when more
  // placements match than it carries.
  localparam int unsigned PLACEMENTS_MAX = 64;

  // The head report is due once it has waited 16 cycles and is issued in
  // the next cycle, behind any control op and up to three slots behind an
  // op of its own order
  localparam longint REPORT_DUE_CYCLES = 17;
  localparam longint REPORT_HOLD_SLOTS = 3;

  // Latest issue cycle of a report, given the latest issue cycle of the
  // report before it. A report reaches the head no earlier than the cycle
  // after its acceptance.
  function longint report_deadline(pbr_tb_report report, longint previous);
    longint head = report.accept_cycle + 1;
    longint due;
    if (previous + 1 > head) head = previous + 1;
    due = head + REPORT_DUE_CYCLES + REPORT_HOLD_SLOTS;
    foreach (control_history[i]) begin
      longint issue = control_history[i] - CONTROL_ISSUE_EARLY;
      if (issue >= head && issue <= due) due++;
    end
    return due;
  endfunction

  // Held reports that must have been issued before a cycle
  function int unsigned reports_due(pbr_tb_placement placement, longint cycle);
    longint due = placement.bound;
    int unsigned count = 0;
    foreach (placement.reports[r]) begin
      due = report_deadline(placement.reports[r], due);
      if (due >= cycle) break;
      count++;
    end
    return count;
  endfunction

  // Held reports that can come before the next decision: each in a slot
  // after the previous one's, issued after its acceptance and by its
  // deadline
  function int unsigned placeable(pbr_tb_placement placement, ref int unsigned slot_of[$]);
    int unsigned slot = 0;
    longint due = placement.bound;
    slot_of.delete();
    while (slot_of.size() < placement.reports.size()) begin
      pbr_tb_report report = placement.reports[slot_of.size()];
      while (slot < placement.slots.size() && placement.slots[slot].last <= report.accept_cycle)
        slot++;
      if (slot >= placement.slots.size()) break;
      due = report_deadline(report, due);
      if (placement.slots[slot].first > due) break;
      slot_of.push_back(slot);
      slot++;
    end
    return slot_of.size();
  endfunction

  function pbr_tb_placement primary();
    pbr_tb_placement placement = new();
    placement.model   = model;
    placement.reports = reports;
    placement.slots   = slots;
    placement.bound   = report_bound;
    return placement;
  endfunction

  function void take_primary(pbr_tb_placement placement);
    reports      = placement.reports;
    slots        = placement.slots;
    report_bound = placement.bound;
  endfunction

  // Orders that another placement removes while a walk can be active are
  // kept until a generated cancel names them, as the primary model's are,
  // because the message can leave after the walk has ended
  function void clear_transients(pbr_tb_model other);
    if (walks.any_open())
      foreach (other.removed_records[id]) other.walk_removed[id] = other.removed_records[id];
    other.removed_orders.delete();
    other.removed_records.delete();
    other.cancelled_orders.delete();
    other.violations.delete();
  endfunction

  // Applies the head report at its earliest slot, whose earlier slots were
  // taken by walker ops. Only the primary model's reports are checked and
  // counted.
  function void place_head_report(pbr_tb_placement placement, longint issued_by = -1);
    int unsigned slot_of[$];
    pbr_tb_report report = placement.reports[0];
    longint cycle;
    longint number;
    longint latest;
    void'(placeable(placement, slot_of));
    cycle  = placement.slots[slot_of[0]].first;
    number = placement.slots[slot_of[0]].seq;
    latest = placement.slots[slot_of[0]].last;
    if (cycle <= report.accept_cycle) cycle = report.accept_cycle + 1;
    placement.bound = report_deadline(report, placement.bound);
    if (issued_by >= 0 && issued_by < placement.bound) placement.bound = issued_by;
    void'(placement.reports.pop_front());
    repeat (slot_of[0] + 1) void'(placement.slots.pop_front());
    if (placement.model != model) begin
      placement.model.take_shared(model);
      placement.model.settle_all_before(number, report.accept_cycle);
      void'(placement.model.apply_report(report));
      clear_transients(placement.model);
      return;
    end
    take_primary(placement);
    walks.before_op(latest);
    process_report(report, number);
    reports_forced++;
    applied(cycle, 0);

    // A generated cancel placed after the report can have forced more
    placement.reports = reports;
    placement.slots   = slots;
    placement.bound   = report_bound;
  endfunction

  // Whether a report gives the same state and the same outcome on either
  // side of a decision. A rejected op changes nothing, and an approved one
  // changes its own order and pair and adds to sums that a report of
  // another order subtracts from. An ACK_NEW changes nothing, but is
  // unmatched ahead of its own new order and applied after it.
  function bit commutes(pbr_tb_model other, pbr_tb_report report, pbr_tb_frame frame,
                        bit approved);
    longint id = pbr_tb_model::order_key(report.port, report.client_order_id);
    pbr_tb_order order;
    if (!approved || report.malformed()) return 1;
    if (id == pbr_tb_model::order_key(frame.port, frame.client_order_id())) begin
      // A cancel reads and sets cancel-pending alone
      if (frame.message_type() == MSG_CANCEL) return report.kind != REPORT_REJECT_CANCEL;
      return 0;
    end
    if (report.kind == REPORT_ACK_NEW) return 1;
    if (!other.orders.exists(id)) return 1;
    order = other.orders[id];
    return !(STP_EN && PAIR_LIMIT_EN && order.account == frame.account() &&
             order.key == frame.key());
  endfunction

  // Places the held reports of one placement around a decision and decides
  // it. Returns null when no place matches the response. Further places
  // that match with another state are opened as new placements.
  function pbr_tb_evaluation place_around(pbr_tb_placement placement, pbr_tb_decision decision,
                                          longint seq, logic [63:0] now, output bit ambiguous,
                                          ref pbr_tb_placement opened[$]);
    pbr_tb_frame frame = decision.frame;
    pbr_tb_response response = decision.response;
    pbr_tb_model other = placement.model;
    pbr_tb_report_undo undo[$];
    int unsigned slot_of[$];
    int unsigned count = placeable(placement, slot_of);
    bit unused;
    int forced = -1;
    bit fits[$];
    int unsigned due = reports_due(placement, frame.last_cycle + 1);
    longint latest = response.valid_cycle - longint'(STAGE_OUTPUT) + 1;

    // Fewest held reports before the decision, and at least those whose
    // deadline has passed by its first issue cycle
    if (due > count) return null;
    for (int unsigned k = 0; k < due; k++) undo.push_back(other.try_report(placement.reports[k]));
    if (fits_decision(other, frame, seq, response, now)) forced = due;
    for (int unsigned k = due; forced < 0 && k < count; k++) begin
      undo.push_back(other.try_report(placement.reports[k]));
      if (fits_decision(other, frame, seq, response, now)) forced = k + 1;
    end
    for (int i = undo.size() - 1; i >= 0; i--) other.undo_report(undo[i]);
    undo.delete();
    if (forced < 0) return null;
    repeat (forced) place_head_report(placement, latest);

    // Every report between two that do not commute with the decision gives
    // the same state on either side of it, so each such run opens at most
    // one placement: the fewest reports before the decision that match.
    // The runs are tried before the decision takes any open change for
    // good, so that each is tried with every set of them.
    count = placeable(placement, slot_of);
    begin
      bit breaks[$];
      bit open_run = 0;
      for (int unsigned k = 0; k < count; k++) begin
        breaks.push_back(!commutes(other, placement.reports[k], frame, response.fail == 0));
        if (breaks[k]) open_run = 1;
        else reports_commuted++;
      end
      if (open_run && !placements_overflowed) begin
        bit found = 1;

        // A trial must not settle an open write for the model it tries on
        pbr_tb_model writes = new();
        writes.take_config(other);
        for (int unsigned k = 0; k < count; k++) begin
          undo.push_back(other.try_report(placement.reports[k]));
          if (breaks[k]) found = 0;
          if (found) continue;
          if (fits_decision(other, frame, seq, response, now)) begin
            fits.push_back(1);
            found = 1;
          end else fits.push_back(0);
        end
        for (int i = undo.size() - 1; i >= 0; i--) other.undo_report(undo[i]);
        other.take_config(writes);

        // Second pass in the same order, with one entry of fits for each
        // count tried
        begin
          int unsigned m = 0;
          found = 1;
          for (int unsigned k = 0; k < count; k++) begin
            pbr_tb_placement next;
            if (breaks[k]) found = 0;
            if (found) continue;
            if (!fits[m++]) continue;
            found = 1;
            if (verbose)
              $display("[%0d] seq %0d %s: %0d held reports first also match (from the %s accepted at %0d)",
                       sys.cycle, seq, frame.describe(), k + 1, placement.reports[k].describe(),
                       placement.reports[k].accept_cycle);
            next = copy_placement(placement, seq);
            repeat (k + 1) place_head_report(next, latest);
            next.result = decide_branching(next, frame, seq, response, now, unused, opened);
            opened.push_back(next);
          end
        end
      end
    end
    return decide_branching(placement, frame, seq, response, now, ambiguous, opened);
  endfunction

  // Whether some set of the open changes gives a decision its observed
  // result, with no change applied for good
  static function bit fits_decision(pbr_tb_model other, pbr_tb_frame frame, longint seq,
                                    pbr_tb_response response, logic [63:0] now);
    pbr_tb_choice choices[$];
    other.accepting_choices(frame, seq, response.valid_cycle, now, response.fail, choices);
    return choices.size() > 0;
  endfunction

  // Decides an op in one placement with the first set of open changes that
  // gives its observed result. Every other such set opens a placement of
  // its own, because it leaves other changes open.
  function pbr_tb_evaluation decide_branching(pbr_tb_placement placement, pbr_tb_frame frame,
                                              longint seq, pbr_tb_response response,
                                              logic [63:0] now, output bit ambiguous,
                                              ref pbr_tb_placement opened[$]);
    pbr_tb_choice choices[$];
    placement.model.accepting_choices(frame, seq, response.valid_cycle, now, response.fail, choices);
    if (!placements_overflowed)
      for (int i = 1; i < choices.size(); i++) begin
        pbr_tb_placement next = copy_placement(placement, seq);
        next.result = next.model.decide_choice(frame, choices[i], now, response.fail);
        opened.push_back(next);
      end
    return placement.model.decide(frame, seq, response.valid_cycle, now, response.fail, ambiguous);
  endfunction

  // ---------------------------------------------------------------------------
  // Alternatives of merged placements
  // ---------------------------------------------------------------------------
  // A placement merged from others keeps their report counters and pair
  // positions as alternatives. Before an op reads or frees a pair whose
  // position differs between them, the placement is split into one for
  // each position, so that the op's output can close the wrong ones.
  function void split_pairs(pbr_tb_placement placement, string names[$], longint seq);
    pbr_tb_model own = placement.model;
    string varying[$];
    pbr_tb_alternative done[$];
    foreach (names[n]) if (own.position_varies(names[n])) varying.push_back(names[n]);
    if (varying.size() == 0) return;
    foreach (own.alternatives[i]) begin
      pbr_tb_alternative alternative = own.alternatives[i];
      pbr_tb_placement next;
      bit seen = 0;
      bit moves = 0;
      foreach (varying[n]) if (alternative.positions.exists(varying[n])) moves = 1;
      if (!moves) continue;
      foreach (done[d]) begin
        bit same = 1;
        foreach (varying[n])
        if (done[d].position_of(varying[n]) != alternative.position_of(varying[n])) same = 0;
        if (same) seen = 1;
      end
      if (seen) continue;
      done.push_back(alternative);
      next = copy_placement(placement, seq);
      next.model.rebase(alternative);
      next.model.keep_positions(varying);
      placements.push_back(next);
      placements_split++;
    end
    own.keep_positions(varying);
  endfunction

  function pbr_tb_placement copy_placement(pbr_tb_placement placement, longint origin);
    pbr_tb_placement next = new();
    next.origin = origin;
    next.model = placement.model.duplicate();
    next.model.walk_removed = (placement.model == model) ? walks.recently_removed :
        placement.model.walk_removed;
    next.reports = placement.reports;
    next.slots = placement.slots;
    next.bound = placement.bound;
    return next;
  endfunction

  // Pairs of the orders of reports, in one placement's model
  static function void report_pairs(pbr_tb_model other, pbr_tb_report held[$], int unsigned count,
                                    ref string names[$]);
    for (int unsigned r = 0; r < count && r < held.size(); r++) begin
      longint id = pbr_tb_model::order_key(held[r].port, held[r].client_order_id);
      if (other.orders.exists(id))
        names.push_back(pbr_tb_model::pair_key(other.orders[id].account, other.orders[id].key));
    end
  endfunction

  // Splits every placement on the pairs that the next op and the first
  // count held reports of each can read or free
  function void split_before(string names[$], int unsigned count, longint seq);
    pbr_tb_placement all[$];
    if (!PAIR_LIMIT_EN) return;
    all.push_back(primary());
    foreach (placements[i]) all.push_back(placements[i]);
    foreach (all[i]) begin
      string touched[$] = names;
      report_pairs(all[i].model, all[i].reports, count, touched);
      split_pairs(all[i], touched, seq);
    end
  endfunction

  // A state read back while nothing is in flight closes every placement
  // that does not hold it, each state given by its model or one of its
  // alternatives. When the primary placement does not, the first other
  // that does takes its place.
  function void settle(bit own_holds, bit holds[$]);
    pbr_tb_placement kept[$];
    foreach (placements[i]) begin
      if (holds[i]) kept.push_back(placements[i]);
      else placements_closed++;
    end
    if (!own_holds && kept.size() > 0) take_over(kept.pop_front());
    else if (!own_holds) return;
    placements = kept;
  endfunction

  function void settle_reserved(logic [2:0] kind, int unsigned index, logic [95:0] value);
    bit holds[$];
    foreach (placements[i]) holds.push_back(reserved_read(placements[i].model, kind, index) == value);
    settle(reserved_read(model, kind, index) == value, holds);
  endfunction

  static function logic [95:0] reserved_read(pbr_tb_model other, logic [2:0] kind,
                                             int unsigned index);
    wide_t value;
    case (kind)
      CTL_OP_READ_TRADER: value = other.trader_reserved_of(index);
      CTL_OP_READ_FIRM:   value = other.firm_reserved_of(index);
      default:            value = other.reserved_of(index);
    endcase
    return value[95:0];
  endfunction

  function void settle_pair(int unsigned account, logic [63:0] key, bit found,
                            logic [63:0] position, logic [63:0] buys, logic [63:0] sells);
    bit holds[$];
    foreach (placements[i])
    holds.push_back(pair_holds(placements[i].model, account, key, found, position, buys, sells));
    settle(pair_holds(model, account, key, found, position, buys, sells), holds);
  endfunction

  static function bit pair_holds(pbr_tb_model other, int unsigned account, logic [63:0] key,
                                 bit found, logic [63:0] position, logic [63:0] buys,
                                 logic [63:0] sells);
    pbr_tb_pair pair = PAIR_LIMIT_EN ? other.pair_of(account, key) : null;
    if (found != (pair != null)) return 0;
    if (pair == null) return 1;
    if (buys !== 64'(pair.open_buys) || sells !== 64'(pair.open_sells)) return 0;
    return other.settle_position(pbr_tb_model::pair_key(account, key), longint'(position));
  endfunction

  function void settle_counts(logic [31:0] applied, logic [31:0] unmatched, logic [31:0] overfill,
                              logic [31:0] generated);
    bit holds[$];
    foreach (placements[i])
    holds.push_back(placements[i].model.settle_counts(applied, unmatched, overfill, generated));
    settle(model.settle_counts(applied, unmatched, overfill, generated), holds);
  endfunction

  // Whether one placement allows every later place of the held reports
  // that another with the same state and the same held reports allows.
  // Both free slot lists end with the latest gaps, so the longer holds the
  // shorter.
  static function bit covers(pbr_tb_placement wide, pbr_tb_placement narrow);
    return wide.slots.size() >= narrow.slots.size() && wide.bound >= narrow.bound;
  endfunction

  // A placement that has applied more of the held reports than the primary
  // one, and is in the state that the primary one reaches by applying them
  // now, is dropped. The primary placement can still apply them before the
  // next op, and where that op does not commute with them it tries them
  // there.
  function void drop_eager();
    pbr_tb_report_undo undo[$];
    pbr_tb_placement kept[$];
    longint chain = report_bound;
    int unsigned most = 0;
    bit gone[int unsigned];
    string violations[$] = model.violations;
    foreach (placements[i])
    if (reports.size() > placements[i].reports.size() &&
        reports.size() - placements[i].reports.size() > most)
      most = reports.size() - placements[i].reports.size();
    for (int unsigned k = 1; k <= most; k++) begin
      undo.push_back(model.try_report(reports[k-1]));
      chain = report_deadline(reports[k-1], chain);
      foreach (placements[i]) begin
        pbr_tb_placement other = placements[i];
        if (reports.size() - k != other.reports.size() || other.model.alternatives.size() > 0)
          continue;
        if (other.reports.size() > 0 && other.reports[0] != reports[k]) continue;
        if (slots.size() < other.slots.size() + k || chain < other.bound) continue;
        if (!model.same_risk(other.model) || !model.offset_to(other.model).empty() ||
            !model.config_covers(other.model))
          continue;
        gone[i] = 1;
      end
    end
    for (int i = undo.size() - 1; i >= 0; i--) model.undo_report(undo[i]);
    model.violations = violations;
    foreach (placements[i]) begin
      if (gone.exists(i)) placements_merged++;
      else kept.push_back(placements[i]);
    end
    placements = kept;
  endfunction

  static function bit dominates(pbr_tb_placement wide, pbr_tb_placement narrow);
    return covers(wide, narrow) && wide.model.config_covers(narrow.model);
  endfunction

  function pbr_tb_evaluation decide_held(pbr_tb_decision decision, longint seq, logic [63:0] now,
                                         output bit ambiguous);
    pbr_tb_frame frame = decision.frame;
    pbr_tb_response response = decision.response;
    pbr_tb_placement own;
    pbr_tb_placement kept[$];
    pbr_tb_placement opened[$];
    pbr_tb_evaluation result;
    bit unused;
    string names[$];

    // A decision reads its own pair, and the held reports placed around it
    // can read or free theirs
    if (!frame.malformed())
      names.push_back(pbr_tb_model::pair_key(frame.account(), frame.key()));
    split_before(names, '1, seq);
    own = primary();

    // Other placements, each from the writes of the primary model
    foreach (placements[i]) begin
      pbr_tb_placement placement = placements[i];
      pbr_tb_evaluation outcome;
      placement.model.take_shared(model);
      walks.model = placement.model;
      walks.infer_pending(frame, response.fail, frame.last_cycle + 1,
                          response.valid_cycle - longint'(STAGE_OUTPUT) + 1, 0);
      walks.model = model;
      outcome = place_around(placement, decision, seq, now, unused, opened);
      if (outcome == null) begin
        if (verbose)
          $display("[%0d] seq %0d: the placement opened at seq %0d no longer matches", sys.cycle,
                   seq, placement.origin);
        placements_closed++;
        continue;
      end
      placement.result = outcome;
      kept.push_back(placement);
    end

    result = place_around(own, decision, seq, now, ambiguous, opened);
    take_primary(own);
    foreach (opened[i]) kept.push_back(opened[i]);
    placements_opened += 64'(opened.size());

    // When the primary placement no longer matches, the first other one
    // takes its place
    if (result == null && kept.size() > 0) begin
      pbr_tb_placement next = kept.pop_front();
      take_over(next);
      result = next.result;
    end
    if (result == null) begin
      result = model.decide(frame, seq, response.valid_cycle, now, response.fail, ambiguous);
      if (placements.size() > 0)
        fail($sformatf("seq %0d: no placement of the held reports matches the decision", seq));
    end

    // Placements that share a state are kept once, as the one whose free
    // slots, report deadline and open changes allow all that the other's
    // do. Their report counters and pair positions are kept as
    // alternatives.
    placements.delete();
    foreach (kept[i]) begin
      bit same = 0;
      kept[i].model.commit(frame, kept[i].result, now);
      clear_transients(kept[i].model);
      if (kept[i].reports.size() == reports.size() && kept[i].model.same_risk(model)) begin
        pbr_tb_placement own_now = primary();
        if (dominates(own_now, kept[i])) same = 1;
        else if (dominates(kept[i], own_now)) begin
          slots = kept[i].slots;
          report_bound = kept[i].bound;
          kept[i].model.take_shared(model);
          model.take_config(kept[i].model);
          same = 1;
        end
        if (same) model.merge_alternatives(kept[i].model);
      end
      foreach (placements[j])
      if (!same && kept[i].reports.size() == placements[j].reports.size() &&
          kept[i].model.same_risk(placements[j].model)) begin
        if (dominates(placements[j], kept[i])) same = 1;
        else if (dominates(kept[i], placements[j])) begin
          placements[j].slots = kept[i].slots;
          placements[j].bound = kept[i].bound;
          placements[j].model.take_config(kept[i].model);
          same = 1;
        end
        if (same) placements[j].model.merge_alternatives(kept[i].model);
      end
      if (same) placements_merged++;
      else placements.push_back(kept[i]);
    end
    drop_eager();
    if (placements.size() > placements_most) placements_most = placements.size();
    // Past the limit the check cannot go on exactly, so it fails once and
    // keeps the primary placement alone
    if (placements.size() > PLACEMENTS_MAX) begin
      fail($sformatf(
           "seq %0d: %0d placements of the held reports match every output so far, more than %0d",
           seq, placements.size() + 1, PLACEMENTS_MAX + 1));
      placements.delete();
      placements_overflowed = 1;
    end
    return result;
  endfunction

  // Other placements follow the ops that the primary model applies in
  // sequence order: a report at a known number, and a generated cancel
  function void others_report(longint seq, longint latest);
    pbr_tb_placement kept[$];
    foreach (placements[i]) begin
      pbr_tb_placement placement = placements[i];
      pbr_tb_report report;
      if (placement.reports.size() == 0) begin
        placements_closed++;
        continue;
      end
      report = placement.reports.pop_front();
      placement.slots.delete();
      placement.bound = report_deadline(report, placement.bound);
      if (latest < placement.bound) placement.bound = latest;
      placement.model.take_shared(model);
      placement.model.settle_all_before(seq, report.accept_cycle);
      void'(placement.model.apply_report(report));
      clear_transients(placement.model);
      kept.push_back(placement);
    end
    placements = kept;
  endfunction

  function void others_generated(longint id);
    foreach (placements[i]) begin
      pbr_tb_model other = placements[i].model;
      if (!other.orders.exists(id)) begin
        if (other.walk_removed.exists(id) && !other.walk_removed[id].generated_owed)
          other.generated_cancels++;
        other.walk_removed.delete(id);
        continue;
      end
      if (other.orders[id].generated_owed) other.orders[id].generated_owed = 0;
      else other.apply_generated(other.orders[id]);
      clear_transients(other);
    end
  endfunction

  // Another placement becomes the primary one. The primary model object
  // stays, because the walks and the tests hold it.
  function void take_over(pbr_tb_placement next);
    longint gone[$];
    foreach (model.orders[id]) begin
      if (!next.model.orders.exists(id)) gone.push_back(id);
      else if (model.orders[id].scope_cycle > next.model.orders[id].scope_cycle)
        next.model.orders[id].scope_cycle = model.orders[id].scope_cycle;
    end
    foreach (next.model.walk_removed[id])
    if (!walks.recently_removed.exists(id)) walks.recently_removed[id] = next.model.walk_removed[id];
    next.model.take_shared(model);
    model.take_config(next.model);
    model.take_risk(next.model);
    take_primary(next);
    foreach (gone[i]) walks.forget(gone[i]);
    placements_closed++;
    placements_taken++;
    if (verbose)
      $display("[%0d] the placement opened at seq %0d takes the primary one's place", sys.cycle,
               next.origin);
  endfunction

  // Whether a placement can have sent a generated cancel of an order: the
  // order is live and not cancel-pending, or its cancel-pending comes from
  // a strategy cancel of this walk or from the cancel itself, or a report
  // that followed the cancel removed it
  static function bit sends_generated(pbr_tb_model other, longint id, bit strategy);
    if (!other.orders.exists(id)) return other.walk_removed.exists(id);
    return !other.orders[id].cancel_pending || other.orders[id].generated_owed || strategy;
  endfunction

  // Whether a placement holds a REJECT_CANCEL of an order accepted before a
  // cycle, and its index
  static function int held_reject_cancel(pbr_tb_placement placement, longint id, longint cycle);
    foreach (placement.reports[r]) begin
      pbr_tb_report report = placement.reports[r];
      if (report.kind == REPORT_REJECT_CANCEL && report.accept_cycle < cycle &&
          pbr_tb_model::order_key(report.port, report.client_order_id) == id)
        return r;
    end
    return -1;
  endfunction

  // A generated cancel seen without audit closes every placement that
  // cannot have sent it. A cancel-pending order first takes a held
  // REJECT_CANCEL accepted before the message, which cleared its pending.
  // When the primary placement cannot have sent it, the first other that
  // can takes its place.
  function void generated_seen(longint id, longint cycle, bit strategy);
    pbr_tb_placement kept[$];
    pbr_tb_placement all[$];
    pbr_tb_placement opened[$];
    bit own;

    // Split on the pairs of the held reports that can be applied below
    // before any of them is. The copies that a split inside the loops added
    // were dropped with the placements the loops closed.
    all.push_back(primary());
    foreach (placements[i]) all.push_back(placements[i]);
    foreach (all[i]) begin
      int last = held_reject_cancel(all[i], id, cycle);
      string names[$];
      if (last < 0) continue;
      report_pairs(all[i].model, all[i].reports, last + 1, names);
      split_pairs(all[i], names, next_seq);
    end

    // A held REJECT_CANCEL of the order accepted before the message can have
    // come before the cancel too, where it found no cancel pending
    all.delete();
    all.push_back(primary());
    foreach (placements[i]) all.push_back(placements[i]);
    foreach (all[i]) begin
      pbr_tb_model other = all[i].model;
      int last = held_reject_cancel(all[i], id, cycle);
      pbr_tb_placement next;
      if (last < 0 || !other.orders.exists(id) || other.orders[id].cancel_pending ||
          other.orders[id].generated_owed)
        continue;
      next = copy_placement(all[i], next_seq);
      apply_through(next, last);
      opened.push_back(next);
      placements_opened++;
    end
    if (placements.size() == 0 && opened.size() == 0) return;

    foreach (placements[i]) begin
      pbr_tb_placement placement = placements[i];
      pbr_tb_model other = placement.model;
      int last = held_reject_cancel(placement, id, cycle);
      if (other.orders.exists(id) && other.orders[id].cancel_pending &&
          !other.orders[id].generated_owed && !strategy && last >= 0)
        apply_through(placement, last);
      if (sends_generated(other, id, strategy)) kept.push_back(placement);
      else placements_closed++;
    end
    own = model.orders.exists(id) ? (sends_generated(model, id, strategy) ||
                                     held_reject_cancel(primary(), id, cycle) >= 0) :
        walks.recently_removed.exists(id);
    foreach (opened[i]) kept.push_back(opened[i]);
    if (!own && kept.size() > 0) take_over(kept.pop_front());
    placements = kept;
  endfunction

  // Applies the held reports of another placement through the given one
  function void apply_through(pbr_tb_placement placement, int last);
    pbr_tb_model other = placement.model;
    int unsigned slot_of[$];
    string names[$];
    report_pairs(other, placement.reports, last + 1, names);
    split_pairs(placement, names, next_seq);
    repeat (last + 1) begin
      if (placeable(placement, slot_of) > 0) place_head_report(placement);
      else begin
        pbr_tb_report head = placement.reports.pop_front();
        placement.bound = report_deadline(head, placement.bound);
        other.take_shared(model);
        void'(other.apply_report(head));
        clear_transients(other);
      end
    end
  endfunction

  // Rule one without audit: owed orders that had no generated cancel by
  // the walk end. A placement in which each of them is cancel-pending or
  // removed is not owed them, so when the primary placement is, the first
  // such other takes its place and the rest are closed. Returns whether
  // one did.
  function bit settle_owed(longint ids[$]);
    pbr_tb_placement kept[$];
    if (placements.size() == 0 || ids.size() == 0) return 0;
    foreach (placements[i]) begin
      bit owes = 0;
      foreach (ids[k])
      if (placements[i].model.orders.exists(ids[k]) &&
          !placements[i].model.orders[ids[k]].cancel_pending)
        owes = 1;
      if (owes) placements_closed++;
      else kept.push_back(placements[i]);
    end
    if (kept.size() == 0) return 0;
    take_over(kept.pop_front());
    placements = kept;
    return 1;
  endfunction

  // Applies the held reports through the first REJECT_CANCEL of an order
  // accepted before a cycle
  function void reject_cancel_first(longint id, longint cycle);
    foreach (reports[r]) begin
      if (reports[r].kind == REPORT_REJECT_CANCEL && reports[r].accept_cycle < cycle &&
          pbr_tb_model::order_key(reports[r].port, reports[r].client_order_id) == id) begin
        force_reports(r);
        return;
      end
    end
  endfunction

  // Applies held reports in queue order through the given one, for an
  // output that needs it
  function void force_reports(int unsigned last);
    int unsigned slot_of[$];
    string names[$];
    split_before(names, last + 1, next_seq);
    repeat (last + 1) begin
      pbr_tb_placement own = primary();
      if (own.reports.size() == 0) break;
      if (placeable(own, slot_of) > 0) place_head_report(own);
      else begin
        longint cycle = reports[0].accept_cycle + 1;
        report_bound = report_deadline(reports[0], report_bound);
        walks.before_op(cycle + REPORT_WAIT_MAX);
        process_report(reports.pop_front(), next_seq);
        reports_forced++;
        applied(cycle, 0);
      end
    end
  endfunction

  // Whether every decision and report that arrived before a cycle has been
  // applied
  function bit reached(longint cycle);
    foreach (inflight[p]) if (inflight[p].size() > 0 && inflight[p][0].last_cycle < cycle) return 0;
    foreach (decided[n]) if (decided[n].frame.last_cycle < cycle) return 0;
    if (reports.size() > 0 && reports[0].accept_cycle < cycle && slots.size() == 0) return 0;
    return 1;
  endfunction

  // With nothing in flight, trailing reports and control ops come in order
  function void drain();
    advance();
    if (AUDIT_EN) return;
    foreach (inflight[p]) if (inflight[p].size() > 0) return;
    if (decided.size() > 0) return;

    // Every placement takes its remaining reports after all it has applied
    begin
      string names[$];
      split_before(names, '1, next_seq);
    end
    foreach (placements[i]) begin
      placements[i].slots.delete();
      while (placements[i].reports.size() > 0) begin
        pbr_tb_report report = placements[i].reports.pop_front();
        placements[i].model.take_shared(model);
        void'(placements[i].model.apply_report(report));
        clear_transients(placements[i].model);
      end
    end

    // Held reports take the gaps they fit, which have numbers below the next
    while (reports.size() > 0) begin
      int unsigned slot_of[$];
      pbr_tb_placement own = primary();
      if (placeable(own, slot_of) == 0) break;
      place_head_report(own);
    end
    slots.delete();
    while (reports.size() > 0 || control_cycles.size() > 0) begin
      longint cycle;
      if (control_cycles.size() > 0 &&
          (reports.size() == 0 || control_cycles[0] < reports[0].accept_cycle)) begin
        cycle = control_cycles[0] - CONTROL_ISSUE_EARLY;
        walks.before_op(cycle);
        place_control(next_seq);
      end else begin
        cycle = reports[0].accept_cycle + 1;
        walks.before_op(cycle + REPORT_WAIT_MAX);
        process_report(reports.pop_front(), next_seq);
      end
      applied(cycle, 0);
      next_seq++;
    end
    walks.place_messages();
  endfunction

  function int unsigned unanswered();
    int unsigned count = 0;
    foreach (inflight[p]) count += inflight[p].size();
    return count;
  endfunction

  // Generated cancels still owed on a session are left out, because a test
  // may hold a session off on purpose while it waits for the rest
  function bit idle();
    foreach (inflight[p]) if (inflight[p].size() > 0) return 0;
    foreach (expected_copies[s, p]) if (expected_copies[s][p].size() > 0) return 0;
    return decided.size() == 0 && reports.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one decision
  // ---------------------------------------------------------------------------
  function void process_decision(pbr_tb_decision decision, longint seq);
    pbr_tb_frame frame = decision.frame;
    pbr_tb_response response = decision.response;
    pbr_tb_evaluation result;
    logic [63:0] now;
    longint first_issue, last_issue;
    bit ambiguous;
    logic [7:0] expected_type;
    logic [31:0] expected_client_order_id;
    string where = $sformatf("seq %0d %s", seq, frame.describe());

    // Issue cycle: from c1 up to the response's own fixed latency
    first_issue = frame.last_cycle + 1;
    last_issue  = response.valid_cycle - longint'(STAGE_OUTPUT) + 1;
    if (last_issue < first_issue) last_issue = first_issue;
    model.other_issue_times.delete();
    if (AUDIT_EN) begin
      now = audits[seq].time_of_day();
      if (tod_history.exists(
              first_issue
          ) && tod_history.exists(
              last_issue
          ) && (now < tod_history[first_issue] || now > tod_history[last_issue]))
        fail($sformatf(
             "%s: audit time %0d outside the issue window %0d to %0d",
             where,
             now,
             tod_history[first_issue],
             tod_history[last_issue]
             ));
    end else begin
      now = tod_at(first_issue);
      for (longint c = first_issue + 1; c <= last_issue; c++)
      model.other_issue_times.push_back(tod_at(c));
    end

    walks.infer_pending(frame, response.fail, first_issue, last_issue);
    if (AUDIT_EN)
      result = model.decide(frame, seq, response.valid_cycle, now, response.fail, ambiguous,
                            audits[seq]);
    else result = decide_held(decision, seq, now, ambiguous);
    report_violations();
    if (ambiguous) ambiguous_decisions++;
    if (result.free[CHK_STALE]) stale_from_range++;
    if (verbose) begin
      $display("[%0d] %s: first beat %0d last %0d, expected %08h, seen %s", sys.cycle, where,
               frame.first_cycle, frame.last_cycle, result.fail, response.describe());
    end
    expected_type = frame.malformed() ? 8'h00 : frame.message_type();
    expected_client_order_id = frame.malformed() ? 32'h0 : frame.client_order_id();
    decisions_checked++;

    if (response.status !== (result.approve() ? 8'h01 : 8'h02) ||
        response.fail !== result.fail || response.reason !== 8'(result.reason()))
      fail($sformatf(
           "%s: expected %s bitmap %08h reason %0d, seen %s",
           where,
           result.approve() ? "ack" : "reject",
           result.fail,
           result.reason(),
           response.describe()
           ));
    if (response.client_order_id !== expected_client_order_id || response.message_type !== expected_type ||
        response.spare !== 8'h00)
      fail($sformatf("%s: response fields, seen %s", where, response.describe()));

    if (AUDIT_EN) check_decision_audit(audits[seq], frame, result, seq);
    if (AUDIT_EN) audits.delete(seq);

    coverage.sample_decision(frame.message_type(), frame.malformed(), result.fail);
    if (!frame.malformed() && (result.fail & 32'hE) == 0)
      sample_distances(frame.account(), pbr_tb_model::order_key(frame.port, frame.client_order_id()
                       ), seq);
    if (result.short_tested) begin
      short_sales_tested++;
      coverage.sample_short_sale(result.audit_short(), result.short_restricted, result.short_flag,
                                 result.short_permitted, result.short_usable);
    end
    if (result.stp_tested) begin
      self_trade_tested++;
      if (result.stp_cross) self_trade_crossed++;
      coverage.sample_self_trade(frame.side() == SIDE_BUY, result.stp_cross);
    end
    if (!frame.malformed() && (result.fail & 32'hE) == 0)
      pair_touched(frame.account(), frame.key(), seq, result.stp_tested);
    coverage.sample_levels(result.audit_credit(), result.audit_kill());
    credit_details[result.audit_credit()]++;
    kill_details[result.audit_kill()]++;
    for (int l = 0; l < 3; l++) begin
      if (result.audit_credit() [l]) credit_levels_failed[l]++;
      if (result.audit_kill() [l]) kill_levels_failed[l]++;
    end
    if (!frame.malformed() && (result.fail & FIELD_MASK) == 0) level_touched(frame, result, seq);

    for (int b = 0; b < 32; b++) if (result.fail[b]) check_failures[b]++;
    if (result.approve()) begin
      approvals_checked++;
      port_approvals[frame.port]++;
      session_approvals[frame.session()]++;
      coverage.sample_route(frame.port, frame.session());
      if (check_fairness) approved_frames.push_back(frame);
      expected_copies[frame.session()][frame.port].push_back(frame);
      walks.approved(frame);
      match_copies(frame.session(), frame.port);
    end
    model.commit(frame, result, now);
    if (model.last_add >= 0) begin
      level_adds[model.last_add]++;
      coverage.sample_level_add(level_add_e'(model.last_add));
    end
  endfunction

  function void check_decision_audit(pbr_tb_audit record, pbr_tb_frame frame,
                                     pbr_tb_evaluation result, longint seq);
    logic [7:0] op_kind = frame.malformed() ? 8'd4 : frame.message_type();
    if (record.kind() !== AUD_DECISION || record.sub_kind() !== op_kind ||
        record.port() !== 8'(frame.port) ||
        record.fail() !== result.fail || record.approve() !== result.approve() ||
        record.reason() !== result.reason())
      fail($sformatf(
           "seq %0d: audit decision record kind %0h op %0d port %0d bitmap %08h approve %0d",
           seq,
           record.kind(),
           record.sub_kind(),
           record.port(),
           record.fail(),
           record.approve()
           ));
    // Out-of-range session, account or side values are not compared, because
    // the record holds them at the build's widths
    if (!frame.malformed() && (result.fail & 32'hE) == 0 &&
        (record.session() !== 8'(frame.session()) || record.account() !== 16'(frame.account()) ||
         record.side() !== 8'(frame.side()) || record.key_or_value() !== frame.key() || record.client_order_id() !== frame.client_order_id()))
      fail($sformatf(
           "seq %0d: audit decision fields session %0d account %0d side %0d key %h client_order_id %0d",
           seq,
           record.session(),
           record.account(),
           record.side(),
           record.key_or_value(),
           record.client_order_id()
           ));
    if (!frame.malformed() && frame.message_type() != MSG_CANCEL && (record.quantity() !== frame.quantity() || record.price() !== frame.price()))
      fail($sformatf(
           "seq %0d: audit decision quantity %0d price %0d",
           seq,
           record.quantity(),
           $signed(
               record.price()
           )
           ));
    if (record.rate_fail() !== result.audit_rate())
      fail($sformatf(
           "seq %0d: audit rate buckets %04b, expected %04b",
           seq,
           record.rate_fail(),
           result.audit_rate()
           ));
    if (record.short_fail() !== result.audit_short())
      fail($sformatf(
           "seq %0d: audit short-sale parts %03b, expected %03b",
           seq,
           record.short_fail(),
           result.audit_short()
           ));
    if (record.credit_fail() !== result.audit_credit() || record.kill_fail() !== result.audit_kill() ||
        32'(record.trader()) !== result.trader || 32'(record.firm()) !== result.firm)
      fail($sformatf(
           "seq %0d: audit credit levels %03b kill levels %03b trader %0d firm %0d, expected %03b %03b %0d %0d",
           seq,
           record.credit_fail(),
           record.kill_fail(),
           record.trader(),
           record.firm(),
           result.audit_credit(),
           result.audit_kill(),
           result.trader,
           result.firm
           ));
    if ((frame.malformed() || frame.message_type() == MSG_CANCEL) && record.notional() !== 0)
      fail($sformatf(
           "seq %0d: audit notional %0d of a cancel or malformed frame", seq, record.notional()));
    if (record.time_of_day() < frame.last_tod || record.time_of_day() > frame.last_tod + 4096)
      fail($sformatf(
           "seq %0d: audit time %0d outside the op's window from %0d",
           seq,
           record.time_of_day(),
           frame.last_tod
           ));
  endfunction

  function void process_report(pbr_tb_report report, longint seq);
    int unsigned outcome;
    longint order_id = pbr_tb_model::order_key(report.port, report.client_order_id);
    bit kept_elsewhere = 0;
    report.seq = seq;
    model.settle_all_before(seq, report.accept_cycle);
    report_violations();
    if (!report.malformed() && model.orders.exists(order_id)) begin
      pbr_tb_order order = model.orders[order_id];
      sample_distances(order.account, order_id, seq);
      pair_touched(order.account, order.key, seq, 0);
      level_distances(order.trader, order.firm, seq);
      kept_elsewhere = order.firm != model.firm_of(order.account);
    end
    outcome = model.apply_report(report);
    if (kept_elsewhere && model.released != 0) moved(MOVED_RELEASE);
    coverage.sample_report(report.kind, outcome);
    if (STP_EN && PAIR_LIMIT_EN && model.removed_versions > 0)
      coverage.sample_removal(model.removed_versions, model.removed_shared);
    reports_checked++;
    if (verbose) begin
      $display("[%0d] seq %0d %s accepted at %0d: outcome %0d", sys.cycle, seq, report.describe(),
               report.accept_cycle, outcome);
    end
    if (AUDIT_EN && audits.exists(seq)) begin
      pbr_tb_audit record = audits[seq];
      logic [511:0] expected = model.report_record(report, outcome, seq, record.time_of_day());
      longint issue_cycle;
      if (record.cycle - report.accept_cycle > max_report_delay)
        max_report_delay = record.cycle - report.accept_cycle;
      if (record.raw !== expected)
        fail($sformatf(
             "seq %0d %s: audit report record%s%s%s%s%s%s%s%s%s%s%s%s%s",
             seq,
             report.describe(),
             field_text("kind", record.raw, expected, 0, 8),
             field_text("op kind", record.raw, expected, 8, 8),
             field_text("port", record.raw, expected, 16, 8),
             field_text("session", record.raw, expected, 24, 8),
             field_text("sequence", record.raw, expected, 32, 32),
             field_text("lane 2", record.raw, expected, 128, 64),
             field_text("key", record.raw, expected, 192, 64),
             field_text("client order ID", record.raw, expected, 256, 32),
             field_text("quantity", record.raw, expected, 288, 32),
             field_text("price", record.raw, expected, 320, 64),
             field_text("released notional", record.raw, expected, 384, 96),
             field_text("report type", record.raw, expected, 480, 8),
             field_text("outcome (lane 7 bits 63:40)", record.raw, expected, 488, 24)
             ));
      issue_cycle = issue_cycle_of(record);
      if (issue_cycle < report.accept_cycle || issue_cycle > record.cycle)
        fail($sformatf(
             "seq %0d %s: audit time of cycle %0d, outside %0d to %0d",
             seq,
             report.describe(),
             issue_cycle,
             report.accept_cycle,
             record.cycle
             ));
      audits.delete(seq);
    end
  endfunction

  // One field of a record, named when it differs from the expected one
  static function string field_text(string name, logic [511:0] seen, logic [511:0] expected,
                                    int unsigned low, int unsigned width);
    logic [511:0] mask = ({512{1'b1}} >> (512 - width)) << low;
    if ((seen & mask) === (expected & mask)) return "";
    return $sformatf(" %s %0h, expected %0h;", name, (seen & mask) >> low,
                     (expected & mask) >> low);
  endfunction

  // Ops that read a firm's and a trader's state: new orders and replaces of
  // live orders, and reports
  function void level_touched(pbr_tb_frame frame, pbr_tb_evaluation result, longint seq);
    longint order_id = pbr_tb_model::order_key(frame.port, frame.client_order_id());
    bit live = model.orders.exists(order_id);
    case (frame.message_type())
      MSG_NEW: begin
        level_distances(result.trader, result.firm, seq);
        if (model.orders_away(frame.account()) > 0) moved(MOVED_NEW);
      end
      MSG_REPLACE: begin
        if (live) level_distances(result.trader, result.firm, seq);
        if (live && model.orders[order_id].firm != model.firm_of(model.orders[order_id].account))
          moved(MOVED_REPLACE);
      end
      default: begin
        if (live && model.orders[order_id].firm != model.firm_of(model.orders[order_id].account))
          moved(MOVED_CANCEL);
      end
    endcase
  endfunction

  function void moved(moved_op_e op);
    moved_ops[op]++;
    coverage.sample_moved(op);
  endfunction

  function void level_distances(int unsigned trader, int unsigned firm, longint seq);
    longint trader_gap = trader_seq.exists(trader) ? seq - trader_seq[trader] : 0;
    longint firm_gap = firm_seq.exists(firm) ? seq - firm_seq[firm] : 0;
    coverage.sample_level_distances(trader_gap, firm_gap);
    trader_seq[trader] = seq;
    firm_seq[firm] = seq;
  endfunction

  // Issue distance from an STP-tested op back to the last op on its pair
  function void pair_touched(int unsigned account, logic [63:0] key, longint seq, bit tested);
    string name = pbr_tb_model::pair_key(account, key);
    if (tested && pair_seq.exists(name)) coverage.sample_pair_distance(seq - pair_seq[name]);
    pair_seq[name] = seq;
  endfunction

  function void sample_distances(int unsigned account, longint order_id, longint seq);
    longint account_gap = account_seq.exists(account) ? seq - account_seq[account] : 0;
    longint order_gap = order_seq.exists(order_id) ? seq - order_seq[order_id] : 0;
    coverage.sample_distances(account_gap, order_gap);
    account_seq[account] = seq;
    order_seq[order_id]  = seq;
  endfunction

  // ---------------------------------------------------------------------------
  // Session arbiters: a message waits from its response, or from the first
  // beat of its port's previous approved message, and is granted within
  // N_PORTS messages of its session
  // ---------------------------------------------------------------------------
  function void fairness_check();
    pbr_tb_frame by_session[int unsigned][$];
    longint previous_copy[int unsigned];
    foreach (approved_frames[i]) begin
      pbr_tb_frame frame = approved_frames[i];
      frame.waiting_from = frame.response_cycle;
      if (previous_copy.exists(frame.port) && previous_copy[frame.port] > frame.response_cycle)
        frame.waiting_from = previous_copy[frame.port];
      previous_copy[frame.port] = frame.copy_cycle;
      by_session[frame.session()].push_back(frame);
    end
    foreach (by_session[s]) begin
      pbr_tb_frame frames[$] = by_session[s];
      frames.sort() with (item.copy_cycle);
      foreach (frames[i]) begin
        int unsigned others = 0;
        longint waiting_from = frames[i].waiting_from;
        for (int j = i - 1; j >= 0 && frames[j].copy_cycle > waiting_from; j--)
        if (frames[j].port != frames[i].port) others++;
        if (others > fairness_worst) fairness_worst = others;
        if (others > N_PORTS)
          fail($sformatf(
               "session %0d: port %0d waited %0d messages from cycle %0d to %0d",
               s,
               frames[i].port,
               others,
               waiting_from,
               frames[i].copy_cycle
               ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    drain();
    walks.final_check();
    foreach (inflight[p])
    if (inflight[p].size() > 0)
      fail($sformatf("port %0d: %0d frames never answered", p, inflight[p].size()));
    if (decided.size() > 0)
      fail($sformatf(
           "%0d responses never reached in sequence order (next %0d)", decided.size(), next_seq));
    if (reports.size() > 0) fail($sformatf("%0d reports never placed in sequence", reports.size()));
    if (symbol_expected.size() > 0)
      fail($sformatf("%0d symbol commands without an audit record", symbol_expected.size()));
    if (pin_edges.size() > 0)
      fail($sformatf(
           "%0d kill pin edges from cycle %0d counted by no pin record",
           pin_edges.size(),
           pin_edges[0].response_cycle
           ));
    if (symbol_records.size() > 0)
      fail($sformatf("%0d symbol audit records without a command", symbol_records.size()));
    foreach (expected_copies[s, p])
    if (expected_copies[s][p].size() > 0)
      fail($sformatf(
           "session %0d port %0d: %0d approved messages never seen",
           s,
           p,
           expected_copies[s][p].size()
           ));
    foreach (seen_copies[s, p])
    if (seen_copies[s][p].size() > 0)
      fail($sformatf(
           "session %0d port %0d: %0d messages seen that were not approved",
           s,
           p,
           seen_copies[s][p].size()
           ));
  endfunction

  function void print_latency();
    string lines[string];
    foreach (latency.samples[name, cycles]) begin
      if (!lines.exists(name)) lines[name] = $sformatf("latency %s:", name);
      lines[name] = {
        lines[name], $sformatf(" %0d cycles x%0d", cycles, latency.samples[name][cycles])
      };
    end
    foreach (lines[name]) $display("%s", lines[name]);
  endfunction
endclass
