// =============================================================================
// pbr_tb_walks.svh : mass cancel walks and generated cancels
// =============================================================================

// -----------------------------------------------------------------------------
// One walk request and the orders it owes a generated cancel
// -----------------------------------------------------------------------------
localparam int unsigned OWED = 0;
localparam int unsigned OWED_CANCELLED = 1;

class pbr_tb_walk_request;
  int unsigned kind;
  bit          pin;

  // The kill took effect no earlier than cycle and no later than
  // response_cycle. The start point is counted from the earlier bound, so
  // the orders taken at it are never more than the specification owes.
  longint      cycle;
  longint      response_cycle;
  longint      start_cycle;

  // The kill is surely in force in every reading from this cycle, which is
  // no earlier than the start point. Scopes are judged from here.
  longint      judge_from;

  bit          taken;
  bit          closed;
  longint      end_cycle         = -1;

  // State of each owed order, and the issue cycle of its generated cancel
  int unsigned owed[longint];
  longint      cancel_cycle[longint];
  int unsigned owed_at_start;

  function string describe();
    return $sformatf("walk request of kind %0d%s at cycle %0d (start %0d)", kind, pin ? " (pin)" : "",
                     cycle, start_cycle);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Generated cancel as the model expects it on a session stream
// -----------------------------------------------------------------------------
class pbr_tb_generated;
  int unsigned        session;
  int unsigned        port;
  logic        [63:0] beats           [$];
  longint             seq             = -1;
  longint             issue_cycle     = -1;
  longint             order_id;
  longint             first_cycle;
  longint             valid_cycle;

  function string describe();
    return $sformatf("generated cancel of order %0d/%0d on session %0d, seq %0d", port,
                     beats[2][31:0], session, seq);
  endfunction
endclass

typedef class pbr_tb_scoreboard;

