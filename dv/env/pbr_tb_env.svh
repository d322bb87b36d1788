// =============================================================================
// pbr_tb_env.svh : environment and register access by name
// =============================================================================

class pbr_tb_env;
  virtual pbr_tb_sys_if sys;
  pbr_tb_port_driver    ports            [   N_PORTS];
  pbr_tb_record_driver  reference_driver;
  pbr_tb_record_driver  report_driver;
  pbr_tb_axis_monitor   response_monitors[   N_PORTS];
  pbr_tb_axis_monitor   session_monitors [N_SESSIONS];
  pbr_tb_audit_monitor  audit_monitor;
  pbr_tb_axil_master    axil;
  pbr_tb_scoreboard     scoreboard;
  pbr_tb_model          model;
  int unsigned          control_errors;
  bit                   pin_level;
  longint               pin_change_cycle = -1;
  bit                   in_reset;

  // Limits given to firm 0 and trader 0 ahead of the first risk write after
  // a reset. A limit wider than the field saturates, so the default never
  // fails.
  bit                   level_defaults   = 1;
  wide_t                default_level_limit = '1;

  function new(virtual pbr_tb_sys_if sys, virtual pbr_tb_axis_if order_vifs[N_PORTS],
               virtual pbr_tb_axis_if response_vifs[N_PORTS],
               virtual pbr_tb_axis_if session_vifs[N_SESSIONS],
               virtual pbr_tb_record_if reference_vif, virtual pbr_tb_record_if report_vif,
               virtual pbr_tb_record_if audit_vif, virtual pbr_tb_axil_if axil_vif);
    this.sys = sys;
    scoreboard = new(sys);
    model = scoreboard.model;
    for (int p = 0; p < N_PORTS; p++) begin
      ports[p] = new(p, order_vifs[p], sys);
      ports[p].scoreboard = scoreboard;
      response_monitors[p] = new(0, p, response_vifs[p], sys);
      response_monitors[p].scoreboard = scoreboard;
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      session_monitors[s] = new(1, s, session_vifs[s], sys);
      session_monitors[s].scoreboard = scoreboard;
    end
    reference_driver = new(0, reference_vif, sys);
    reference_driver.scoreboard = scoreboard;
    report_driver = new(1, report_vif, sys);
    report_driver.scoreboard = scoreboard;
    audit_monitor = new(audit_vif, sys);
    audit_monitor.scoreboard = scoreboard;
    axil = new(axil_vif, sys);
  endfunction

  function void start();
    axil.idle();
    for (int p = 0; p < N_PORTS; p++) begin
      automatic int q = p;
      fork
        ports[q].run();
        response_monitors[q].run();
      join_none
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      automatic int q = s;
      fork
        session_monitors[q].run();
      join_none
    end
    fork
      reference_driver.run();
      report_driver.run();
      audit_monitor.run();
      watch();
    join_none
  endfunction

  // Outputs offering a beat in the last cycle before a reset. Reset gates
  // every output valid low from its first cycle, so the valids are kept from
  // the cycle before.
  bit response_offered[N_PORTS];
  bit session_offered[N_SESSIONS];
  bit audit_offered;

  // Time of day by cycle, and the streams caught by a reset
  task watch();
    logic was_running = 1'b0;
    longint held[N_SESSIONS];
    foreach (held[s]) held[s] = 0;
    forever begin
      @(posedge sys.clk);
      scoreboard.record_tod();
      if (was_running === 1'b1 && sys.rst_n === 1'b0) sample_reset();
      was_running = sys.rst_n;
      foreach (response_monitors[p]) response_offered[p] = (response_monitors[p].vif.valid === 1'b1);
      foreach (session_monitors[s]) session_offered[s] = (session_monitors[s].vif.valid === 1'b1);
      audit_offered = (audit_monitor.vif.valid === 1'b1);

      // A session link held off for the stall time may make the walker
      // mark it and run an extra pass
      foreach (session_monitors[s]) begin
        held[s] = (session_monitors[s].vif.ready === 1'b1) ? 0 : held[s] + 1;
        if (held[s] >= WALK_STALL_CYCLES) scoreboard.walks.last_stall_cycle = sys.cycle;
      end
    end
  endtask

  function void sample_reset();
    foreach (ports[p])
    if (ports[p].beats_accepted > 0 || ports[p].vif.valid === 1'b1)
      scoreboard.coverage.sample_reset(STREAM_ORDER);
    if (reference_driver.vif.valid === 1'b1) scoreboard.coverage.sample_reset(STREAM_REFERENCE);
    if (report_driver.vif.valid === 1'b1) scoreboard.coverage.sample_reset(STREAM_REPORT);
    foreach (response_monitors[p])
    if (response_monitors[p].beats_seen > 0 || response_offered[p])
      scoreboard.coverage.sample_reset(STREAM_RESPONSE);
    foreach (session_monitors[s])
    if (session_monitors[s].beats_seen > 0 || session_offered[s])
      scoreboard.coverage.sample_reset(STREAM_SESSION);
    if (audit_offered) scoreboard.coverage.sample_reset(STREAM_AUDIT);
  endfunction

  function void control_error(string text);
    control_errors++;
    $error("[%0d] %s", sys.cycle, text);
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and init sweep
  // ---------------------------------------------------------------------------
  task reset(int unsigned hold = 8);
    in_reset = 1;
    sys.rst_n <= 1'b0;
    foreach (ports[p]) begin
      ports[p].abort = 1;
      ports[p].flush();
    end
    reference_driver.abort = 1;
    reference_driver.flush();
    report_driver.abort = 1;
    report_driver.flush();
    cycles(hold);
    scoreboard.reset();
    sys.rst_n <= 1'b1;
    in_reset = 0;
    if (pin_level) begin
      pin_change_cycle = sys.cycle;
      pin_edge(1'b1);
    end
  endtask

  task wait_init();
    int unsigned limit = 2 * SWEEP_DEPTH + 1000;
    while (sys.init_done !== 1'b1) begin
      @(posedge sys.clk);
      if (limit-- == 0) $fatal(1, "init_done never rose after reset");
    end
    cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task write(logic [15:0] addr, logic [31:0] data);
    logic [1:0] response_code;
    axil.write(addr, data, response_code);
    if (response_code !== AXI_OKAY)
      control_error($sformatf("write %04h answered %0d", addr, response_code));
  endtask

  task read(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] response_code;
    axil.read(addr, data, response_code);
    if (response_code !== AXI_OKAY)
      control_error($sformatf("read %04h answered %0d", addr, response_code));
  endtask

  task expect_read(logic [15:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    read(addr, data);
    if (data !== expected)
      control_error($sformatf("%s (%04h) read %08h, expected %08h", name, addr, data, expected));
  endtask

  // A limit-write record carries shadow words 0 to 7 as they were at the commit
  function void snapshot_shadow(pbr_tb_change change);
    change.check_words = 1;
    for (int w = 0; w < 8; w++) change.audit_words[32*w+:32] = axil.shadow[w];
  endfunction

  task write_shadow(logic [511:0] data, int unsigned words = 8);
    for (int w = 0; w < words; w++) write(REG_SHADOW0 + 16'(4 * w), data[32*w+:32]);
  endtask

  // Commits one table entry. The model orders it against traffic by the
  // 16-cycle rule, or exactly by its audit record.
  task commit_entry(int unsigned table_id, int unsigned index, logic [511:0] data);
    pbr_tb_change change = new();
    if (table_id inside {TABLE_ACCOUNT_RISK, TABLE_TRADER_RISK, TABLE_FIRM_RISK})
      default_levels();
    write_shadow(data, (table_id == TABLE_ACCOUNT_RISK) ? ACCOUNT_FIRM_WORD + 1 : 8);
    change.table_id = table_id;
    change.index = index;
    change.data = data;
    change.expect_audit = AUDIT_EN;
    change.audit_kind = AUD_LIMIT_WRITE;
    change.audit_sub_kind = 8'(table_id);
    change.issue_cycle = sys.cycle;
    snapshot_shadow(change);
    model.add_change(change);
    write(REG_COMMIT, {index[23:0], 4'h0, 4'(table_id)});
    change.response_cycle = axil.last_resp_cycle;
  endtask

  task kill_register(logic [15:0] addr, int unsigned table_id, int unsigned index,
                     logic [7:0] scope, logic [31:0] value, logic [511:0] data,
                     int unsigned kind, bit sets);
    pbr_tb_change change = new();
    bit requests = sets && model.latest(TABLE_CANCEL_ON_KILL, 0) [kind];

    // Every account, firm and trader kill write is audited, the other
    // registers only on a change
    bit every_write = table_id inside {TABLE_ACCOUNT_KILL, TABLE_FIRM_KILL, TABLE_TRADER_KILL};

    // A write out of range is answered SLVERR and requests nothing
    if (kind == CANCEL_ENABLE_ACCOUNT && index >= N_ACCOUNTS) requests = 0;
    if (kind == CANCEL_ENABLE_FIRM && index >= N_FIRMS) requests = 0;
    if (kind == CANCEL_ENABLE_TRADER && index >= N_TRADERS) requests = 0;
    change.table_id = table_id;
    change.index = index;
    change.data = data;
    change.expect_audit = AUDIT_EN && (every_write || model.latest(table_id, index) != data);
    change.audit_kind = AUD_KILL;
    change.audit_sub_kind = scope;
    change.audit_value = every_write ? 64'(value) : data[63:0];
    change.issue_cycle = sys.cycle;

    // In force at the latest once answered, and in the meantime possibly
    change.effect_first = sys.cycle;
    change.effect_last = WRITE_UNANSWERED;
    model.add_change(change);
    write(addr, value);
    change.response_cycle = axil.last_resp_cycle;
    change.effect_first = axil.last_accept_cycle;
    change.effect_last = axil.last_resp_cycle;
    if (requests)
      scoreboard.walks.request(kind, 0, axil.last_accept_cycle, axil.last_resp_cycle);
  endtask

  // A write that sets a kill of a kind whose cancel enable is set requests
  // a walk, even when the kill was set already
  task set_global_kill(bit value);
    kill_register(REG_KILL, TABLE_GLOBAL_KILL, 0, AUDIT_SCOPE_GLOBAL, 32'(value), 512'(value),
                  CANCEL_ENABLE_GLOBAL, value);
  endtask

  task set_session_kill(logic [7:0] mask);
    logic [7:0] kept = mask & 8'((1 << N_SESSIONS) - 1);
    kill_register(REG_SESSION_KILL, TABLE_SESSION_KILL, 0, AUDIT_SCOPE_SESSION, 32'(mask),
                  512'(kept), CANCEL_ENABLE_SESSION, kept != 0);
  endtask

  task set_account_kill(int unsigned account, bit value);
    kill_register(REG_ACCOUNT_KILL, TABLE_ACCOUNT_KILL, account, AUDIT_SCOPE_ACCOUNT, {
                  value, 31'(account)}, 512'(value), CANCEL_ENABLE_ACCOUNT, value);
  endtask

  task set_firm_kill(int unsigned firm, bit value);
    kill_register(REG_FIRM_KILL, TABLE_FIRM_KILL, firm, AUDIT_SCOPE_FIRM, {value, 31'(firm)},
                  512'(value), CANCEL_ENABLE_FIRM, value);
  endtask

  task set_trader_kill(int unsigned trader, bit value);
    kill_register(REG_TRADER_KILL, TABLE_TRADER_KILL, trader, AUDIT_SCOPE_TRADER, {
                  value, 31'(trader)}, 512'(value), CANCEL_ENABLE_TRADER, value);
  endtask

  // ---------------------------------------------------------------------------
  // Mass cancel
  // ---------------------------------------------------------------------------
  task set_cancel_on_kill(logic [CANCEL_ENABLES-1:0] enables);
    pbr_tb_change change = new();
    change.table_id = TABLE_CANCEL_ON_KILL;
    change.index = 0;
    change.data = 512'(enables);
    change.issue_cycle = sys.cycle;
    change.effect_first = sys.cycle;
    change.effect_last = WRITE_UNANSWERED;
    model.add_change(change);
    write(REG_CANCEL_ON_KILL, 32'(enables));
    change.response_cycle = axil.last_resp_cycle;
    change.effect_first = axil.last_accept_cycle;
    change.effect_last = axil.last_resp_cycle;
  endtask

  task walk_active(output bit active);
    logic [31:0] status;
    read(REG_STATUS, status);
    active = status[STATUS_WALK_ACTIVE];
  endtask

  // Polls the walk status until walk active and pass waiting both read 0,
  // which is the walk's end, within the specification's walk time bound
  // from the latest request plus a margin (for tests that stall a session
  // on purpose). It then waits for the scoreboard to apply every op issued
  // by then, and checks that each order owed a generated cancel had one.
  // Tight takes the bound for random client order IDs, ready outputs and
  // no stalled session.
  task wait_walk_end(longint margin = 0, bit tight = 0);
    logic [31:0] status;
    longint from = scoreboard.walks.last_request_cycle;
    longint end_cycle;
    longint waiting = 0;
    longint bound;
    bit over = 0;

    // With no request open there is no walk to wait for, and none may run
    if (!scoreboard.walks.any_open()) begin
      read(REG_STATUS, status);
      if (status[STATUS_WALK_ACTIVE] || status[STATUS_PASS_WAITING])
        control_error($sformatf("STATUS %08h: walk active with no walk requested", status));
      return;
    end
    while (sys.cycle < from + WALK_STATUS_DELAY + 1) @(posedge sys.clk);
    forever begin
      read(REG_STATUS, status);
      if (!status[STATUS_WALK_ACTIVE] && !status[STATUS_PASS_WAITING]) break;
      if (status[STATUS_PASS_WAITING]) begin
        waiting += WALK_POLL_CYCLES;
        if (!scoreboard.walks.saw_waiting) scoreboard.coverage.sample_walk(WALK_EXTRA_PASS);
        scoreboard.walks.saw_waiting = 1;
      end
      if (!scoreboard.walks.any_open()) begin
        control_error("walk active with no walk requested since the last end");
        break;
      end

      // An extra pass adds its own bound from its start
      from  = scoreboard.walks.last_request_cycle;
      bound = scoreboard.walks.walk_bound(tight);
      if (scoreboard.walks.saw_waiting) bound = 2 * bound + waiting;
      // A walk past its bound is still waited for, so that rule 1 is
      // judged at its real end and the time it took is reported
      if (!over && sys.cycle - from > bound + margin + WALK_POLL_CYCLES + WALK_READ_CYCLES) begin
        control_error($sformatf(
                      "walk still active %0d cycles after its latest request, bound %0d and margin %0d",
                      sys.cycle - from, bound, margin));
        over = 1;
      end
      if (over && sys.cycle - from > 4 * (bound + margin) + WALK_STALL_CYCLES) begin
        control_error($sformatf("walk never ended, %0d cycles after its latest request",
                                sys.cycle - from));
        break;
      end
      cycles(32'(WALK_POLL_CYCLES));
    end
    end_cycle = sys.cycle;
    if (over)
      control_error($sformatf("walk ended %0d cycles after its latest request, bound %0d and margin %0d",
                              end_cycle - from, bound, margin));
    bound = scoreboard.walks.walk_bound(tight);
    if (scoreboard.walks.saw_waiting) bound = 2 * bound + waiting;
    settle_walk(end_cycle, from + bound + margin);
    bound = scoreboard.walks.walk_bound(tight);
    if (scoreboard.walks.saw_waiting) bound = 2 * bound + waiting;
    if (scoreboard.walks.last_generated_beat - from > bound + margin)
      control_error($sformatf(
                    "last generated cancel of the walk left %0d cycles after its latest request, bound %0d and margin %0d",
                    scoreboard.walks.last_generated_beat - from, bound, margin));
    scoreboard.walks.walk_cycles = end_cycle - from;
    if (scoreboard.verbose)
      $display("[%0d] walk ended, %0d cycles after its latest request, bound %0d", sys.cycle,
               end_cycle - from, bound);
    scoreboard.walks.close(end_cycle);
    scoreboard.report_violations();
  endtask

  // Waits until every op issued by a cycle has been applied, or until the
  // session and audit streams have run empty and the scoreboard has nothing
  // left. Without audit a generated cancel is seen only on its session, so
  // the wait also lasts until every owed order has had its cancel or the
  // walk time bound for the last beat has passed.
  task settle_walk(longint end_cycle, longint deadline);
    int unsigned waited = 0;
    int unsigned empty = 0;
    while (1) begin
      @(posedge sys.clk);

      // Trailing reports are placed only once no message can still come
      // ahead of them
      empty = outputs_empty() ? empty + 1 : 0;
      if (empty >= 64 && drivers_idle()) scoreboard.drain();
      else scoreboard.advance();
      if (AUDIT_EN && scoreboard.last_issue_cycle >= end_cycle) break;
      if (!AUDIT_EN && scoreboard.reached(end_cycle) && scoreboard.walks.idle() &&
          (scoreboard.walks.unpaid(end_cycle) == 0 || sys.cycle > deadline))
        break;
      if (empty >= 64 && drivers_idle() && scoreboard.idle() && scoreboard.walks.idle() &&
          scoreboard.audits.size() == 0 && sys.cycle > end_cycle + 64)
        break;
      if (++waited > 20000 && sys.cycle > deadline) begin
        control_error($sformatf("scoreboard never reached the walk end at cycle %0d", end_cycle));
        break;
      end
    end
  endtask

  function bit outputs_empty();
    foreach (session_monitors[s]) if (session_monitors[s].vif.valid === 1'b1) return 0;
    return audit_monitor.vif.valid !== 1'b1;
  endfunction

  // Each edge is a change seen from the cycle after it is driven. An edge
  // driven in reset is not seen, but a pin high when reset ends gives a
  // rising edge then. A change in the cycle of the one before waits for the
  // next clock. Both would otherwise land in one time step, so the pin would
  // never take the first value while the model counted two edges.
  task set_kill_pin(bit value);
    if (value == pin_level) return;
    if (sys.cycle == pin_change_cycle) @(posedge sys.clk);
    pin_level = value;
    pin_change_cycle = sys.cycle;
    sys.kill <= value;
    if (in_reset) return;
    pin_edge(value);
    if (value && model.latest(TABLE_CANCEL_ON_KILL, 0) [CANCEL_ENABLE_GLOBAL])
      scoreboard.walks.request(CANCEL_ENABLE_GLOBAL, 1, sys.cycle + 1, sys.cycle + 3);
  endtask

  function void pin_edge(bit value);
    pbr_tb_change change = new();
    change.table_id = TABLE_KILL_PIN;
    change.index = 0;
    change.data = 512'(value);
    change.expect_audit = AUDIT_EN;
    change.audit_kind = AUD_KILL;
    change.audit_sub_kind = AUDIT_SCOPE_PIN;
    change.audit_value = 64'(value);
    change.issue_cycle = sys.cycle;
    change.response_cycle = sys.cycle + 1;
    change.effect_first = sys.cycle + 1;
    change.effect_last = sys.cycle + 3;
    model.add_change(change);
    scoreboard.pin_edge(change);
  endfunction

  // ---------------------------------------------------------------------------
  // Tables by name
  // ---------------------------------------------------------------------------
  task set_account_order(int unsigned account, wide_t max_quantity, wide_t max_notional,
                         bit short_exempt = 0);
    logic [511:0] data = '0;
    data[0+:32]  = max_quantity[31:0];
    data[32+:96] = max_notional[95:0];
    data[128]    = short_exempt;
    commit_entry(TABLE_ACCOUNT_ORDER, account, data);
  endtask

  // A firm of -1 keeps the account's latest firm
  task set_account_risk(int unsigned account, wide_t credit, logic [63:0] long_limit,
                        logic [63:0] short_limit, bit stp_enable = 0, int firm = -1);
    logic [511:0] data = '0;
    logic [511:0] latest = model.latest(TABLE_ACCOUNT_RISK, account);
    data[0+:96]   = credit[95:0];
    data[96]      = stp_enable;
    data[128+:64] = long_limit;
    data[192+:64] = short_limit;
    data[32*ACCOUNT_FIRM_WORD+:16] = (firm < 0) ? latest[32*ACCOUNT_FIRM_WORD+:16] : 16'(firm);
    commit_entry(TABLE_ACCOUNT_RISK, account, data);
  endtask

  // Moves an account to a firm, keeping the rest of its latest entry
  task move_account(int unsigned account, int unsigned firm);
    logic [511:0] data = model.latest(TABLE_ACCOUNT_RISK, account);
    data[32*ACCOUNT_FIRM_WORD+:16] = 16'(firm);
    commit_entry(TABLE_ACCOUNT_RISK, account, data);
  endtask

  task set_trader_risk(int unsigned trader, wide_t credit);
    commit_entry(TABLE_TRADER_RISK, trader, 512'(credit[95:0]));
  endtask

  task set_firm_risk(int unsigned firm, wide_t credit);
    commit_entry(TABLE_FIRM_RISK, firm, 512'(credit[95:0]));
  endtask

  // Firm 0 and trader 0 carry the default traffic, so they get a limit that
  // never fails before the first risk write after a reset
  task default_levels();
    if (!level_defaults || model.levels_defaulted) return;
    model.levels_defaulted = 1;
    set_firm_risk(0, default_level_limit);
    set_trader_risk(0, default_level_limit);
  endtask

  // A COMMIT of ACCOUNT_RISK naming a firm past N_FIRMS is refused whole
  task refused_account_risk(int unsigned account, int unsigned firm);
    logic [511:0] data = model.latest(TABLE_ACCOUNT_RISK, account);
    data[0+:96] = ~data[0+:96];
    data[32*ACCOUNT_FIRM_WORD+:16] = 16'(firm);
    write_shadow(data, ACCOUNT_FIRM_WORD + 1);
    expect_write_response(REG_COMMIT, {24'(account), 4'h0, 4'(TABLE_ACCOUNT_RISK)}, AXI_SLVERR);
  endtask

  // Sets the STP enable alone, keeping the account's latest risk limits
  task set_stp_enable(int unsigned account, bit enable);
    logic [511:0] data = model.latest(TABLE_ACCOUNT_RISK, account);
    data[96] = enable;
    commit_entry(TABLE_ACCOUNT_RISK, account, data);
  endtask

  task set_throttle(bit session_table, int unsigned index, logic [31:0] interval,
                    logic [31:0] message_tolerance, logic [6:0] shift,
                    logic [31:0] notional_tolerance, bit message_enable, bit notional_enable);
    logic [511:0] data = '0;
    data[0+:32]  = interval;
    data[32+:32] = message_tolerance;
    data[64+:7]  = shift;
    data[96+:32] = notional_tolerance;
    data[128]    = message_enable;
    data[129]    = notional_enable;
    commit_entry(session_table ? TABLE_SESSION_THROTTLE : TABLE_ACCOUNT_THROTTLE, index, data);
  endtask

  task set_symbol_attr(int unsigned index, bit restricted, bit locate_required, bit halted);
    commit_entry(TABLE_SYMBOL_ATTR, index, 512'({halted, locate_required, restricted}));
  endtask

  task set_tick_class(int unsigned tick_class, logic [63:0] size);
    commit_entry(TABLE_TICK_CLASS, tick_class, 512'(size));
  endtask

  task set_lot_class(int unsigned lot_class, logic [31:0] size);
    commit_entry(TABLE_LOT_CLASS, lot_class, 512'(size));
  endtask

  task set_stale_limit(logic [63:0] limit);
    commit_entry(TABLE_STALE_LIMIT, 0, 512'(limit));
  endtask

  task invalidate_reference(int unsigned index);
    pbr_tb_change change = new();
    write_shadow('0, 1);
    change.table_id = TABLE_REFERENCE;
    change.index = index;
    change.data = '0;
    change.expect_audit = AUDIT_EN;
    change.audit_kind = AUD_LIMIT_WRITE;
    change.audit_sub_kind = 8'(TABLE_REF_INVALIDATE);
    change.issue_cycle = sys.cycle;
    model.add_change(change);
    write(REG_COMMIT, {index[23:0], 4'h0, 4'(TABLE_REF_INVALIDATE)});
    change.response_cycle = axil.last_resp_cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Symbols
  // ---------------------------------------------------------------------------
  // Write response of the last SYM_CMD
  longint command_cycle = -1;

  task symbol_command(logic [1:0] command, logic [63:0] key, int unsigned index,
                      int unsigned tick_class, int unsigned lot_class, output logic [2:0] status);
    logic [31:0] data;
    int unsigned polls = 0;
    write(REG_SHADOW0, key[31:0]);
    write(REG_SHADOW0 + 4, key[63:32]);
    write(REG_SHADOW0 + 8, index);
    write(REG_SHADOW0 + 12, {24'h0, 4'(lot_class), 4'(tick_class)});
    write(REG_SYM_CMD, 32'(command));
    command_cycle = axil.last_resp_cycle;
    do begin
      read(REG_SYM_STATUS, data);
      if (++polls > 5000) $fatal(1, "symbol command %0d on %016h never finished", command, key);
    end while (data[2:0] == SYM_BUSY);
    status = data[2:0];
    if (AUDIT_EN) scoreboard.symbol_done(command, key, index, status);
  endtask

  task insert_symbol(logic [63:0] key, int unsigned index, int unsigned tick_class = 0,
                     int unsigned lot_class = 0, bit full_allowed = 0);
    logic [2:0] status;
    symbol_command(SYM_INSERT, key, index, tick_class, lot_class, status);
    if (status === SYM_DONE) model.insert_symbol(key, index, tick_class, lot_class, command_cycle);
    else if (!(full_allowed && status === SYM_FULL))
      control_error($sformatf("insert of symbol %016h at %0d: status %0d", key, index, status));
  endtask

  // ---------------------------------------------------------------------------
  // Reference updates and reports
  // ---------------------------------------------------------------------------
  function void send_reference(int unsigned index, int unsigned bps, logic [63:0] price);
    pbr_tb_ref_update update = new();
    update.index = index;
    update.bps   = bps;
    update.price = price;
    reference_driver.updates.push_back(update);
  endfunction

  // Quotes share the reference stream, so they keep their order with last sales
  function void send_quote(int unsigned index, bit restricted, logic [63:0] bid);
    pbr_tb_ref_update update = new();
    update.index      = index;
    update.kind       = REF_KIND_QUOTE;
    update.restricted = restricted;
    update.price      = bid;
    reference_driver.updates.push_back(update);
  endfunction

  function void send_reference_record(logic [127:0] record);
    pbr_tb_ref_update update = new();
    update.raw    = 1;
    update.record = record;
    reference_driver.updates.push_back(update);
  endfunction

  // A cleared quote reads as restricted with no bid, so the handler quotes
  // every symbol after reset and after each insert. The wait lets the
  // quotes govern every later order by the 16-cycle rule.
  task quote_all_symbols(bit restricted = 0, logic [63:0] bid = 0, bit wait_in_force = 1);
    foreach (model.symbol_key_of[index]) send_quote(index, restricted, bid);
    if (wait_in_force) wait_references();
  endtask

  task wait_references();
    while (reference_driver.busy || reference_driver.pending_count() > 0) @(posedge sys.clk);
    cycles(17);
  endtask

  function void send_report(int unsigned kind, int unsigned port, logic [31:0] client_order_id,
                            logic [31:0] quantity = 0);
    pbr_tb_report report = new();
    report.kind = kind;
    report.port = port;
    report.client_order_id = client_order_id;
    report.quantity = quantity;
    report_driver.reports.push_back(report);
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting for the pipeline to drain
  // ---------------------------------------------------------------------------
  function bit drivers_idle();
    foreach (ports[p]) if (ports[p].busy || ports[p].queue.size() > 0) return 0;
    return !reference_driver.busy && reference_driver.pending_count() == 0 && !report_driver.busy &&
        report_driver.pending_count() == 0;
  endfunction

  task wait_quiet(int unsigned settle = 64, int unsigned limit = 2000000);
    int unsigned quiet = 0;
    int unsigned waited = 0;
    while (quiet < settle) begin
      @(posedge sys.clk);
      if (drivers_idle()) quiet++;
      else quiet = 0;
      if (++waited > limit) $fatal(1, "traffic never drained");
    end
    waited = 0;
    while (!scoreboard.idle()) begin
      @(posedge sys.clk);
      scoreboard.drain();
      if (++waited > 20000) begin
        scoreboard.final_check();
        $fatal(1, "scoreboard never drained: outputs missing or stalled");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Control ops on committed state
  // ---------------------------------------------------------------------------
  task control_op(logic [2:0] kind, int unsigned account, int unsigned port,
                  logic [31:0] client_order_id, logic [63:0] key, logic [63:0] position,
                  output bit ok, output logic [63:0] results[4]);
    logic [31:0] data;
    int unsigned polls = 0;
    wait_quiet(16);
    write(REG_SHADOW0, {4'h0, 4'(port), 8'h0, 16'(account)});
    write(REG_SHADOW0 + 4, client_order_id);
    write(REG_SHADOW0 + 8, key[31:0]);
    write(REG_SHADOW0 + 12, key[63:32]);
    write(REG_SHADOW0 + 16, position[31:0]);
    write(REG_SHADOW0 + 20, position[63:32]);
    write(REG_CTL_OP, 32'(kind));
    scoreboard.control_issued();
    do begin
      read(REG_CTL_STATUS, data);
      if (++polls > 5000) $fatal(1, "control op %0d never finished", kind);
    end while (data[0]);
    ok = data[1];
    for (int r = 0; r < 4; r++) begin
      logic [31:0] low, high;
      read(REG_CTL_RESULT0 + 16'(8 * r), low);
      read(REG_CTL_RESULT0 + 16'(8 * r + 4), high);
      results[r] = {high, low};
    end
  endtask

  task check_account(int unsigned account);
    bit ok;
    logic [63:0] results[4];
    wide_t expected;
    control_op(CTL_OP_READ_ACCOUNT, account, 0, 0, 0, 0, ok, results);
    scoreboard.settle_reserved(CTL_OP_READ_ACCOUNT, account, {results[1][31:0], results[0]});
    expected = model.reserved_of(account);
    if (scoreboard.verbose) begin
      $display("[%0d] read account %0d: %0d, expected %0d", sys.cycle, account, {
               results[1][31:0], results[0]}, expected);
    end
    if ({results[1][31:0], results[0]} !== expected[95:0])
      control_error($sformatf(
                    "account %0d reserved notional %0d, expected %0d",
                    account,
                    {
                      results[1][31:0], results[0]
                    },
                    expected
                    ));
  endtask

  task check_pair(int unsigned account, logic [63:0] key);
    bit ok;
    logic [63:0] results[4];
    pbr_tb_pair pair;
    control_op(CTL_OP_READ_PAIR, account, 0, 0, key, 0, ok, results);
    scoreboard.settle_pair(account, key, ok, results[0], results[1], results[2]);
    // Without the pair table no pair is ever found
    pair = PAIR_LIMIT_EN ? model.pair_of(account, key) : null;
    if (scoreboard.verbose) begin
      $display("[%0d] read pair %0d/%016h: ok %0d position %0d buys %0d sells %0d", sys.cycle,
               account, key, ok, $signed(results[0]), results[1], results[2]);
    end
    if (ok !== (pair != null))
      control_error($sformatf(
                    "pair %0d/%016h found %0d, expected %0d", account, key, ok, pair != null));
    else if (pair != null &&
             (results[0] !== 64'(pair.position) || results[1] !== 64'(pair.open_buys) ||
              results[2] !== 64'(pair.open_sells)))
      control_error($sformatf(
                    "pair %0d/%016h position %0d buys %0d sells %0d, expected %0d %0d %0d",
                    account,
                    key,
                    $signed(
                        results[0]
                    ),
                    results[1],
                    results[2],
                    pair.position,
                    pair.open_buys,
                    pair.open_sells
                    ));
  endtask

  task check_order(int unsigned port, logic [31:0] client_order_id);
    bit ok;
    logic [63:0] results[4];
    logic [63:0] expected[4];
    pbr_tb_order order;
    longint key = pbr_tb_model::order_key(port, client_order_id);
    control_op(CTL_OP_READ_ORDER, 0, port, client_order_id, 0, 0, ok, results);
    if (!model.orders.exists(key)) begin
      if (ok) control_error($sformatf("order %0d/%0d found, expected none", port, client_order_id));
      return;
    end
    order = model.orders[key];
    expected[0] = 64'(order.price);
    expected[1] = {32'(order.filled), 32'(order.total)};
    expected[2] = order.replace_pending ? 64'(order.new_price) : 64'h0;
    expected[3] = {
      30'h0,
      order.cancel_pending,
      order.replace_pending,
      order.replace_pending ? 32'(order.new_total) : 32'h0
    };
    if (!ok) control_error($sformatf("order %0d/%0d not found", port, client_order_id));
    // The pending price and total are compared only while a replace is pending
    else if (results[0] !== expected[0] || results[1] !== expected[1] ||
             results[3][33:32] !== expected[3][33:32] ||
             (order.replace_pending && (results[2] !== expected[2] ||
                                        results[3][31:0] !== expected[3][31:0])))
      control_error($sformatf(
                    "order %0d/%0d read %h %h %h %h, expected %h %h %h %h",
                    port,
                    client_order_id,
                    results[0],
                    results[1],
                    results[2],
                    results[3],
                    expected[0],
                    expected[1],
                    expected[2],
                    expected[3]
                    ));
  endtask

  // Position load with no traffic, writing only the key and starting the op
  task load_position_fast(int unsigned account, logic [63:0] key, longint position, output bit ok);
    write(REG_SHADOW0, {16'h0, 16'(account)});
    write_load_words(key, position);
    write(REG_SHADOW0 + 20, position[63:32]);
    issue_position_load();
    wait_position_load(ok);
    position_loaded(account, key, position, ok);
  endtask

  // Key and low position word of a position load
  task write_load_words(logic [63:0] key, longint position);
    write(REG_SHADOW0 + 8, key[31:0]);
    write(REG_SHADOW0 + 12, key[63:32]);
    write(REG_SHADOW0 + 16, position[31:0]);
  endtask

  task issue_position_load();
    write(REG_CTL_OP, 32'(CTL_OP_LOAD_POSITION));
    scoreboard.control_issued();
  endtask

  task wait_position_load(output bit ok);
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      read(REG_CTL_STATUS, data);
      if (++polls > 5000) $fatal(1, "position load never finished");
    end while (data[0]);
    ok = data[1];
  endtask

  function void position_loaded(int unsigned account, logic [63:0] key, longint position, bit ok);
    if (ok) begin
      pbr_tb_pair pair = model.pair_allocate(account, key);
      pair.position = position;
    end else model.pair_refused[pbr_tb_model::pair_key(account, key)] = 1;
  endfunction

  task load_position(int unsigned account, logic [63:0] key, longint position, bit expect_ok);
    bit ok;
    logic [63:0] results[4];
    pbr_tb_pair pair;
    control_op(CTL_OP_LOAD_POSITION, account, 0, 0, key, 64'(position), ok, results);
    if (!PAIR_LIMIT_EN) expect_ok = 0;
    if (ok !== expect_ok)
      control_error($sformatf("position load %0d/%016h answered ok %0d", account, key, ok));
    if (ok) begin
      pair = model.pair_allocate(account, key);
      pair.position = position;
      model.pair_free_check(account, key);
    end
  endtask

  // Reserved notional of one trader (code 6) or firm (code 7)
  task check_level(logic [2:0] kind, int unsigned index);
    bit ok;
    logic [63:0] results[4];
    wide_t expected;
    string level = (kind == CTL_OP_READ_TRADER) ? "trader" : "firm";
    control_op(kind, index, 0, 0, 0, 0, ok, results);
    scoreboard.settle_reserved(kind, index, {results[1][31:0], results[0]});
    expected = (kind == CTL_OP_READ_TRADER) ? model.trader_reserved_of(index) :
        model.firm_reserved_of(index);
    if (scoreboard.verbose)
      $display("[%0d] read %s %0d: ok %0d %0d, expected %0d", sys.cycle, level, index, ok, {
               results[1][31:0], results[0]}, expected);
    if (ok !== 1'b1 || {results[1][31:0], results[0]} !== expected[95:0])
      control_error($sformatf(
                    "%s %0d reserved notional %0d ok %0d, expected %0d ok 1",
                    level,
                    index,
                    {
                      results[1][31:0], results[0]
                    },
                    ok,
                    expected
                    ));
  endtask

  task check_trader(int unsigned trader);
    check_level(CTL_OP_READ_TRADER, trader);
  endtask

  task check_firm(int unsigned firm);
    check_level(CTL_OP_READ_FIRM, firm);
  endtask

  task check_throttle(int unsigned account);
    bit ok;
    logic [63:0] results[4];
    logic [63:0] message_tat;
    logic [63:0] notional_tat;
    control_op(CTL_OP_READ_THROTTLE, account, 0, 0, 0, 0, ok, results);
    message_tat  = model.tat_of($sformatf("a%0dm", account));
    notional_tat = model.tat_of($sformatf("a%0dn", account));
    if (results[0] !== message_tat || results[1] !== notional_tat)
      control_error($sformatf(
                    "account %0d throttle TAT %0d %0d, expected %0d %0d",
                    account,
                    results[0],
                    results[1],
                    message_tat,
                    notional_tat
                    ));
  endtask

  // ---------------------------------------------------------------------------
  // Control ops that race the traffic
  // ---------------------------------------------------------------------------
  // The arguments go in first, so that only the CTL_OP write meets the
  // traffic. The model gives the expected result at the op's sequence number.
  task control_arguments(pbr_tb_control op);
    write(REG_SHADOW0, {4'h0, 4'(op.port), 8'h0, 16'(op.account)});
    write(REG_SHADOW0 + 4, op.client_order_id);
    write(REG_SHADOW0 + 8, op.key[31:0]);
    write(REG_SHADOW0 + 12, op.key[63:32]);
    write(REG_SHADOW0 + 16, op.position[31:0]);
    write(REG_SHADOW0 + 20, op.position[63:32]);
  endtask

  task control_launch(pbr_tb_control op);
    write(REG_CTL_OP, 32'(op.kind));
    scoreboard.control_issued(op);
  endtask

  task control_finish(pbr_tb_control op);
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      read(REG_CTL_STATUS, data);
      if (++polls > 5000) $fatal(1, "%s never finished", op.describe());
    end while (data[0]);
    op.ok = data[1];
    for (int r = 0; r < 4; r++) begin
      logic [31:0] low, high;
      read(REG_CTL_RESULT0 + 16'(8 * r), low);
      read(REG_CTL_RESULT0 + 16'(8 * r + 4), high);
      op.results[r] = {high, low};
    end
    op.done = 1;
  endtask

  // Run once a later decision has placed the op in sequence
  function void control_compare(pbr_tb_control op);
    if (!op.done || op.seq < 0) begin
      control_error($sformatf("%s was never placed in sequence", op.describe()));
      return;
    end
    if (op.check_ok && op.ok != op.expect_ok) begin
      control_error($sformatf("%s: ok %0d, expected %0d", op.describe(), op.ok, op.expect_ok));
      return;
    end
    for (int r = 0; r < 4; r++)
    if (((op.results[r] ^ op.expected[r]) & op.compare_mask[r]) != 0)
      control_error($sformatf(
                    "%s: result %0d is %h, expected %h (mask %h)",
                    op.describe(),
                    r,
                    op.results[r],
                    op.expected[r],
                    op.compare_mask[r]
                    ));
  endfunction

  task expect_symbol(logic [1:0] command, logic [63:0] key, int unsigned index,
                     logic [2:0] expected);
    logic [2:0] status;
    symbol_command(command, key, index, 0, 0, status);
    if (status !== expected)
      control_error($sformatf(
                    "symbol command %0d on %016h index %0d: status %0d, expected %0d",
                    command,
                    key,
                    index,
                    status,
                    expected
                    ));
    if (status == SYM_DONE && command == SYM_DELETE) model.delete_symbol(key);
  endtask

  task check_unmapped();
    logic [31:0] data;
    logic [ 1:0] response_code;
    axil.read(16'h0300, data, response_code);
    if (response_code !== AXI_SLVERR || data !== 0)
      control_error($sformatf("unmapped read answered %0d with %08h", response_code, data));
    axil.write(16'h0300, 32'h1234, response_code);
    if (response_code !== AXI_SLVERR)
      control_error($sformatf("unmapped write answered %0d", response_code));
  endtask

  // Writes that are refused, and writes and reads of the wrong direction
  task expect_write_response(logic [15:0] addr, logic [31:0] data, logic [1:0] expected);
    logic [1:0] response_code;
    axil.write(addr, data, response_code);
    if (response_code !== expected)
      control_error(
          $sformatf(
          "write of %08h to %04h answered %0d, expected %0d", data, addr, response_code, expected));
  endtask

  task set_symbol_classes(logic [63:0] key, int unsigned tick_class, int unsigned lot_class);
    logic [2:0] status;
    symbol_command(SYM_SET_CLASS, key, 0, tick_class, lot_class, status);
    if (status !== SYM_DONE)
      control_error($sformatf("set class of symbol %016h: status %0d", key, status));
    else model.set_classes(key, tick_class, lot_class);
  endtask

  task check_access_rules();
    logic [1:0] response_code;
    expect_write_response(REG_COMMIT, 32'h0000_000B, AXI_SLVERR);
    expect_write_response(REG_COMMIT, {24'h0, 4'h0, 4'(TABLE_UNDEFINED)}, AXI_SLVERR);

    // CANCEL_ON_KILL keeps bits 4:0 under byte strobe 0 alone, and no kill
    // is set here, so none of these writes requests a walk
    expect_read(REG_CANCEL_ON_KILL, 32'h0, "CANCEL_ON_KILL");
    axil.write(REG_CANCEL_ON_KILL, 32'hFFFF_FFFF, response_code, 4'b1110);
    expect_read(REG_CANCEL_ON_KILL, 32'h0, "CANCEL_ON_KILL after a write without byte 0");
    axil.write(REG_CANCEL_ON_KILL, 32'hFFFF_FFFF, response_code, 4'b0001);
    expect_read(REG_CANCEL_ON_KILL, 32'h1F, "CANCEL_ON_KILL after a write of byte 0");
    set_cancel_on_kill('0);
    expect_read(REG_CANCEL_ON_KILL, 32'h0, "CANCEL_ON_KILL cleared");
    expect_write_response(REG_COMMIT, {24'(N_ACCOUNTS), 4'h0, 4'(TABLE_ACCOUNT_ORDER)}, AXI_SLVERR);
    expect_write_response(REG_COMMIT, {24'(16), 4'h0, 4'(TABLE_TICK_CLASS)}, AXI_SLVERR);
    expect_write_response(REG_ACCOUNT_KILL, 32'h8000_0000 | N_ACCOUNTS, AXI_SLVERR);
    expect_write_response(REG_SYM_CMD, 32'h3, AXI_SLVERR);
    expect_write_response(REG_CTL_OP, 32'h0, AXI_SLVERR);
    write(REG_SHADOW0, N_TRADERS);
    expect_write_response(REG_CTL_OP, 32'(CTL_OP_READ_TRADER), AXI_SLVERR);
    write(REG_SHADOW0, N_FIRMS);
    expect_write_response(REG_CTL_OP, 32'(CTL_OP_READ_FIRM), AXI_SLVERR);
    expect_write_response(REG_COMMIT, {24'(N_TRADERS), 4'h0, 4'(TABLE_TRADER_RISK)}, AXI_SLVERR);
    expect_write_response(REG_COMMIT, {24'(N_FIRMS), 4'h0, 4'(TABLE_FIRM_RISK)}, AXI_SLVERR);
    expect_write_response(REG_FIRM_KILL, 32'h8000_0000 | N_FIRMS, AXI_SLVERR);
    expect_write_response(REG_TRADER_KILL, 32'h8000_0000 | N_TRADERS, AXI_SLVERR);
    refused_account_risk(0, N_FIRMS);
    refused_account_risk(0, 32'hFFFF);
    expect_read(REG_FIRM_KILL, 32'h0, "FIRM_KILL");
    expect_read(REG_TRADER_KILL, 32'h0, "TRADER_KILL");
    expect_write_response(REG_ID, 32'h0, AXI_OKAY);
    expect_read(REG_ID, ID_VALUE, "ID after a write");
    expect_write_response(REG_PORT_APPROVALS, 32'h0, AXI_OKAY);
    expect_read(REG_COMMIT, 32'h0, "COMMIT");
    expect_read(REG_ACCOUNT_KILL, 32'h0, "ACCOUNT_KILL");
    expect_read(REG_CTL_OP, 32'h0, "CTL_OP");
    write(REG_SHADOW0 + 8, 32'h1234_5678);
    expect_read(REG_SHADOW0 + 8, 32'h1234_5678, "SHADOW2");
    expect_read(REG_SHADOW0 + 8 + 2, 32'h1234_5678, "SHADOW2 with address bits 1:0 set");
    axil.write(REG_SHADOW0 + 8, 32'hAABB_CCDD, response_code, 4'b0101);
    expect_read(REG_SHADOW0 + 8, 32'h12BB_56DD, "SHADOW2 after a write of bytes 0 and 2");
  endtask

  // ---------------------------------------------------------------------------
  // Counters and identification
  // ---------------------------------------------------------------------------
  task check_counters();
    logic [31:0] applied, unmatched, overfill, generated;
    if (scoreboard.walks.any_open()) wait_walk_end();
    wait_quiet(16);
    for (int p = 0; p < N_PORTS; p++) begin
      logic [15:0] offset = 16'(PORT_STRIDE * p);
      expect_read(REG_PORT_APPROVALS + offset, 32'(model.port_approvals[p]), "APPROVED");
      expect_read(REG_PORT_REJECTS + offset, 32'(model.port_rejects[p]), "REJECTED");
    end
    for (int r = 0; r < 32; r++)
      expect_read(REG_REASON_REJECTS + 16'(4 * r), 32'(model.reason_rejects[r]), "REASON");
    read(REG_RPT_APPLIED, applied);
    read(REG_RPT_UNMATCHED, unmatched);
    read(REG_RPT_OVERFILL, overfill);
    read(REG_GEN_CANCELS, generated);
    scoreboard.settle_counts(applied, unmatched, overfill, generated);
    if (applied !== 32'(model.reports_applied))
      control_error($sformatf("RPT_APPLIED read %08h, expected %08h", applied, 32'(model.reports_applied)));
    if (unmatched !== 32'(model.reports_unmatched))
      control_error($sformatf("RPT_UNMATCHED read %08h, expected %08h", unmatched, 32'(model.reports_unmatched)));
    if (overfill !== 32'(model.reports_overfill))
      control_error($sformatf("RPT_OVERFILL read %08h, expected %08h", overfill, 32'(model.reports_overfill)));
    if (generated !== 32'(model.generated_cancels))
      control_error($sformatf("GEN_CANCELS read %08h, expected %08h", generated, 32'(model.generated_cancels)));
    expect_read(REG_RPT_MALFORMED, 32'(model.reports_malformed), "RPT_MALFORMED");
    expect_read(REG_REF_DROPPED, 32'(model.references_dropped), "REF_DROPPED");
  endtask

  task check_identity();
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_VERSION, VERSION_VALUE, "VERSION");
    expect_read(REG_BUILD0, {8'(QTY_W), 8'(PRICE_W), 8'(N_SESSIONS), 8'(N_PORTS)}, "BUILD0");
    expect_read(REG_BUILD1, {
                16'(N_TRADERS), 8'(N_FIRMS), 4'(STP_LEVELS), 1'b0, AUDIT_EN, PAIR_LIMIT_EN, THROTTLE_EN
                }, "BUILD1");
    expect_read(REG_N_SYMBOLS, N_SYMBOLS, "N_SYMBOLS");
    expect_read(REG_N_ACCOUNTS, N_ACCOUNTS, "N_ACCOUNTS");
    expect_read(REG_N_ORDERS, N_ORDERS, "N_ORDERS");
    expect_read(REG_N_PAIRS, N_PAIRS, "N_PAIRS");
  endtask

  function int unsigned total_errors();
    return scoreboard.errors + control_errors;
  endfunction
endclass