class pbr_tb_walks;
  pbr_tb_model          model;
  pbr_tb_coverage       coverage;
  pbr_tb_scoreboard     scoreboard;
  virtual pbr_tb_sys_if sys;

  pbr_tb_walk_request   requests         [$];
  pbr_tb_walk_request   open_requests    [$];
  longint               last_request_cycle = -1;
  longint               last_end_cycle   = -1;

  // Scope epoch at which the owed orders were last judged, and whether a
  // write near that cycle could still read either way
  longint unsigned      judged_epoch;
  bit                   judged_unsettled = 1;

  // Generated cancels by session: expected from the model and seen
  pbr_tb_generated      expected[int unsigned][$];
  pbr_tb_generated      seen[int unsigned][$];

  // Without audit, messages wait for the model to reach their cycle
  pbr_tb_generated      unplaced[$];
  bit                   placing;

  // Orders that had a generated cancel since their last cancel-pending
  // episode began, with the issue cycle (or message cycle) of the last one
  longint               last_cancel_cycle[longint];

  // Approved strategy messages by port, in sequence order, until granted
  pbr_tb_frame          ungranted[int unsigned][$];

  // Without audit: the first request since the last walk end seen, and
  // the cycle of the last strategy cancel that made each order
  // cancel-pending
  longint               walk_begin_cycle   = -1;
  longint               strategy_cancel_cycle[longint];

  // Without audit: orders removed during a walk, because a fill or confirm
  // decided after a generated cancel may be applied before its message is
  // judged
  pbr_tb_order          recently_removed[longint];

  // Walk time terms, counted from the latest request
  longint               orders_at_request;
  longint               approvals_since;
  longint               frames_since;
  longint               reports_since;
  longint               controls_since;
  longint               generated_since[int unsigned];

  // Most generated cancels a session can take: its live orders at the
  // latest request and its new orders since
  longint               session_orders[int unsigned];
  bit                   ports_since[int unsigned][int unsigned];
  bit                   ungranted_at_request;
  longint               last_generated_beat;

  // Set once pass waiting has been read as 1, and the last walk's length
  // from its latest request to its end as seen
  bit                   saw_waiting;
  longint               walk_cycles;

  // Last cycle in which a session link had been held off for the stall
  // time or longer
  longint               last_stall_cycle   = -1;

  // Results
  longint unsigned      walk_requests;
  longint unsigned      walk_extensions;
  longint unsigned      generated_checked;
  longint unsigned      generated_records;
  longint unsigned      sequence_gaps;
  longint unsigned      rule_one_checked;
  longint unsigned      rule_one_walks;
  longint unsigned      skipped_pending;
  longint unsigned      left_scope;
  longint unsigned      head_holds;

  function new(pbr_tb_model model, pbr_tb_coverage coverage, virtual pbr_tb_sys_if sys);
    this.model = model;
    this.coverage = coverage;
    this.sys = sys;
  endfunction

  function void reset();
    requests.delete();
    open_requests.delete();
    last_request_cycle = -1;
    last_end_cycle = -1;
    judged_unsettled = 1;
    expected.delete();
    seen.delete();
    unplaced.delete();
    placing = 0;
    last_cancel_cycle.delete();
    ungranted.delete();
    walk_begin_cycle = -1;
    strategy_cancel_cycle.delete();
    recently_removed.delete();
    pbr_tb_model::generated_waiting.delete();
    last_stall_cycle = -1;
    restart_terms();
  endfunction

  function void restart_terms();
    orders_at_request = longint'(model.orders.size()) + longint'(scoreboard.unanswered());
    approvals_since = 0;

    // Messages and reports still waiting for their slot are ready during
    // the walk too
    frames_since = longint'(scoreboard.unanswered());
    reports_since = longint'(scoreboard.reports.size());
    controls_since = 0;
    generated_since.delete();
    session_orders.delete();
    foreach (model.orders[id])
    session_orders[model.orders[id].session] = session_orders.exists(model.orders[id].session) ?
        session_orders[model.orders[id].session] + 1 : 1;
    foreach (scoreboard.inflight[p]) begin
      pbr_tb_frame frames[$] = scoreboard.inflight[p];
      foreach (frames[f])
      if (!frames[f].malformed())
        session_orders[frames[f].session()] = session_orders.exists(frames[f].session()) ?
            session_orders[frames[f].session()] + 1 : 1;
    end
    ports_since.delete();
    ungranted_at_request = 0;
    foreach (scoreboard.inflight[p]) begin
      pbr_tb_frame frames[$] = scoreboard.inflight[p];
      foreach (frames[f]) if (!frames[f].malformed()) ports_since[frames[f].session()][p] = 1;
    end
    foreach (ungranted[p]) begin
      pbr_tb_frame frames[$] = ungranted[p];
      foreach (frames[f])
      if (frames[f].copy_cycle < 0) begin
        ports_since[frames[f].session()][p] = 1;
        ungranted_at_request = 1;
      end
    end
    last_generated_beat = -1;
    saw_waiting = 0;
  endfunction

  function void frame_sent(pbr_tb_frame frame);
    if (open_requests.size() == 0) return;
    frames_since++;
    if (!frame.malformed()) ports_since[frame.session()][frame.port] = 1;
  endfunction

  function void report_sent();
    if (open_requests.size() > 0) reports_since++;
  endfunction

  function void control_issued();
    if (open_requests.size() > 0) controls_since++;
  endfunction

  // Walk time bound of the specification from the latest request. The
  // issue factor is taken from the traffic seen: 8 with any report, 4 with
  // any message, else 1. Tight gives the bound for random client order IDs,
  // ready outputs and no stalled session.
  function longint walk_bound(bit tight);
    longint k = (reports_since > 0) ? 8 : (frames_since > 0) ? 4 : 1;
    longint cancels[N_SESSIONS];
    longint ports[N_SESSIONS];

    // A session's count of generated cancels is known only at the end, so
    // it is taken as the most its orders allow
    for (int unsigned session = 0; session < N_SESSIONS; session++) begin
      cancels[session] = 0;
      ports[session]   = 0;
      if (session_orders.exists(session)) cancels[session] = session_orders[session];
      if (generated_since.exists(session) && generated_since[session] > cancels[session])
        cancels[session] = generated_since[session];
      if (ports_since.exists(session)) ports[session] = longint'(ports_since[session].size());
    end

    // Control ops and reports take slots that the issue factor leaves out
    return walk_time_bound(
        k,
        orders_at_request + approvals_since,
        controls_since + reports_since,
        cancels,
        ports,
        frames_since > 0 || ungranted_at_request,
        tight
    );
  endfunction

  function void fail(string text);
    scoreboard.fail(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Requests and the walk window
  // ---------------------------------------------------------------------------
  function void request(int unsigned kind, bit pin, longint cycle, longint response_cycle);
    pbr_tb_walk_request walk_request = new();
    walk_request.kind = kind;
    walk_request.pin = pin;
    walk_request.cycle = cycle;
    walk_request.response_cycle = response_cycle;
    walk_request.start_cycle = cycle + WALK_START_CYCLES;
    walk_request.judge_from = response_cycle + SCOPE_SKEW;
    if (walk_request.judge_from < walk_request.start_cycle)
      walk_request.judge_from = walk_request.start_cycle;
    if (open_requests.size() > 0) begin
      walk_extensions++;
      coverage.sample_walk(WALK_EXTENDED);
    end else walk_begin_cycle = cycle;
    requests.push_back(walk_request);
    open_requests.push_back(walk_request);
    last_request_cycle = response_cycle;
    restart_terms();
    walk_requests++;
    coverage.sample_request(kind, pin);
    if (scoreboard.verbose) $display("[%0d] %s", sys.cycle, walk_request.describe());
  endfunction

  // Whether a walker op can have been issued in some cycle from first to
  // last. Before any end is seen, a walk stays possible.
  function bit possible(longint first, longint last);
    foreach (requests[r]) begin
      if (requests[r].cycle > last + 1) continue;
      if (!requests[r].closed || requests[r].end_cycle >= first) return 1;
    end
    return 0;
  endfunction

  function bit any_open();
    return open_requests.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Owed orders
  // ---------------------------------------------------------------------------
  // Scope of some orders read in a cycle: in some reading of the kill and
  // enable writes near it (any), and in every reading (all)
  function void scope_at(longint cycle, longint ids[$], ref bit any[longint], ref bit all[longint]);
    any.delete();
    all.delete();
    foreach (ids[i]) begin
      logic [CANCEL_ENABLES-1:0] may, must;
      if (!model.orders.exists(ids[i])) begin
        any[ids[i]] = 0;
        all[ids[i]] = 0;
        continue;
      end
      model.scope_bits(model.orders[ids[i]], cycle, may, must);
      any[ids[i]] = may != 0;
      all[ids[i]] = must != 0;
    end
  endfunction

  // Called before the scoreboard applies an op that may have been issued as
  // late as the given cycle. Requests whose start point it may follow take
  // their owed orders first.
  function void before_op(longint latest_cycle);
    foreach (open_requests[r])
    if (!open_requests[r].taken && open_requests[r].start_cycle <= latest_cycle)
      take_owed(open_requests[r]);
  endfunction

  // Every order live, not cancel-pending and in a killed scope in both
  // readings of the writes
  function void take_owed(pbr_tb_walk_request walk_request);
    longint ids[$];
    bit any[longint];
    bit all[longint];
    walk_request.taken = 1;
    foreach (model.orders[id]) ids.push_back(id);
    scope_at(walk_request.judge_from, ids, any, all);
    foreach (ids[i]) begin
      pbr_tb_order order = model.orders[ids[i]];
      if (any[ids[i]]) order.scope_cycle = walk_request.judge_from;
      if (!all[ids[i]]) continue;
      if (order.cancel_pending) begin
        skipped_pending++;
        coverage.sample_walk(WALK_SKIPPED_PENDING);
      end else walk_request.owed[ids[i]] = OWED;
    end
    walk_request.owed_at_start = walk_request.owed.size();
    if (scoreboard.verbose)
      $display("[%0d] %s owes %0d orders", sys.cycle, walk_request.describe(),
               walk_request.owed.size());
  endfunction

  // Called after every op the scoreboard applies, with its issue cycle (or
  // earliest bound). Orders removed, made cancel-pending by a strategy
  // cancel, or out of scope in either reading are no longer owed.
  function void after_op(longint cycle);
    bit unsettled;
    longint ids[$];
    bit any[longint];
    bit all[longint];
    foreach (model.removed_orders[i]) begin
      longint id = model.removed_orders[i];
      if (!AUDIT_EN && model.removed_records.exists(id) && open_requests.size() > 0)
        recently_removed[id] = model.removed_records[id];
      last_cancel_cycle.delete(model.removed_orders[i]);
      strategy_cancel_cycle.delete(model.removed_orders[i]);
      release_owed(model.removed_orders[i]);
    end
    foreach (model.cancelled_orders[i]) begin
      release_owed(model.cancelled_orders[i]);
      strategy_cancel_cycle[model.cancelled_orders[i]] = cycle;
    end
    model.removed_orders.delete();
    model.removed_records.delete();
    model.cancelled_orders.delete();
    if (open_requests.size() == 0) return;
    unsettled = model.scope_unsettled(cycle);
    if (model.scope_epoch == judged_epoch && !unsettled && !judged_unsettled) return;
    judged_epoch = model.scope_epoch;
    judged_unsettled = unsettled;

    // Without audit a generated cancel is judged against every scope its
    // order was seen in during the walk, so every live order is looked at
    if (!AUDIT_EN) foreach (model.orders[id]) ids.push_back(id);
    else
      foreach (open_requests[r])
      foreach (open_requests[r].owed[id]) if (open_requests[r].owed[id] == OWED) ids.push_back(id);
    scope_at(cycle, ids, any, all);
    if (!AUDIT_EN) foreach (ids[i]) if (any[ids[i]]) model.orders[ids[i]].scope_cycle = cycle;
    foreach (open_requests[r]) begin
      longint dropped[$];
      if (cycle < open_requests[r].judge_from) continue;
      foreach (open_requests[r].owed[id])
      if (open_requests[r].owed[id] == OWED && all.exists(id) && !all[id]) dropped.push_back(id);
      foreach (dropped[i]) begin
        open_requests[r].owed.delete(dropped[i]);
        left_scope++;
        coverage.sample_walk(WALK_LEFT_SCOPE);
      end
    end
  endfunction

  // An owed order out of scope in some reading at any cycle from the start
  // point to the end is no longer owed. The scope changes only at kill and
  // enable writes, so it is judged on each side of every write in that time.
  function void judge_interval(pbr_tb_walk_request walk_request, longint end_cycle);
    longint cycles[$];
    longint ids[$];
    pbr_tb_change changes[$];
    foreach (model.scope_history[i]) changes.push_back(model.scope_history[i]);
    foreach (model.pending[i])
    if (pbr_tb_model::scope_table(model.pending[i].table_id)) changes.push_back(model.pending[i]);
    foreach (changes[i]) begin
      longint early = changes[i].effect_first - SCOPE_SKEW + 1;
      longint late = changes[i].effect_last + SCOPE_SKEW;
      if (late < walk_request.judge_from || early > end_cycle) continue;
      cycles.push_back((early < walk_request.judge_from) ? walk_request.judge_from : early);
      cycles.push_back((late > end_cycle) ? end_cycle : late);
    end
    cycles.push_back(end_cycle);
    foreach (walk_request.owed[id]) if (walk_request.owed[id] == OWED) ids.push_back(id);
    foreach (cycles[c]) begin
      bit any[longint];
      bit all[longint];
      scope_at(cycles[c], ids, any, all);
      foreach (ids[i])
      if (walk_request.owed.exists(ids[i]) && !all[ids[i]] && model.orders.exists(ids[i])) begin
        walk_request.owed.delete(ids[i]);
        left_scope++;
        coverage.sample_walk(WALK_LEFT_SCOPE);
      end
    end
  endfunction

  // Whether an order was in a killed scope in some reading at some cycle
  // from first to last: at either end, at every start point, or on either
  // side of a kill or enable write in between
  function bit in_scope_since(pbr_tb_order order, longint first, longint last);
    longint cycles[$];
    pbr_tb_change changes[$];
    if (order.scope_cycle >= first) return 1;
    foreach (model.scope_history[i]) changes.push_back(model.scope_history[i]);
    foreach (model.pending[i])
    if (pbr_tb_model::scope_table(model.pending[i].table_id)) changes.push_back(model.pending[i]);
    cycles.push_back(first);
    cycles.push_back(last);
    foreach (requests[r])
    if (requests[r].judge_from >= first && requests[r].judge_from <= last)
      cycles.push_back(requests[r].judge_from);
    foreach (changes[i]) begin
      longint early = changes[i].effect_first - SCOPE_SKEW + 1;
      longint late = changes[i].effect_last + SCOPE_SKEW;
      if (early - 1 >= first && early - 1 <= last) cycles.push_back(early - 1);
      if (early >= first && early <= last) cycles.push_back(early);
      if (late >= first && late <= last) cycles.push_back(late);
    end
    foreach (cycles[c]) begin
      logic [CANCEL_ENABLES-1:0] may, must;
      model.scope_bits(order, cycles[c], may, must);
      if (may != 0) return 1;
    end
    return 0;
  endfunction

  // Owed orders still without a generated cancel, of requests that a walk
  // end seen in a cycle closes. A request that has not taken its orders yet
  // counts as one.
  function int unsigned unpaid(longint end_cycle);
    int unsigned count = 0;
    foreach (open_requests[r])
    if (open_requests[r].response_cycle + WALK_STATUS_DELAY <= end_cycle) begin
      if (!open_requests[r].taken) count++;
      foreach (open_requests[r].owed[id]) if (open_requests[r].owed[id] == OWED) count++;
    end
    return count;
  endfunction

  // An order that another placement of the held reports had removed
  function void forget(longint id);
    last_cancel_cycle.delete(id);
    strategy_cancel_cycle.delete(id);
    release_owed(id);
  endfunction

  function void release_owed(longint id);
    foreach (open_requests[r])
    if (open_requests[r].owed.exists(id) && open_requests[r].owed[id] == OWED)
      open_requests[r].owed.delete(id);
  endfunction

  // A generated cancel pays what every open request owes its order
  function void paid(longint id, longint cycle);
    foreach (open_requests[r])
    if (open_requests[r].owed.exists(id) && open_requests[r].owed[id] == OWED) begin
      open_requests[r].owed[id] = OWED_CANCELLED;
      open_requests[r].cancel_cycle[id] = cycle;
    end
  endfunction

  // Rule one at a walk end seen in end_cycle: every order still owed by a
  // request made before the end has had its generated cancel by then
  function void close(longint end_cycle);
    pbr_tb_walk_request still_open[$];
    foreach (open_requests[r]) begin
      pbr_tb_walk_request walk_request = open_requests[r];
      if (walk_request.response_cycle + WALK_STATUS_DELAY > end_cycle) begin
        still_open.push_back(walk_request);
        continue;
      end
      if (!walk_request.taken) take_owed(walk_request);
      judge_interval(walk_request, end_cycle);
      walk_request.closed = 1;
      walk_request.end_cycle = end_cycle;
      rule_one_walks++;
      if (!AUDIT_EN) begin
        longint unpaid_ids[$];
        foreach (walk_request.owed[id]) if (walk_request.owed[id] == OWED) unpaid_ids.push_back(id);
        if (scoreboard.settle_owed(unpaid_ids))
          foreach (unpaid_ids[i]) begin
            walk_request.owed.delete(unpaid_ids[i]);
            if (!model.orders.exists(unpaid_ids[i])) forget(unpaid_ids[i]);
          end
      end
      foreach (walk_request.owed[id]) begin
        if (walk_request.owed[id] == OWED)
          fail($sformatf(
               "%s: order %0d/%0d was live and in a killed scope from the start point to the end at cycle %0d, and had no generated cancel",
               walk_request.describe(),
               id >> 32,
               id[31:0],
               end_cycle
               ));
        else if (AUDIT_EN && walk_request.cancel_cycle[id] > end_cycle)
          fail($sformatf(
               "%s: order %0d/%0d had its generated cancel in cycle %0d, after the walk ended in %0d",
               walk_request.describe(),
               id >> 32,
               id[31:0],
               walk_request.cancel_cycle[id],
               end_cycle
               ));
        else rule_one_checked++;
      end
    end
    open_requests = still_open;
    last_end_cycle = end_cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Generated cancel from the order record
  // ---------------------------------------------------------------------------
  static function pbr_tb_generated build(pbr_tb_order order);
    pbr_tb_generated message = new();
    logic [7:0] flags = '0;
    flags[GENERATED_FLAG_BIT] = 1'b1;
    message.session = order.session;
    message.port = order.port;
    message.order_id = pbr_tb_model::order_key(order.port, order.client_order_id);
    message.beats.push_back({16'(order.trader), 16'(order.account), flags, order.side,
                             8'(order.session), MSG_CANCEL});
    message.beats.push_back(order.key);
    message.beats.push_back({32'h0, order.client_order_id});
    message.beats.push_back(64'h0);
    return message;
  endfunction

  static function bit is_generated(logic [63:0] beats[$]);
    return beats.size() == BEATS_SHORT && beats[0][7:0] == MSG_CANCEL &&
        beats[0][24+GENERATED_FLAG_BIT];
  endfunction

  // ---------------------------------------------------------------------------
  // With audit: the record of a generated cancel, at its sequence number
  // ---------------------------------------------------------------------------
  function void process_record(pbr_tb_audit record, longint seq, longint issue_cycle);
    pbr_tb_change open_changes[$];
    longint id = pbr_tb_model::order_key(32'(record.port()), record.client_order_id());
    pbr_tb_order order;
    pbr_tb_generated message;
    logic [CANCEL_ENABLES-1:0] may, must;
    string where = $sformatf("seq %0d generated cancel of order %0d/%0d", seq, record.port(),
                             record.client_order_id());
    generated_records++;

    // Writes with a record are placed by it. The 16-cycle rule speaks of
    // strategy messages, so it is not applied to a generated cancel.
    model.settle(seq, -1, -1, open_changes);
    scoreboard.report_violations();
    if (!possible(issue_cycle, issue_cycle))
      fail($sformatf("%s: issued in cycle %0d, when no walk can be active", where, issue_cycle));
    if (!model.orders.exists(id)) begin
      fail($sformatf("%s: no such live order", where));
      return;
    end
    order = model.orders[id];
    if (order.cancel_pending) fail($sformatf("%s: the order is already cancel-pending", where));

    // In a killed scope in some reading of the writes near its read
    model.scope_bits(order, issue_cycle, may, must);
    if (may == 0)
      fail($sformatf(
           "%s: the order (session %0d account %0d firm %0d trader %0d) is in no killed scope",
           where,
           order.session,
           order.account,
           order.firm,
           order.trader
           ));
    check_record(record, order, may, must, where);
    for (int k = 0; k < CANCEL_ENABLES; k++) if (record_kinds(record) [k]) coverage.sample_cancel_kind(k);

    model.apply_generated(order);
    paid(id, issue_cycle);
    repeat_check(id, issue_cycle, where);

    message = build(order);
    message.seq = seq;
    message.issue_cycle = issue_cycle;
    expected[message.session].push_back(message);
    match(message.session);
  endfunction

  // Every field but the time of day and the matched kinds is known from
  // the order. A kind is matched when it may be set in some reading and
  // must be when it is set in every reading.
  function void check_record(pbr_tb_audit record, pbr_tb_order order,
                             logic [CANCEL_ENABLES-1:0] may, logic [CANCEL_ENABLES-1:0] must,
                             string where);
    logic [511:0] expected = '0;
    logic [511:0] mask = '1;
    logic [CANCEL_ENABLES-1:0] kinds = record_kinds(record);
    expected[7:0] = AUDIT_KIND_GENERATED;
    expected[15:8] = MSG_CANCEL;
    expected[23:16] = 8'(order.port);
    expected[31:24] = 8'(order.session);
    expected[63:32] = record.seq();
    mask[64+:64] = '0;
    mask[128+:CANCEL_ENABLES] = '0;
    expected[128+32+:16] = 16'(order.account);
    expected[128+48+:8] = order.side;
    expected[128+63] = 1'b1;
    expected[192+:64] = order.key;
    expected[256+:32] = order.client_order_id;
    expected[448+32+:12] = 12'(order.trader);
    expected[448+58+:6] = 6'(order.firm);
    if (((record.raw ^ expected) & mask) != 0)
      fail($sformatf(
           "%s: record lanes 0 and 2 to 7 %h %h %h %h %h %h %h, expected %h %h %h %h %h %h %h",
           where,
           record.lane(0),
           record.lane(2),
           record.lane(3),
           record.lane(4),
           record.lane(5),
           record.lane(6),
           record.lane(7),
           expected[0+:64],
           expected[128+:64],
           expected[192+:64],
           expected[256+:64],
           expected[320+:64],
           expected[384+:64],
           expected[448+:64]
           ));
    if ((kinds & ~may) != 0 || (must & ~kinds) != 0)
      fail($sformatf(
           "%s: record matches kill kinds %05b, expected at least %05b and at most %05b",
           where,
           kinds,
           must,
           may
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Repeat check
  // ---------------------------------------------------------------------------
  // A probe's keys reach the key queue three cycles after its issue and
  // wait two more before a generated cancel takes one
  localparam longint PROBE_TO_CANCEL_CYCLES = 6;

  // Earliest issue cycle of the probe behind a generated cancel, the index
  // of the first request of its walk and that request's cycle. Probes are
  // issued one per cycle from the start point S, each moving the pointer p
  // on by one, so position q is probed no earlier than
  // S + ((q - p) mod positions). A walk of one request ends where it began,
  // and each further request can move the end by its distance from the
  // first request plus two probes left in the output buffer. The pointer
  // is therefore kept as the range 0 to spread.
  function void first_visit(longint id, longint cancel_cycle, output longint bound,
                            output int first_request, output longint begin_cycle);
    longint positions = longint'(BOOK_BUCKETS) + 1;
    longint spread = 0;
    longint nearest = longint'(BOOK_BUCKETS);
    longint candidate;
    int index = 0;

    // Nearest position of the order: a candidate bucket or the overflow store
    candidate = longint'(hash_book(1'b0, PORT_W'(id >> 32), COID_W'(id)));
    if (candidate < nearest) nearest = candidate;
    candidate = longint'(hash_book(1'b1, PORT_W'(id >> 32), COID_W'(id)));
    if (candidate < nearest) nearest = candidate;
    bound = cancel_cycle - PROBE_TO_CANCEL_CYCLES;
    first_request = requests.size();
    begin_cycle = cancel_cycle;

    // A request joins the walk before it unless every request of that walk
    // had been seen ended by its request cycle
    while (index < requests.size()) begin
      int last = index;
      longint begin_request = requests[index].cycle;
      longint last_response = requests[index].response_cycle;
      bit open = !requests[index].closed;
      longint end_cycle = requests[index].end_cycle;
      while (last + 1 < requests.size() && (open || requests[last+1].cycle <= end_cycle)) begin
        last++;
        if (requests[last].cycle < begin_request) begin_request = requests[last].cycle;
        if (requests[last].response_cycle > last_response)
          last_response = requests[last].response_cycle;
        if (!requests[last].closed) open = 1;
        else if (requests[last].end_cycle > end_cycle) end_cycle = requests[last].end_cycle;
      end

      if (begin_request <= cancel_cycle && (open || end_cycle >= cancel_cycle)) begin
        longint offset = (nearest > spread) ? nearest - spread : 0;
        longint earliest = begin_request + WALK_START_CYCLES + offset;
        if (earliest < bound) bound = earliest;
        if (index < first_request) begin
          first_request = index;
          begin_cycle   = begin_request;
        end
      end

      if (last > index) spread += last_response - begin_request + 2 * (longint'(last) - longint'(index));
      if (spread >= positions) spread = positions;
      index = last + 1;
    end
  endfunction

  // An order cancelled again needs a REJECT_CANCEL of the earlier cancel,
  // which the cancel-pending test of the record covers, and a pass that
  // starts after the earlier probe. That is a later request whose start
  // point can follow the probe's earliest issue, a later walk, or an extra
  // pass. An extra pass needs a session that was out of room for the stall
  // time, so a session link held off that long since the walk began stands
  // for one.
  function void repeat_check(longint id, longint cycle, string where);
    if (AUDIT_EN && last_cancel_cycle.exists(id)) begin
      longint bound;
      int first_request;
      longint begin_cycle;
      bit again;
      first_visit(id, last_cancel_cycle[id], bound, first_request, begin_cycle);
      again = last_stall_cycle >= begin_cycle;
      for (int r = first_request + 1; r < requests.size(); r++)
      if (requests[r].response_cycle + WALK_START_CYCLES >= bound &&
          requests[r].cycle + WALK_START_CYCLES <= cycle)
        again = 1;
      if (!again)
        fail($sformatf(
             "%s: second generated cancel, the first in cycle %0d from a probe in or after cycle %0d, with no later start point, extra pass or walk before it",
             where,
             last_cancel_cycle[id],
             bound
             ));
      else coverage.sample_walk(WALK_CANCELLED_AGAIN);
    end
    last_cancel_cycle[id] = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Messages on the session streams
  // ---------------------------------------------------------------------------
  // Approved strategy messages are kept by port until well after their
  // grant, for the order check of generated cancels
  function void approved(pbr_tb_frame frame);
    while (ungranted.exists(
        frame.port
    ) && ungranted[frame.port].size() > 0 && ungranted[frame.port][0].copy_cycle >= 0 &&
           ungranted[frame.port][0].copy_cycle + 20000 < sys.cycle)
    void'(ungranted[frame.port].pop_front());
    ungranted[frame.port].push_back(frame);
    if (open_requests.size() > 0 && frame.message_type() == MSG_NEW) begin
      approvals_since++;
      session_orders[frame.session()] = session_orders.exists(frame.session()) ?
          session_orders[frame.session()] + 1 : 1;
    end
  endfunction

  function void message_seen(pbr_tb_copy copy);
    pbr_tb_generated message = new();
    message.session = copy.session;
    message.port = copy.tid;
    message.beats = copy.beats;
    message.first_cycle = copy.first_cycle;
    message.valid_cycle = copy.valid_cycle;
    if (open_requests.size() > 0) begin
      generated_since[copy.session] = generated_since.exists(copy.session) ?
          generated_since[copy.session] + 1 : 1;
      last_generated_beat = copy.first_cycle + longint'(copy.beats.size()) - 1;
    end
    if (AUDIT_EN) begin
      seen[copy.session].push_back(message);
      match(copy.session);
    end else begin
      longint id = pbr_tb_model::order_key(message.port, message.beats[2][31:0]);
      if (!pbr_tb_model::generated_waiting.exists(id))
        pbr_tb_model::generated_waiting[id] = message.first_cycle;
      unplaced.push_back(message);
      place_messages();
    end
  endfunction

  function void match(int unsigned session);
    while (expected.exists(
        session
    ) && seen.exists(
        session
    ) && expected[session].size() > 0 && seen[session].size() > 0) begin
      pbr_tb_generated want = expected[session].pop_front();
      pbr_tb_generated got = seen[session].pop_front();
      generated_checked++;
      coverage.sample_walk(WALK_SENT);
      if (got.port != want.port || got.beats != want.beats)
        fail($sformatf(
             "session %0d: generated cancel TID %0d beats %h %h %h %h, expected %s: TID %0d beats %h %h %h %h",
             session,
             got.port,
             got.beats[0],
             got.beats[1],
             got.beats[2],
             got.beats[3],
             want.describe(),
             want.port,
             want.beats[0],
             want.beats[1],
             want.beats[2],
             want.beats[3]
             ));
      head_check(want, got);
    end
  endfunction

  // The cancel is granted only after every approved message of its port
  // with a smaller sequence number has been granted on its own session.
  // Each session's output buffer keeps grant order, so on the cancel's own
  // session such a message must be seen first. On another session a grant
  // can sit unseen in that session's buffer, so a late message there is
  // only counted as a hold.
  function void head_check(pbr_tb_generated want, pbr_tb_generated got);
    bit held = 0;
    pbr_tb_frame frames[$];
    if (!ungranted.exists(want.port)) return;
    frames = ungranted[want.port];
    foreach (frames[i]) begin
      pbr_tb_frame frame = frames[i];
      if (frame.seq < 0 || frame.seq > want.seq) continue;
      if (frame.session() == want.session &&
          (frame.copy_cycle < 0 || frame.copy_cycle > got.first_cycle))
        fail($sformatf(
             "%s was sent in cycle %0d ahead of the older approved message of its port on its session, seq %0d (%s)",
             want.describe(),
             got.first_cycle,
             frame.seq,
             (frame.copy_cycle < 0) ? "not yet sent" : $sformatf("sent in cycle %0d", frame.copy_cycle)
             ));
      if (frame.copy_valid_cycle < 0 || frame.copy_valid_cycle > want.issue_cycle + HEAD_OFFER_CYCLES)
        held = 1;
    end
    if (held) begin
      head_holds++;
      coverage.sample_walk(WALK_HEAD_HOLD);
    end
  endfunction

  // Without audit the sequence number of a generated cancel is unknown, but
  // the new order it cancels is older and on the same session
  function void order_first(longint id, pbr_tb_generated got, string where);
    pbr_tb_frame latest;
    pbr_tb_frame frames[$];
    if (!ungranted.exists(got.port)) return;
    frames = ungranted[got.port];
    foreach (frames[i]) begin
      pbr_tb_frame frame = frames[i];
      if (frame.message_type() == MSG_NEW && frame.client_order_id() == id[31:0]) latest = frame;
    end
    if (latest != null && (latest.copy_cycle < 0 || latest.copy_cycle > got.first_cycle))
      fail($sformatf("%s: sent ahead of the new order it cancels, seq %0d", where, latest.seq));
  endfunction

  // ---------------------------------------------------------------------------
  // Without audit: a replace rejected PENDING on an order the model holds
  // not cancel-pending, in a killed scope during a walk, follows a
  // generated cancel whose message has not been judged yet
  // ---------------------------------------------------------------------------
  // Another placement's model takes the generated cancel alone, and the
  // owed orders follow the primary model
  function void infer_pending(pbr_tb_frame frame, logic [31:0] observed, longint first,
                              longint last, input bit primary = 1);
    longint id;
    pbr_tb_order order;
    longint ids[$];
    bit any[longint];
    bit all[longint];
    if (AUDIT_EN || frame.malformed() || frame.message_type() != MSG_REPLACE ||
        !observed[CHK_PENDING])
      return;
    id = pbr_tb_model::order_key(frame.port, frame.client_order_id());
    if (!model.orders.exists(id)) return;
    order = model.orders[id];
    if (order.cancel_pending || !possible(first, last)) return;
    ids.push_back(id);
    scope_at(last, ids, any, all);
    if (!any[id] && order.scope_cycle < walk_begin_cycle) return;
    model.apply_generated(order);
    order.generated_owed = 1;
    if (!primary) return;
    paid(id, last);
    if (scoreboard.verbose)
      $display("[%0d] %s: PENDING taken as a generated cancel still to be seen", sys.cycle,
               frame.describe());
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check();
    placing = 1;
    while (unplaced.size() > 0) place(unplaced.pop_front());
    placing = 0;
    if (!AUDIT_EN && walk_requests > 0)
      $display(
          "held reports: %0d placed by an output, %0d left after a decision they commute with, %0d other placements opened, %0d closed by an output, %0d merged, %0d taken over, at most %0d at once",
          scoreboard.reports_forced, scoreboard.reports_commuted, scoreboard.placements_opened,
          scoreboard.placements_closed, scoreboard.placements_merged, scoreboard.placements_taken,
          scoreboard.placements_most);
    if (walk_requests > 0)
      $display(
          "mass cancel: %0d walk requests (%0d extending a walk), %0d generated cancels checked, %0d records, %0d sequence gaps, %0d owed orders found cancelled in %0d closed requests, %0d left a scope, %0d skipped as cancel-pending, %0d head holds",
          walk_requests, walk_extensions, generated_checked, generated_records, sequence_gaps,
          rule_one_checked, rule_one_walks, left_scope, skipped_pending, head_holds);
    foreach (expected[s])
    if (expected[s].size() > 0)
      fail($sformatf("session %0d: %0d generated cancels never seen, first %s", s, expected[s].size(),
                     expected[s][0].describe()));
    foreach (seen[s])
    if (seen[s].size() > 0)
      fail($sformatf(
           "session %0d: %0d generated cancels seen with no decision record, first of order %0d/%0d",
           s,
           seen[s].size(),
           seen[s][0].port,
           seen[s][0].beats[2][31:0]
           ));
    foreach (model.orders[id])
    if (model.orders[id].generated_owed)
      fail($sformatf("order %0d/%0d was rejected PENDING, but its generated cancel was never seen",
                     id >> 32, id[31:0]));
  endfunction

  function bit idle();
    foreach (expected[s]) if (expected[s].size() > 0) return 0;
    return unplaced.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Without audit: a message is judged once the model has applied every
  // decision issued before it, with the order as it stands then
  // ---------------------------------------------------------------------------
  function void place_messages();
    if (placing) return;
    placing = 1;
    while (unplaced.size() > 0 && scoreboard.reached(unplaced[0].first_cycle)) begin
      place(unplaced.pop_front());
    end
    placing = 0;
  endfunction

  function void place(pbr_tb_generated got);
    longint id = pbr_tb_model::order_key(got.port, got.beats[2][31:0]);
    pbr_tb_order order;
    pbr_tb_generated want;
    string where = $sformatf("session %0d: generated cancel of order %0d/%0d in cycle %0d",
                             got.session, got.port, got.beats[2][31:0], got.first_cycle);
    generated_checked++;
    coverage.sample_walk(WALK_SENT);
    pbr_tb_model::generated_waiting.delete(id);
    foreach (unplaced[m])
    if (pbr_tb_model::order_key(unplaced[m].port, unplaced[m].beats[2][31:0]) == id &&
        !pbr_tb_model::generated_waiting.exists(id))
      pbr_tb_model::generated_waiting[id] = unplaced[m].first_cycle;

    // The cancel may follow a start point that no op has passed yet
    before_op(got.first_cycle);
    if (!possible(last_end_cycle, got.first_cycle))
      fail($sformatf("%s: no walk can be active", where));
    scoreboard.generated_seen(id, got.first_cycle,
                              strategy_cancel_cycle.exists(id) &&
                                  strategy_cancel_cycle[id] >= walk_begin_cycle);
    if (!model.orders.exists(id)) begin
      if (recently_removed.exists(id)) begin
        order = recently_removed[id];
        recently_removed.delete(id);
        if (got.beats != build(order).beats) fail($sformatf("%s: fields differ from the order", where));
        if (!order.generated_owed) model.generated_cancels++;
        scoreboard.others_generated(id);
      end else fail($sformatf("%s: no such live order", where));
      return;
    end
    order = model.orders[id];

    // A cancel-pending order that no strategy cancel of this walk explains
    // had its pending cleared ahead of the generated cancel, so a held
    // REJECT_CANCEL of it accepted before the message came first
    if (order.cancel_pending && !order.generated_owed &&
        !(strategy_cancel_cycle.exists(id) && strategy_cancel_cycle[id] >= walk_begin_cycle))
      scoreboard.reject_cancel_first(id, got.first_cycle);
    if (!model.orders.exists(id)) begin
      fail($sformatf("%s: a report ahead of it removed the order", where));
      return;
    end
    want = build(order);
    order_first(id, got, where);
    if (got.beats != want.beats || got.session != want.session)
      fail($sformatf(
           "%s: beats %h %h %h %h, expected %h %h %h %h on session %0d",
           where,
           got.beats[0],
           got.beats[1],
           got.beats[2],
           got.beats[3],
           want.beats[0],
           want.beats[1],
           want.beats[2],
           want.beats[3],
           want.session
           ));
    // A strategy cancel decided in this walk may have followed the
    // generated one, whose message came later
    if (order.cancel_pending && !order.generated_owed &&
        !(strategy_cancel_cycle.exists(id) && strategy_cancel_cycle[id] >= walk_begin_cycle))
      fail($sformatf("%s: the order is already cancel-pending", where));
    if (!in_scope_since(order, walk_begin_cycle, got.first_cycle))
      fail($sformatf("%s: the order was in no killed scope during the walk", where));
    if (order.generated_owed) order.generated_owed = 0;
    else model.apply_generated(order);
    scoreboard.others_generated(id);
    paid(id, got.first_cycle);
    repeat_check(id, got.first_cycle, where);
  endfunction
endclass
