// =============================================================================
// tb_commit_group.sv : commit group unit testbench
// =============================================================================

module tb_commit_group;

  import pbr_pkg::*;
  import cg_model_pkg::*;

  localparam int WATCHDOG = 3000000;
  localparam int STATIC_DELAY = STAGE_STATIC - STAGE_ISSUE;
  localparam int WINDOW = 4;
  localparam int ENTRY_W = 1 + ACCOUNT_W + KEY_W + 3 * POS_W;
  localparam longint unsigned PRICE_MAX = (PRICE_W == 64) ? 64'h7FFF_FFFF_FFFF_FFFF :
      (64'h1 << (PRICE_W - 1)) - 1;
  localparam longint unsigned QTY_MAX = (64'h1 << QTY_W) - 1;
  localparam int SHORT_SALE_PERCENT = 50;
  localparam check_map_t SHORT_SALE_SKIP = FIELD_MASK | (32'h1 << CHK_MALFORMED) |
      (32'h1 << CHK_UNKNOWN_SYMBOL);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  pbr_chan_if #(.T(op_t)) issue ();
  pbr_chan_if #(.T(static_res_t)) stat ();
  pbr_chan_if #(.T(verdict_t)) verdict ();
  pbr_cfg_if cfg ();

  logic                          kill_global;
  logic         [N_SESSIONS-1:0] kill_session;
  kill_kind_map_t                cancel_enable;
  logic         [N_SESSIONS-1:0] gen_credit;
  logic         [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room;

  // The probe result is checked by the order book testbench
  /* verilator lint_off UNUSEDSIGNAL */
  probe_result_t probe_result;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_commit_group dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .stat         (stat),
      .verdict      (verdict),
      .probe_result (probe_result),
      .cfg          (cfg),
      .kill_global  (kill_global),
      .kill_session (kill_session),
      .cancel_enable(cancel_enable),
      .gen_credit   (gen_credit),
      .cancel_room  (cancel_room)
  );

  assign verdict.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Backdoor reads of committed state
  // ---------------------------------------------------------------------------
  // The RAM is written a cycle after the commit, so the pending write counts
  function automatic logic [NOTIONAL_W-1:0] rtl_reserved(int account);
    if (dut.u_exposure.last_account_we && int'(dut.u_exposure.last_account) == account)
      return dut.u_exposure.last_reserved;
    return dut.u_exposure.u_reserved.g_flops.mem[account];
  endfunction

  function automatic logic [NOTIONAL_W-1:0] rtl_trader_reserved(int trader);
    if (dut.u_hierarchy.u_trader.last_we && int'(dut.u_hierarchy.u_trader.last_index) == trader)
      return dut.u_hierarchy.u_trader.last_reserved;
    return dut.u_hierarchy.u_trader.g_ram.u_state.g_flops.mem[trader];
  endfunction

  function automatic logic [NOTIONAL_W-1:0] rtl_firm_reserved(int firm);
    if (dut.u_hierarchy.u_firm.last_we && int'(dut.u_hierarchy.u_firm.last_index) == firm)
      return dut.u_hierarchy.u_firm.last_reserved;
    return dut.u_hierarchy.u_firm.g_flops.u_state.g_flops.mem[firm];
  endfunction

  if (PAIR_LIMIT_EN) begin : g_backdoor
    // The RAM is written a cycle after the commit, so the pending write counts
    function automatic logic [ENTRY_W-1:0] entry(int bank, int way, int bucket);
      if (dut.g_pair.u_pair_table.last_write.we && dut.g_pair.u_pair_table.last_write.bank == 1'(bank) &&
          dut.g_pair.u_pair_table.last_write.way == 2'(way) &&
          int'(dut.g_pair.u_pair_table.last_write.bucket) == bucket)
        return dut.g_pair.u_pair_table.last_write.entry;
      case (bank * 4 + way)
        0: return dut.g_pair.u_pair_table.g_bank[0].g_way[0].u_way.g_flops.mem[bucket];
        1: return dut.g_pair.u_pair_table.g_bank[0].g_way[1].u_way.g_flops.mem[bucket];
        2: return dut.g_pair.u_pair_table.g_bank[0].g_way[2].u_way.g_flops.mem[bucket];
        3: return dut.g_pair.u_pair_table.g_bank[0].g_way[3].u_way.g_flops.mem[bucket];
        4: return dut.g_pair.u_pair_table.g_bank[1].g_way[0].u_way.g_flops.mem[bucket];
        5: return dut.g_pair.u_pair_table.g_bank[1].g_way[1].u_way.g_flops.mem[bucket];
        6: return dut.g_pair.u_pair_table.g_bank[1].g_way[2].u_way.g_flops.mem[bucket];
        default: return dut.g_pair.u_pair_table.g_bank[1].g_way[3].u_way.g_flops.mem[bucket];
      endcase
    endfunction
  end else begin : g_backdoor
    function automatic logic [ENTRY_W-1:0] entry(int bank, int way, int bucket);
      return '0;
    endfunction
  end

  // Entry fields, most significant first: valid, account, key, position, buys, sells
  function automatic int rtl_pair(int unsigned account, bit [63:0] sym_key,
                                  output position_t position, output position_t buys,
                                  output position_t sells);
    int hits;
    hits = 0;
    position = 0;
    buys = 0;
    sells = 0;
    for (int b = 0; b < 2; b++) begin
      int bucket;
      bucket = int'(hash_pair(1'(b), ACCOUNT_W'(account), sym_key));
      for (int w = 0; w < PAIR_WAYS; w++) begin
        logic [ENTRY_W-1:0] e;
        e = g_backdoor.entry(b, w, bucket);
        if (e[ENTRY_W-1] && e[ENTRY_W-2-:ACCOUNT_W] == ACCOUNT_W'(account) &&
            e[3*POS_W+:KEY_W] == sym_key) begin
          hits++;
          position = position_t'($signed(e[2*POS_W+:POS_W]));
          buys     = position_t'(e[POS_W+:POS_W]);
          sells    = position_t'(e[0+:POS_W]);
        end
      end
    end
    return hits;
  endfunction

  function automatic int rtl_pair_count();
    int n;
    n = 0;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < PAIR_WAYS; w++) begin
        for (int k = 0; k < PAIR_BUCKETS; k++) begin
          logic [ENTRY_W-1:0] e;
          e = g_backdoor.entry(b, w, k);
          if (e[ENTRY_W-1]) n++;
        end
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Self-trade probes by sequence number
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [LEVEL_W-1:0] level;
    logic               self_trade;
    logic               stp_enable;
  } commit_probe_t;

  stp_change_t   level_change[bit [SEQ_W-1:0]];
  commit_probe_t commit_probe[bit [SEQ_W-1:0]];

  // Level change of the op in c7, and the level and check of the op in c8
  always @(posedge clk) begin
    if (rst_n && dut.cost_valid) level_change[dut.cost.seq] = dut.cost.stp;
    if (rst_n && dut.commit_valid)
      commit_probe[dut.u_verdict.op.seq] = '{
          level: dut.u_order_book.stp_level,
          self_trade: dut.pair_bus.self_trade_fail,
          stp_enable: dut.pair_bus.stp_enable
      };
  end

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  cg_model                model;
  cg_item                 pending      [       $];
  cg_item                 inflight     [       $];
  cg_item                 stat_line    [       $];
  longint                 cycle;
  longint unsigned        tod;
  longint unsigned        tod_step;
  bit              [31:0] next_seq;
  int                     errors;
  int                     checked;
  int                     slots;
  int                     last_slot    [bit        [63:0]];
  int                     count_fail   [      32];
  int                     count_outcome[       4];
  int                     shared_count;
  int                     resets;
  bit                     trace;
  int                     approved;
  int                     rejected;
  int                     forward_hits [1:WINDOW];
  int                     level_adds   [       8];
  int                     merges;
  int                     hand_checks;
  int                     order_checks;
  int                     short_parts  [       8];
  int                     credit_levels[       3];
  int                     kill_levels  [       3];
  int                     level_reads;
  int                     generated_outcomes[5];
  int                     probes;

  // Traders of new orders: the builders take order_trader, random traffic
  // one of trader_pool
  localparam int DEFAULT_TRADERS = (N_TRADERS < 8) ? N_TRADERS : 8;
  int order_trader;
  int trader_pool  [$];

  // Config commits queued for the driver
  typedef struct {
    bit               sweep;
    bit [SWEEP_W-1:0] sweep_addr;
    cfg_table_e       table_id;
    bit [31:0]        index;
    bit [511:0]       data;
  } cfg_cmd_t;

  cfg_cmd_t cfg_queue[$];

  // Commits as driven, waiting for the first op that samples them
  typedef struct {
    longint   cycle;
    cfg_cmd_t cmd;
  } cfg_done_t;

  cfg_done_t cfg_done[$];

  // No op is in the level table's stages after a reset, and none has committed
  if (STP_EN) begin : g_level_reset
    logic reset_edge;

    always @(posedge clk) begin
      if (reset_edge === 1'b1 && (dut.g_pair.u_pair_table.g_levels.u_levels.active_q[6] !== 1'b0 ||
                                  dut.g_pair.u_pair_table.g_levels.u_levels.active_q[7] !== 1'b0 ||
                                  dut.g_pair.u_pair_table.g_levels.u_levels.three_hit !== 1'b0 ||
                                  dut.g_pair.u_pair_table.g_levels.u_levels.previous_commit !== 1'b0)) begin
        $error("level table stage or commit state not cleared by reset");
        errors++;
      end
      reset_edge <= !rst_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Driver, one op or idle slot per cycle
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    cg_item it;
    cg_item st;
    cycle <= cycle + 1;
    tod = tod + tod_step;

    issue.valid <= 1'b0;
    issue.data  <= '0;
    cfg.valid   <= 1'b0;
    cfg.sweep   <= 1'b0;
    it = null;
    // Nothing is issued until the sweep has ended
    if (rst_n && pending.size() > 0 && !(cfg_queue.size() > 0 && cfg_queue[0].sweep)) begin
      it = pending.pop_front();
      if (it != null) begin
        it.op.seq    = next_seq;
        it.op.now    = tod;
        it.issue_cycle = cycle;
        next_seq++;
        issue.valid <= 1'b1;
        issue.data  <= it.op;
        inflight.push_back(it);
      end
    end

    // Static result six cycles after issue
    stat_line.push_back(it);
    stat.valid <= 1'b0;
    stat.data  <= '0;
    if (stat_line.size() > STATIC_DELAY) begin
      st = stat_line.pop_front();
      if (st != null) begin
        static_res_t r;
        r.seq = st.op.seq;
        r.fail = st.static_fail;
        r.short_fail = st.short_fail;
        r.notional = (st.op.kind inside {OP_NEW, OP_REPLACE, OP_CANCEL}) ?
            NOTIONAL_W'(wide_t'(st.op.price) * wide_t'(st.op.qty)) : '0;
        r.sym_idx = '0;
        stat.valid <= 1'b1;
        stat.data  <= r;
      end
    end

    if (cfg_queue.size() > 0) begin
      cfg_cmd_t c;
      c = cfg_queue.pop_front();
      cfg.sweep      <= c.sweep;
      cfg.sweep_addr <= c.sweep_addr;
      cfg.valid      <= !c.sweep;
      cfg.table_id   <= c.table_id;
      cfg.index      <= c.index;
      cfg.data       <= c.data;
      if (!c.sweep) cfg_done.push_back('{cycle: cycle, cmd: c});
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // A commit driven in cycle n is seen by an op whose c4 is n + 1 or later,
  // that is by an op issued (c2) in cycle n - 1 or later. The firm map is
  // read at c2, so a map write is seen from the op issued in cycle n + 1.
  function automatic void apply_config(longint issue_cycle);
    cfg_done_t waiting[$];
    foreach (cfg_done[i]) begin
      cfg_cmd_t c;
      longint   first_issue;
      c = cfg_done[i].cmd;
      first_issue = (c.table_id == CFG_ACCOUNT_FIRM) ? cfg_done[i].cycle + 1 :
          cfg_done[i].cycle - 1;
      if (issue_cycle < first_issue) begin
        waiting.push_back(cfg_done[i]);
        continue;
      end
      case (c.table_id)
        CFG_ACCOUNT_RISK:
        model.set_risk(c.index, c.data[95:0], c.data[191:128], c.data[255:192], c.data[96]);
        CFG_ACCOUNT_THROTTLE: model.account_thr[c.index] = decode_throttle(c.data);
        CFG_SESSION_THROTTLE: model.session_thr[c.index] = decode_throttle(c.data);
        CFG_ACCOUNT_FIRM: model.account_firm[c.index] = c.data[256+:16];
        CFG_FIRM_RISK: model.set_firm_risk(c.index, c.data[95:0]);
        CFG_TRADER_RISK: model.set_trader_risk(c.index, c.data[95:0]);
        CFG_FIRM_KILL: model.firm_kill[c.index] = c.data[0];
        CFG_TRADER_KILL: model.trader_kill[c.index] = c.data[0];
        CFG_ACCOUNT_KILL: model.account_kill[c.index] = c.data[0];
        default: ;
      endcase
    end
    cfg_done = waiting;
  endfunction

  function automatic throttle_t decode_throttle(bit [511:0] d);
    throttle_t t;
    t.message_interval   = d[31:0];
    t.message_tolerance  = d[63:32];
    t.notional_shift     = d[70:64];
    t.notional_tolerance = d[127:96];
    t.message_enable     = d[128];
    t.notional_enable    = d[129];
    return t;
  endfunction

  function automatic bit carries_key(cg_item b, int unsigned account, bit [63:0] sym_key);
    int unsigned a;
    bit [63:0] k;
    if (!model.pair_key_of(b.op, a, k)) return 0;
    return a == account && k == sym_key;
  endfunction

  // Level change, stored level and self-trade check against the model
  function automatic int check_levels(cg_item it, expect_t e);
    bit            [SEQ_W-1:0] seq;
    stp_change_t               change;
    commit_probe_t             probe;
    int                        n;
    seq = SEQ_W'(it.op.seq);
    n   = 0;
    if (!level_change.exists(seq) || !commit_probe.exists(seq)) begin
      $error("seq %0d: no cost record or commit seen for the op", seq);
      level_change.delete(seq);
      commit_probe.delete(seq);
      return 1;
    end
    change = level_change[seq];
    probe  = commit_probe[seq];
    level_change.delete(seq);
    commit_probe.delete(seq);

    // Directed case expectations
    if (it.self_trade_expected >= 0) begin
      hand_checks++;
      if (e.fail[CHK_SELF_TRADE] != it.self_trade_expected[0]) begin
        $error("seq %0d: model gives SELF_TRADE %0b, the case expects %0d", seq,
               e.fail[CHK_SELF_TRADE], it.self_trade_expected);
        n++;
      end
    end
    if (probe.self_trade !== (e.check & e.self_trade)) begin
      $error("seq %0d: self-trade fail %0b, expected %0b", seq, probe.self_trade, e.self_trade);
      n++;
    end
    // The pair bus is left undriven without the pair table
    if (PAIR_LIMIT_EN && e.check && probe.stp_enable !== e.stp_enable) begin
      $error("seq %0d: STP enable %0b, expected %0b", seq, probe.stp_enable, e.stp_enable);
      n++;
    end

    // Without levels every port of the feature is constant 0
    if (!STP_EN) begin
      if (change !== '0 || probe.level !== '0) begin
        $error("seq %0d: level change %h and level %0d without levels", seq, change, probe.level);
        n++;
      end
      return n;
    end
    if (change.add !== e.add) begin
      $error("seq %0d: level add %0b, expected %0b", seq, change.add, e.add);
      n++;
    end
    if (e.add_level >= 0) begin
      level_adds[e.add_level]++;
      if (change.sell !== e.sell || change.price !== PRICE_W'(it.op.price) ||
          probe.level !== LEVEL_W'(e.add_level)) begin
        $error("seq %0d: add side %0b price %0d level %0d, expected %0b %0d %0d", seq, change.sell,
               change.price, probe.level, e.sell, it.op.price, e.add_level);
        n++;
      end
    end
    if (change.remove_current !== e.remove_current || change.remove_pending !== e.remove_pending ||
        (e.remove_current && change.current_level !== LEVEL_W'(e.current_level)) ||
        (e.remove_pending && change.pending_level !== LEVEL_W'(e.pending_level))) begin
      $error("seq %0d: removal current %0b/%0d pending %0b/%0d, expected %0b/%0d %0b/%0d", seq,
             change.remove_current, change.current_level, change.remove_pending,
             change.pending_level, e.remove_current, e.current_level, e.remove_pending,
             e.pending_level);
      n++;
    end
    return n;
  endfunction

  task automatic check_verdict(verdict_t v);
    cg_item  it;
    expect_t e;
    bit      shared;
    int      local_errors;

    if (inflight.size() == 0) begin
      $error("verdict seq %0d with no op in flight", v.seq);
      errors++;
      return;
    end
    it = inflight.pop_front();
    apply_config(it.issue_cycle);
    model.process(it, e);

    // Younger ops on the same pair inside the forwarding window
    if (model.touched) begin
      shared = 0;
      foreach (inflight[i]) begin
        if (inflight[i].issue_cycle - it.issue_cycle <= WINDOW && carries_key(
                inflight[i], model.touched_account, model.touched_key
            )) begin
          shared = 1;
          forward_hits[inflight[i].issue_cycle-it.issue_cycle]++;
        end
      end
      if (shared) shared_count++;
      if (PAIR_LIMIT_EN) model.release_if_empty(model.touched_account, model.touched_key);
    end

    local_errors = 0;
    if (v.seq != it.op.seq || v.kind != it.op.kind) begin
      $error("verdict seq %0d kind %0d, expected seq %0d kind %0d", v.seq, v.kind, it.op.seq,
             it.op.kind);
      local_errors++;
    end
    if (v.approve != e.approve || v.fail != e.fail) begin
      $error("seq %0d kind %0d: approve %0b bitmap %08h, expected %0b %08h", v.seq, v.kind,
             v.approve, v.fail, e.approve, e.fail);
      local_errors++;
    end
    if (it.op.generated) begin
      if (v.generated !== 1'b1 || v.gen_outcome !== e.gen_outcome || v.port != it.op.port ||
          v.coid != it.op.coid || v.qty != '0 || v.price != '0) begin
        $error("seq %0d generated cancel %0d/%0h: outcome %0d, expected %0d", v.seq, it.op.port,
               it.op.coid, v.gen_outcome, e.gen_outcome);
        local_errors++;
      end
      if (e.level_known && (v.cancel_scope !== e.cancel_scope || v.session != SESSION_W'(e.session) ||
          v.account != ACCOUNT_W'(e.account) || v.sym_key != e.sym_key || v.side != e.side)) begin
        $error(
            "seq %0d generated cancel: scope %05b session %0d account %0d key %h side %0d, expected %05b %0d %0d %h %0d",
            v.seq, v.cancel_scope, v.session, v.account, v.sym_key, v.side, e.cancel_scope,
            e.session, e.account, e.sym_key, e.side);
        local_errors++;
      end
      generated_outcomes[e.gen_outcome]++;
    end else begin
      if (v.port != it.op.port || v.coid != it.op.coid || v.qty != it.op.qty ||
          v.price != it.op.price || v.account != it.op.account || v.sym_key != it.op.sym_key) begin
        $error("seq %0d: op fields not copied", v.seq);
        local_errors++;
      end
      if (v.generated !== 1'b0 || v.cancel_scope !== '0 || v.gen_outcome !== GEN_SENT) begin
        $error("seq %0d kind %0d: generated-cancel fields set", v.seq, v.kind);
        local_errors++;
      end
    end
    if (it.op.kind == OP_PROBE) probes++;
    if (it.op.kind inside {OP_NEW, OP_REPLACE, OP_CANCEL} &&
        v.notional != NOTIONAL_W'(wide_t'(it.op.price) * wide_t'(it.op.qty))) begin
      $error("seq %0d: notional %0h", v.seq, v.notional);
      local_errors++;
    end
    if (it.op.kind == OP_REPORT) begin
      if (v.rpt != it.op.rpt || v.rpt_outcome != e.outcome ||
          wide_t'(v.released) != e.released) begin
        $error("seq %0d report %0d: outcome %0d released %0h, expected %0d %0h", v.seq, it.op.rpt,
               v.rpt_outcome, v.released, e.outcome, e.released);
        local_errors++;
      end
      count_outcome[e.outcome]++;
    end
    if (it.op.kind == OP_CONTROL) begin
      if (v.ctl != it.op.ctl || v.ctl_ok != e.ctl_ok || v.ctl_data != e.ctl_data) begin
        $error(
            "seq %0d control %0d (account %0d trader %0d firm %0d): ok %0b data %h, expected %0b %h",
            v.seq, it.op.ctl, it.op.account, it.op.trader, it.op.firm, v.ctl_ok, v.ctl_data,
            e.ctl_ok, e.ctl_data);
        local_errors++;
      end
    end

    if (v.rate_fail != e.rate) begin
      $error("seq %0d: rate buckets %04b, expected %04b", v.seq, v.rate_fail, e.rate);
      local_errors++;
    end
    if (v.short_fail !== e.short_fail) begin
      $error("seq %0d kind %0d: short-sale parts %03b, expected %03b", v.seq, v.kind, v.short_fail,
             e.short_fail);
      local_errors++;
    end
    if (v.credit_fail !== e.credit_fail || v.kill_fail !== e.kill_fail) begin
      $error("seq %0d kind %0d: credit levels %03b kill levels %03b, expected %03b %03b", v.seq,
             v.kind, v.credit_fail, v.kill_fail, e.credit_fail, e.kill_fail);
      local_errors++;
    end
    if (v.firm !== FIRM_W'(e.firm) || v.trader !== TRADER_W'(e.trader)) begin
      $error("seq %0d kind %0d: firm %0d trader %0d, expected %0d %0d", v.seq, v.kind, v.firm,
             v.trader, e.firm, e.trader);
      local_errors++;
    end
    for (int l = 0; l < 3; l++) begin
      if (e.credit_fail[l]) credit_levels[l]++;
      if (e.kill_fail[l]) kill_levels[l]++;
    end
    if (it.op.kind == OP_CONTROL && it.op.ctl inside {CTL_READ_TRADER, CTL_READ_FIRM} &&
        e.ctl_data[1:0] != '0)
      level_reads++;

    // Firm and trader of the op against the model
    if (model.levels_touched) begin
      int unsigned f;
      int unsigned t;
      f = model.touched_firm;
      t = model.touched_trader;
      local_errors += model.check_levels(f, t);
      if (wide_t'(rtl_firm_reserved(
              f
          )) != model.firm_reserved[f] || wide_t'(rtl_trader_reserved(
              t
          )) != model.trader_reserved[t]) begin
        $error("seq %0d: firm %0d reserved %0h trader %0d reserved %0h, model %0h %0h", v.seq, f,
               rtl_firm_reserved(f), t, rtl_trader_reserved(t), model.firm_reserved[f],
               model.trader_reserved[t]);
        local_errors++;
      end
    end
    local_errors += check_levels(it, e);

    // Committed state against the model
    begin
      int unsigned account;
      account = model.touched ? model.touched_account : it.op.account;
      if (account < N_ACCOUNTS) begin
        local_errors += model.check_invariants(account);
        if (wide_t'(rtl_reserved(account)) != model.reserved[account]) begin
          $error("seq %0d: account %0d reserved %0h, model %0h", v.seq, account, rtl_reserved(
                 account), model.reserved[account]);
          local_errors++;
        end
      end
    end
    if (PAIR_LIMIT_EN && model.touched) begin
      position_t rp, rb, rs, mp, mb, ms;
      int hits;
      hits = rtl_pair(model.touched_account, model.touched_key, rp, rb, rs);
      model.pair_values(model.touched_account, model.touched_key, mp, mb, ms);
      if (hits != int'(model.pair_exists(
              model.touched_account, model.touched_key
          )) || rp != mp || rb != mb || rs != ms) begin
        $error(
            "seq %0d: pair (%0d, %h) entries %0d pos %0d buys %0d sells %0d, model %0b %0d %0d %0d",
            v.seq, model.touched_account, model.touched_key, hits, rp, rb, rs, model.pair_exists(
            model.touched_account, model.touched_key), mp, mb, ms);
        local_errors++;
      end
      if (rp + rb != mp + mb || rs - rp != ms - mp) begin
        $error("seq %0d: worst-case positions differ", v.seq);
        local_errors++;
      end
    end

    if (trace)
      $display(
          "seq %0d kind %0d ctl %0d acct %0d now %0h approve %0b bitmap %08h short %03b ctl %h",
          v.seq,
          v.kind,
          v.ctl,
          it.op.account,
          it.op.now,
          v.approve,
          v.fail,
          v.short_fail,
          v.ctl_data[1:0]
      );
    if (it.op.kind inside {OP_NEW, OP_REPLACE, OP_CANCEL, OP_MALFORMED}) begin
      if (e.approve) approved++;
      else rejected++;
    end
    for (int b = 0; b < 32; b++) if (e.fail[b]) count_fail[b]++;
    if (it.op.kind inside {OP_NEW, OP_REPLACE}) order_checks++;
    if (e.fail[CHK_SHORT_SALE]) short_parts[e.short_fail]++;
    errors += local_errors;
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && verdict.valid) check_verdict(verdict.data);
  end

  // ---------------------------------------------------------------------------
  // Op builders
  // ---------------------------------------------------------------------------
  function automatic cg_item make_order(op_kind_e kind, int port, bit [31:0] coid, int account,
                                        int session, side_e side, bit [63:0] sym_key,
                                        longint unsigned price, longint unsigned qty);
    cg_item it;
    it               = new();
    it.op            = '0;
    it.op.kind       = kind;
    it.op.port       = PORT_W'(port);
    it.op.coid       = coid;
    it.op.account    = ACCOUNT_W'(account);
    it.op.trader     = TRADER_W'(order_trader);
    it.op.session    = SESSION_W'(session);
    it.op.side       = side;
    it.op.sym_key    = sym_key;
    it.op.price      = PRICE_W'(price);
    it.op.qty        = QTY_W'(qty);
    it.op.hash.pair0 = hash_pair(0, ACCOUNT_W'(account), sym_key);
    it.op.hash.pair1 = hash_pair(1, ACCOUNT_W'(account), sym_key);
    it.op.hash.book0 = hash_book(0, PORT_W'(port), coid);
    it.op.hash.book1 = hash_book(1, PORT_W'(port), coid);
    it.static_fail   = (kind == OP_MALFORMED) ? 32'h1 : '0;
    return it;
  endfunction

  function automatic cg_item make_report(rpt_kind_e rpt, int port, bit [31:0] coid,
                                         longint unsigned qty);
    cg_item it;
    it               = new();
    it.op            = '0;
    it.op.kind       = OP_REPORT;
    it.op.rpt        = rpt;
    it.op.port       = PORT_W'(port);
    it.op.coid       = coid;
    it.op.qty        = QTY_W'(qty);
    it.op.hash.book0 = hash_book(0, PORT_W'(port), coid);
    it.op.hash.book1 = hash_book(1, PORT_W'(port), coid);
    it.static_fail   = '0;
    return it;
  endfunction

  function automatic cg_item make_control(ctl_kind_e ctl, int account, bit [63:0] sym_key, int port,
                                          bit [31:0] coid, position_t position);
    cg_item it;
    it               = new();
    it.op            = '0;
    it.op.kind       = OP_CONTROL;
    it.op.ctl        = ctl;
    it.op.account    = ACCOUNT_W'(account);
    it.op.sym_key    = sym_key;
    it.op.port       = PORT_W'(port);
    it.op.coid       = coid;
    it.op.position   = POS_W'(position);
    it.op.hash.pair0 = hash_pair(0, ACCOUNT_W'(account), sym_key);
    it.op.hash.pair1 = hash_pair(1, ACCOUNT_W'(account), sym_key);
    it.op.hash.book0 = hash_book(0, PORT_W'(port), coid);
    it.op.hash.book1 = hash_book(1, PORT_W'(port), coid);
    it.static_fail   = '0;
    return it;
  endfunction

  // Ops on one order stay at least four issue slots apart
  function automatic void push(cg_item it);
    bit [63:0] id;
    id = cg_model::order_id(it.op);
    if (it.op.kind != OP_CONTROL || it.op.ctl == CTL_READ_ORDER) begin
      if (last_slot.exists(id)) begin
        while (slots - last_slot[id] < WINDOW) begin
          pending.push_back(null);
          slots++;
        end
      end
      last_slot[id] = slots;
    end
    pending.push_back(it);
    slots++;
  endfunction

  function automatic void idle(int n);
    repeat (n) begin
      pending.push_back(null);
      slots++;
    end
  endfunction

  task automatic drain();
    while (pending.size() > 0 || inflight.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    apply_config(cycle + 8);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration through the commit bus
  // ---------------------------------------------------------------------------
  task automatic cfg_commit(cfg_table_e table_id, int index, bit [511:0] data);
    cfg_cmd_t c;
    c = '{sweep: 0, sweep_addr: '0, table_id: table_id, index: index, data: data};
    cfg_queue.push_back(c);
    while (cfg_queue.size() > 0) @(posedge clk);
    @(posedge clk);
    // With no traffic behind it the commit is already in force
    if (pending.size() == 0 && inflight.size() == 0) apply_config(cycle + 8);
  endtask

  task automatic set_risk(int account, wide_t credit, wide_t long_value, wide_t short_value,
                          bit stp = 0);
    bit [511:0] d;
    d = '0;
    d[95:0] = credit[95:0];
    if (credit > {32'd0, {96{1'b1}}}) d[95:0] = '1;
    d[96] = stp;
    d[191:128] = (long_value > 64'hFFFF_FFFF_FFFF_FFFF) ? 64'hFFFF_FFFF_FFFF_FFFF : long_value[63:0];
    d[255:192] = (short_value > 64'hFFFF_FFFF_FFFF_FFFF) ? 64'hFFFF_FFFF_FFFF_FFFF : short_value[63:0];
    cfg_commit(CFG_ACCOUNT_RISK, account, d);
  endtask

  task automatic set_throttle(bit session_table, int index, throttle_t t);
    bit [511:0] d;
    d         = '0;
    d[31:0]   = 32'(t.message_interval);
    d[63:32]  = 32'(t.message_tolerance);
    d[70:64]  = 7'(t.notional_shift);
    d[127:96] = 32'(t.notional_tolerance);
    d[128]    = t.message_enable;
    d[129]    = t.notional_enable;
    if (session_table) cfg_commit(CFG_SESSION_THROTTLE, index, d);
    else cfg_commit(CFG_ACCOUNT_THROTTLE, index, d);
  endtask

  function automatic bit [95:0] limit_word(wide_t credit);
    return (credit > {32'd0, {96{1'b1}}}) ? '1 : credit[95:0];
  endfunction

  task automatic set_firm_risk(int firm, wide_t credit);
    bit [511:0] d;
    d       = '0;
    d[95:0] = limit_word(credit);
    cfg_commit(CFG_FIRM_RISK, firm, d);
  endtask

  task automatic set_trader_risk(int trader, wide_t credit);
    bit [511:0] d;
    d       = '0;
    d[95:0] = limit_word(credit);
    cfg_commit(CFG_TRADER_RISK, trader, d);
  endtask

  task automatic set_level_kill(bit firm_level, int index, bit kill);
    bit [511:0] d;
    d    = '0;
    d[0] = kill;
    cfg_commit(firm_level ? CFG_FIRM_KILL : CFG_TRADER_KILL, index, d);
  endtask

  task automatic set_account_firm(int account, int firm);
    bit [511:0] d;
    d          = '0;
    d[256+:16] = 16'(firm);
    cfg_commit(CFG_ACCOUNT_FIRM, account, d);
  endtask

  // Every firm and the traders of the default pool take a limit that no
  // phase reaches, so that the account limits govern outside the hierarchy
  // phases
  task automatic open_levels();
    for (int f = 0; f < N_FIRMS; f++) set_firm_risk(f, {96{1'b1}});
    for (int t = 0; t < DEFAULT_TRADERS; t++) set_trader_risk(t, {96{1'b1}});
  endtask

  task automatic sweep();
    for (int a = 0; a < SWEEP_DEPTH; a++) begin
      cfg_cmd_t c;
      c = '{sweep: 1, sweep_addr: SWEEP_W'(a), table_id: CFG_NONE, index: 0, data: '0};
      cfg_queue.push_back(c);
    end
    while (cfg_queue.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic over small sets of accounts, keys and orders
  // ---------------------------------------------------------------------------
  bit [31:0] issued_coids [$];
  int        issued_ports [$];
  bit [31:0] coid_next;
  bit        stop_traffic;

  function automatic longint unsigned rand_range(longint unsigned low, longint unsigned high);
    longint unsigned span;
    span = high - low + 1;
    if (span == 0) return {$urandom(), $urandom()};
    return low + ({$urandom(), $urandom()} % span);
  endfunction

  function automatic side_e rand_side();
    int r;
    r = $urandom_range(0, 2);
    return side_e'(r);
  endfunction

  // Static bits for some orders, field and symbol checks included, and
  // SHORT_SALE on a share of the sell-short orders
  function automatic void rand_static(cg_item it, int percent);
    int b;
    it.static_fail = '0;
    if ($urandom_range(0, 99) < percent) begin
      if (it.op.kind == OP_CANCEL) b = $urandom_range(0, 3);
      else b = $urandom_range(0, 20);
      it.static_fail[b] = 1'b1;
    end
    if ($urandom_range(0, 99) < SHORT_SALE_PERCENT) it.static_fail[CHK_SHORT_SALE] = 1'b1;
    legal_short_sale(it);
  endfunction

  // Parts with the locate and at most one bid part
  function automatic short_map_t rand_short();
    short_map_t parts;
    do
    parts = short_map_t'($urandom_range(1, 7));
    while (parts[SHORT_AT_BID] && parts[SHORT_NO_BID]);
    return parts;
  endfunction

  // Only sell-short new orders and replaces are tested, and the static check
  // applies skip rules 1 to 3 itself, so bit 12 never arrives with bits 0 to 5
  // or 9. Parts are driven exactly when the bit is set.
  function automatic void legal_short_sale(cg_item it);
    if (!(it.op.kind inside {OP_NEW, OP_REPLACE}) || it.op.side != SIDE_E_SHORT ||
        (it.static_fail & SHORT_SALE_SKIP) != 0)
      it.static_fail[CHK_SHORT_SALE] = 1'b0;
    it.short_fail = it.static_fail[CHK_SHORT_SALE] ? rand_short() : '0;
  endfunction

  task automatic random_traffic(int n, int accounts[$], bit [63:0] keys[$], int ports,
                                longint unsigned max_price, longint unsigned max_qty,
                                int idle_percent, int static_percent);
    for (int i = 0; i < n; i++) begin
      int r;
      cg_item it;
      int account;
      bit [63:0] key;
      int port;
      if (stop_traffic) break;
      account = accounts[$urandom_range(0, accounts.size()-1)];
      key     = keys[$urandom_range(0, keys.size()-1)];
      port    = $urandom_range(0, ports - 1);
      r       = $urandom_range(0, 99);
      if (r < 35 || issued_coids.size() == 0) begin
        it = make_order(
            OP_NEW,
            port,
            coid_next,
            account,
            0,
            rand_side(),
            key,
            rand_range(
                1, max_price
            ),
            rand_range(
                1, max_qty)
        );
        it.op.session = SESSION_W'($urandom_range(0, N_SESSIONS - 1));
        it.op.trader = TRADER_W'(trader_pool[$urandom_range(0, trader_pool.size()-1)]);
        issued_coids.push_back(coid_next);
        issued_ports.push_back(port);
        coid_next++;
        rand_static(it, static_percent);
      end else begin
        int pick;
        pick = $urandom_range(0, issued_coids.size() - 1);
        // Recent orders are picked more often
        if ($urandom_range(0, 1) && issued_coids.size() > 8)
          pick = $urandom_range(issued_coids.size() - 8, issued_coids.size() - 1);
        port = issued_ports[pick];
        if (r < 47 || r >= 95) begin
          bit [63:0] id;
          op_kind_e kind;
          kind = (r < 42) ? OP_REPLACE : ((r < 47) ? OP_CANCEL : OP_MALFORMED);
          id   = {32'(port), issued_coids[pick]};
          if (model.orders.exists(id) && $urandom_range(0, 3) != 0) begin
            order_t o;
            o = model.orders[id];
            it = make_order(
                kind,
                port,
                issued_coids[pick],
                o.account,
                o.session,
                o.side,
                o.sym_key,
                rand_range(
                    1, max_price
                ),
                rand_range(
                    1, max_qty)
            );
          end else begin
            it = make_order(
                kind,
                port,
                issued_coids[pick],
                account,
                0,
                rand_side(),
                key,
                rand_range(
                    1, max_price
                ),
                rand_range(
                    1, max_qty)
            );
          end
          // The trader of a replace or cancel is ignored
          it.op.trader = TRADER_W'($urandom_range(0, N_TRADERS - 1));
          if (kind != OP_MALFORMED) rand_static(it, static_percent);
        end else if (r < 90) begin
          rpt_kind_e rpt;
          int q;
          q = $urandom_range(0, 99);
          if (q < 40) rpt = RPT_FILL;
          else if (q < 55) rpt = RPT_CANCEL_CONFIRM;
          else if (q < 67) rpt = RPT_ACK_REPLACE;
          else if (q < 75) rpt = RPT_REJECT_REPLACE;
          else if (q < 82) rpt = RPT_REJECT_NEW;
          else if (q < 90) rpt = RPT_REJECT_CANCEL;
          else if (q < 98) rpt = RPT_ACK_NEW;
          else rpt = RPT_FILL;
          it = make_report(rpt, port, issued_coids[pick], rand_range(1, max_qty / 2 + 1));
          // Report ingest marks a malformed record with the malformed bit
          if (q >= 98) it.op.fail[CHK_MALFORMED] = 1'b1;
        end else begin
          ctl_kind_e ctl;
          ctl = ctl_kind_e'($urandom_range(1, 7));
          it = make_control(
              ctl,
              account,
              key,
              port,
              issued_coids[pick],
              position_t'(rand_range(
                  0, max_qty)) - position_t'(max_qty / 2)
          );
          if (ctl == CTL_LOAD_POSITION && $urandom_range(0, 1)) it.op.position = '0;
          it.op.trader = TRADER_W'(trader_pool[$urandom_range(0, trader_pool.size()-1)]);
          it.op.firm   = FIRM_W'($urandom_range(0, N_FIRMS - 1));
        end
      end
      push(it);
      if ($urandom_range(0, 99) < idle_percent) idle($urandom_range(1, 5));
      // Keep the generator a little ahead of the pipeline
      while (pending.size() > 32) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Keys that share a bucket
  // ---------------------------------------------------------------------------
  bit [63:0] key_counter = 64'h5359_4D00_0000_0000;

  function automatic bit [63:0] key_in_bucket(int account, bit bank, int bucket);
    forever begin
      key_counter++;
      if (int'(hash_pair(bank, ACCOUNT_W'(account), key_counter)) == bucket) return key_counter;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic phase_credit_and_position();
    longint unsigned price, qty;
    bit [63:0] key;
    bit [31:0] first;
    price = 1000;
    qty   = 50;
    key   = 64'h4142_4344_4546_4748;
    set_risk(1, wide_t'(price * qty * 10), 60 * qty, 40 * qty);
    set_risk(2, wide_t'(price * qty * 1000), 8 * qty, 6 * qty);

    // Credit crossed by back-to-back buys
    first = coid_next;
    for (int i = 0; i < 24; i++) begin
      push(make_order(OP_NEW, 0, coid_next, 1, 0, SIDE_E_BUY, key, price, qty));
      coid_next++;
    end
    for (int i = 0; i < 6; i++) push(make_report(RPT_CANCEL_CONFIRM, 0, first + i, 0));
    for (int i = 0; i < 8; i++) begin
      push(make_order(OP_NEW, 0, coid_next, 1, 0, SIDE_E_BUY, key, price, qty));
      coid_next++;
    end

    // Position limits crossed by fills and new orders on one pair
    first = coid_next;
    for (int i = 0; i < 12; i++) begin
      push(make_order(OP_NEW, 1 % N_PORTS, coid_next, 2, 0, SIDE_E_BUY, key, price, qty));
      coid_next++;
    end
    for (int i = 0; i < 8; i++) push(make_report(RPT_FILL, 1 % N_PORTS, first + i, qty / 2));
    for (int i = 0; i < 8; i++) begin
      push(make_order(
           OP_NEW,
           1 % N_PORTS,
           coid_next,
           2,
           0,
           (i % 2) ? SIDE_E_SELL : SIDE_E_SHORT,
           key,
           price,
           qty
           ));
      coid_next++;
    end
    for (int i = 0; i < 8; i++) push(make_report(RPT_FILL, 1 % N_PORTS, first + i, qty / 2));
    for (int i = 0; i < 8; i++) begin
      push(make_order(OP_NEW, 1 % N_PORTS, coid_next, 2, 0, SIDE_E_BUY, key, price, qty));
      coid_next++;
    end
    push(make_control(CTL_READ_PAIR, 2, key, 0, 0, 0));
    push(make_control(CTL_READ_ACCOUNT, 1, key, 0, 0, 0));
    drain();
  endtask

  task automatic phase_replace_and_fill();
    bit [63:0] key;
    bit [31:0] c;
    key = 64'h5245_504C_4143_4521;
    set_risk(3, wide_t'(1) << 60, 1 << 30, 1 << 30);
    for (int round = 0; round < 40; round++) begin
      longint unsigned qty;
      side_e side;
      c    = coid_next++;
      qty  = rand_range(10, 100);
      side = rand_side();
      push(make_order(OP_NEW, 0, c, 3, 0, side, key, rand_range(50, 200), qty));
      idle($urandom_range(0, 2));
      // Grow or shrink, then a fill racing the pending replace
      push(make_order(OP_REPLACE, 0, c, 3, 0, side, key, rand_range(50, 200), rand_range(1, 2 * qty)
           ));
      push(make_report(RPT_FILL, 0, c, rand_range(1, qty)));
      case ($urandom_range(
          0, 3
      ))
        0: push(make_report(RPT_ACK_REPLACE, 0, c, 0));
        1: push(make_report(RPT_REJECT_REPLACE, 0, c, 0));
        2: push(make_report(RPT_FILL, 0, c, rand_range(1, 2 * qty)));
        default: push(make_order(OP_REPLACE, 0, c, 3, 0, side, key, 100, qty));
      endcase
      push(make_control(CTL_READ_ORDER, 3, key, 0, c, 0));
      if ($urandom_range(0, 1)) push(make_order(OP_CANCEL, 0, c, 3, 0, side, key, 0, 0));
      push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
    end
    drain();
  endtask

  // Free, reuse and allocate on one bucket at every distance
  task automatic phase_bucket();
    int bucket;
    bit [63:0] keys[$];
    int accounts[$];
    if (!PAIR_LIMIT_EN) return;
    bucket = $urandom_range(0, PAIR_BUCKETS - 1);
    for (int i = 0; i < 6; i++) keys.push_back(key_in_bucket(4, 0, bucket));
    accounts.push_back(4);
    set_risk(4, wide_t'(1) << 50, 400, 400);
    for (int d = 0; d <= WINDOW + 1; d++) begin
      for (int k = 0; k < 3; k++) begin
        bit [31:0] c;
        c = coid_next++;
        push(make_order(OP_NEW, 0, c, 4, 0, SIDE_E_BUY, keys[k], 10, 5));
        idle(WINDOW);
        push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
        idle(d);
        push(make_order(OP_NEW, 1 % N_PORTS, coid_next++, 4, 0, SIDE_E_SELL, keys[(k+d)%6], 10, 5));
        push(make_order(OP_NEW, 1 % N_PORTS, coid_next++, 4, 0, SIDE_E_BUY, keys[(k+1)%6], 10, 5));
      end
    end
    // Position loads followed at each distance by orders at the exact limit
    for (int d = 0; d <= WINDOW; d++) begin
      for (int k = 0; k < 2; k++) begin
        bit [63:0] lk;
        lk = keys[k];
        push(make_control(CTL_LOAD_POSITION, 4, lk, 0, 0, (k == 0) ? -40 : 40));
        idle(d);
        push(make_order(OP_NEW, 0, coid_next++, 4, 0, SIDE_E_SELL, lk, 10, (k == 0) ? 360 : 440));
        push(make_order(OP_NEW, 0, coid_next++, 4, 0, SIDE_E_BUY, lk, 10, (k == 0) ? 440 : 360));
        push(make_order(OP_NEW, 0, coid_next++, 4, 0, SIDE_E_SELL, lk, 10, 1));
        push(make_order(OP_NEW, 0, coid_next++, 4, 0, SIDE_E_BUY, lk, 10, 1));
        cleanup();
        push(make_control(CTL_LOAD_POSITION, 4, lk, 0, 0, 0));
      end
    end
    random_traffic(1500, accounts, keys, N_PORTS < 3 ? N_PORTS : 3, 100, 40, 20, 5);
    drain();
  endtask

  // Both candidate buckets of one pair filled by position loads
  task automatic phase_pair_full();
    int a;
    bit [63:0] target;
    int b0, b1;
    bit [63:0] bank1_keys[$];
    int full_before;
    if (!PAIR_LIMIT_EN) return;
    a = 5;
    set_risk(a, wide_t'(1) << 50, 1 << 20, 1 << 20);
    target = key_counter + 64'h1000;
    key_counter = target;
    b0 = int'(hash_pair(0, ACCOUNT_W'(a), target));
    b1 = int'(hash_pair(1, ACCOUNT_W'(a), target));

    // Bank 1 bucket: keys whose bank 0 bucket is filled first
    for (int i = 0; i < PAIR_WAYS; i++) begin
      bit [63:0] k;
      int kb0;
      k   = key_in_bucket(a, 1, b1);
      kb0 = int'(hash_pair(0, ACCOUNT_W'(a), k));
      for (int j = model.count(0, kb0); j < PAIR_WAYS; j++) begin
        push(make_control(CTL_LOAD_POSITION, a, key_in_bucket(a, 0, kb0), 0, 0, 7));
        drain();
      end
      push(make_control(CTL_LOAD_POSITION, a, k, 0, 0, -3));
      bank1_keys.push_back(k);
      drain();
    end
    for (int j = model.count(0, b0); j < PAIR_WAYS; j++)
      push(make_control(CTL_LOAD_POSITION, a, key_in_bucket(a, 0, b0), 0, 0, 11));
    drain();

    // New pair rejected, a further load fails, existing pairs still trade
    full_before = model.pair_full_count;
    push(make_order(OP_NEW, 0, coid_next++, a, 0, SIDE_E_BUY, target, 10, 5));
    push(make_control(CTL_LOAD_POSITION, a, target, 0, 0, 1));
    push(make_order(OP_NEW, 0, coid_next++, a, 0, SIDE_E_BUY, bank1_keys[0], 10, 5));
    push(make_control(CTL_READ_PAIR, a, bank1_keys[1], 0, 0, 0));
    drain();
    if (model.pair_full_count != full_before + 1) begin
      $error("pair table full case did not reject the new pair");
      errors++;
    end

    // Free one way by loading zero, then the new pair fits
    push(make_control(CTL_LOAD_POSITION, a, bank1_keys[2], 0, 0, 0));
    push(make_order(OP_NEW, 0, coid_next++, a, 0, SIDE_E_BUY, target, 10, 5));
    push(make_control(CTL_READ_PAIR, a, target, 0, 0, 0));
    drain();
  endtask

  task automatic phase_throttle();
    throttle_t t;
    bit [63:0] key;
    if (!THROTTLE_EN) return;
    key = 64'h5448_524F_5454_4C45;
    set_risk(6, {96{1'b1}}, 1 << 40, 1 << 40);
    set_risk(7, {96{1'b1}}, 1 << 40, 1 << 40);

    // Session 1 message bucket: four orders at one instant, then one per interval
    t = '{
        message_interval: 100,
        message_tolerance: 300,
        notional_shift: 4,
        notional_tolerance: 5000,
        message_enable: 1,
        notional_enable: 1
    };
    set_throttle(1, 1 % N_SESSIONS, t);
    t = '{
        message_interval: 40,
        message_tolerance: 200,
        notional_shift: 0,
        notional_tolerance: 20000,
        message_enable: 1,
        notional_enable: 1
    };
    set_throttle(0, 7, t);
    t = '{
        message_interval: 30,
        message_tolerance: 90,
        notional_shift: 2,
        notional_tolerance: 900,
        message_enable: 1,
        notional_enable: 1
    };
    set_throttle(1, 0, t);
    tod_step = 0;
    tod = 64'd1_000_000;
    for (int rep = 0; rep < 3; rep++) begin
      for (int i = 0; i < 12; i++) begin
        push(make_order(
             OP_NEW, 0, coid_next, 6, 1 % N_SESSIONS, SIDE_E_BUY, key, 10, rand_range(1, 30)));
        push(make_order(
             OP_NEW, 0, coid_next + 1, 7, 1 % N_SESSIONS, SIDE_E_SELL, key, 20, rand_range(1, 30)));
        push(make_order(OP_NEW, 0, coid_next + 2, 7, 0, SIDE_E_SELL, key, 20, rand_range(1, 30)));
        coid_next += 3;
      end
      push(make_control(CTL_READ_THROTTLE, 7, key, 0, 0, 0));
      drain();
      // Long idle: the burst allowance must not build up
      tod += 64'd60_000_000_000;
    end

    // Orders spaced near the interval, crossing the burst edge
    tod_step = 9;
    for (int i = 0; i < 300; i++) begin
      push(make_order(
           OP_NEW,
           0,
           coid_next++,
           $urandom_range(
               6, 7
           ),
           $urandom_range(
               0, 1
           ) % N_SESSIONS,
           rand_side(),
           key,
           rand_range(
               1, 40
           ),
           rand_range(
               1, 40)
           ));
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 12));
      if (i % 50 == 0) push(make_control(CTL_READ_THROTTLE, 6, key, 0, 0, 0));
    end
    drain();

    // TAT near the wrap of the 64-bit time
    tod = 64'hFFFF_FFFF_FFFF_FF00;
    for (int i = 0; i < 40; i++) begin
      push(make_order(OP_NEW, 0, coid_next++, 7, 0, SIDE_E_BUY, key, 3, 3));
    end
    drain();
    t = '{default: 0};
    set_throttle(1, 1 % N_SESSIONS, t);
    set_throttle(1, 0, t);
    set_throttle(0, 7, t);
    tod_step = 3;
  endtask

  task automatic phase_saturation();
    bit [63:0] key;
    longint unsigned big_price, big_qty;
    wide_t n;
    key = 64'h5341_5455_5241_5445;
    big_price = PRICE_MAX;
    big_qty = QTY_MAX;
    n = wide_t'(big_price) * wide_t'(big_qty);
    set_risk(8, (wide_t'(1) << NOTIONAL_W) - 1, wide_t'(1) << POS_W, wide_t'(1) << POS_W);
    for (int i = 0; i < 3; i++) begin
      push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key, big_price, big_qty));
    end
    push(make_control(CTL_READ_ACCOUNT, 8, key, 0, 0, 0));
    push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_SELL, key + 1, big_price - 1, 1));
    push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_SELL, key + 1, 1, 1));
    push(make_report(RPT_FILL, 0, coid_next - 5, big_qty));
    push(make_control(CTL_READ_ACCOUNT, 8, key, 0, 0, 0));
    drain();
    // Limit exactly at the reserved sum
    set_risk(8, model.reserved[8] + n, wide_t'(1) << POS_W, wide_t'(1) << POS_W);
    push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key, big_price, big_qty));
    push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key, 1, 1));
    drain();
    if (!(n > (wide_t'(1) << (NOTIONAL_W - 2)))) begin
      $error("saturation case does not reach the top of the notional range");
      errors++;
    end

    // Notional bucket with costs at the 32-bit edge of c >> S and past it
    if (THROTTLE_EN && PRICE_W == 64 && QTY_W == 32) begin
      int shifts[$];
      throttle_t t_edge;
      longint unsigned edge_lows[$];
      edge_lows = '{64'h10, 64'hFFFF_FF00, 64'h8000_0000, 64'h7FFF_FFF0, 64'h0};
      shifts = '{0, 1, 17, 31, 40, 61, 64, 95, 100, 127};
      foreach (shifts[i]) begin
        throttle_t t;
        int sh;
        longint unsigned price_at, qty_at;
        sh = shifts[i];
        t = '{
            message_interval: 0,
            message_tolerance: 0,
            notional_shift: sh,
            notional_tolerance: 64'hFFFF_FFFF,
            message_enable: 0,
            notional_enable: 1
        };
        set_throttle(0, 8, t);
        tod += 64'd1_000_000_000_000;
        if (sh <= 61) begin
          // c = 2^S (2^32 - 1) gives a cost of 2^32 - 1, and c = 2^(32 + S) one of 2^32
          price_at = (sh <= 31) ? 64'hFFFF_FFFF : 64'hFFFF_FFFF << (sh - 31);
          qty_at   = (sh <= 31) ? 64'h1 << sh : 64'h8000_0000;
          push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key + 2, price_at, qty_at));
          push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key + 2, price_at, qty_at));
          price_at = (sh <= 30) ? 64'h1 << (32 + sh) : 64'h1 << 62;
          qty_at   = (sh <= 30) ? 64'h1 : 64'h1 << (sh - 30);
          push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_BUY, key + 2, price_at, qty_at));
        end
        push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_SELL, key + 2, big_price, big_qty));
        push(make_order(OP_NEW, 0, coid_next++, 8, 0, SIDE_E_SELL, key + 2, 12345, 678));
        push(make_control(CTL_READ_THROTTLE, 8, key, 0, 0, 0));
        drain();
      end
      set_throttle(0, 8, '{default: 0});

      // Costs of 2^31 at times whose low word carries or borrows into the high word
      t_edge = '{
          message_interval: 64'h6000_0000,
          message_tolerance: 64'hFFFF_FFFF,
          notional_shift: 0,
          notional_tolerance: 64'hFFFF_FFFF,
          message_enable: 1,
          notional_enable: 1
      };
      set_risk(8, (wide_t'(1) << NOTIONAL_W) - 1, wide_t'(1) << POS_W, wide_t'(1) << POS_W);
      set_throttle(0, 8, t_edge);
      t_edge.notional_shift = 1;
      t_edge.message_enable = 1;
      t_edge.message_interval = 64'h4000_0000;
      t_edge.message_tolerance = 64'hFFFF_FFFF;
      set_throttle(1, 1 % N_SESSIONS, t_edge);
      tod_step = 0;
      foreach (edge_lows[i]) begin
        tod = ((tod >> 32) + 64'd4) << 32 | edge_lows[i];
        for (int k = 0; k < 3; k++) begin
          push(make_order(
               OP_NEW, 0, coid_next++, 8, 1 % N_SESSIONS, SIDE_E_BUY, key + 3, 64'h8000_0000, 1));
          push(make_order(
               OP_NEW, 0, coid_next++, 8, 1 % N_SESSIONS, SIDE_E_BUY, key + 3, 64'h4000_0000, 3));
          push(make_order(OP_NEW, 0, coid_next++, 8, 1 % N_SESSIONS, SIDE_E_BUY, key + 3, 5, 1));
          push(make_control(CTL_READ_THROTTLE, 8, key, 0, 0, 0));
        end
        drain();
      end
      tod_step = 3;
      set_throttle(0, 8, '{default: 0});
      set_throttle(1, 1 % N_SESSIONS, '{default: 0});
    end
  endtask

  task automatic phase_interleave(int n);
    int accounts[$];
    bit [63:0] keys[$];
    for (int a = 9; a < 12; a++) begin
      accounts.push_back(a % N_ACCOUNTS);
      set_risk(a % N_ACCOUNTS, wide_t'(2_000_000), 3000, 3000);
    end
    keys.push_back(64'h1111);
    keys.push_back(64'h2222);
    keys.push_back(64'h3333);
    random_traffic(n, accounts, keys, N_PORTS < 4 ? N_PORTS : 4, 500, 60, 15, 8);
    drain();
  endtask

  // Limit and throttle commits while traffic runs on the account
  task automatic phase_limits_in_flight();
    int accounts[$];
    bit [63:0] keys[$];
    accounts.push_back(12);
    keys.push_back(64'h4C49_4D49_5453_0001);
    keys.push_back(64'h4C49_4D49_5453_0002);
    set_risk(12, wide_t'(20_000), 200, 200);
    tod_step = 5;
    fork
      random_traffic(1200, accounts, keys, N_PORTS < 2 ? N_PORTS : 2, 50, 20, 5, 3);
      begin
        repeat (150) begin
          throttle_t t;
          repeat ($urandom_range(0, 12)) @(posedge clk);
          case ($urandom_range(
              0, 2
          ))
            0:
            set_risk(12, wide_t'(rand_range(0, 40_000)), rand_range(0, 400), rand_range(0, 400),
                     $urandom_range(0, 1));
            1: begin
              t = '{
                  message_interval: rand_range(0, 20),
                  message_tolerance: rand_range(0, 100),
                  notional_shift: $urandom_range(0, 8),
                  notional_tolerance: rand_range(0, 3000),
                  message_enable: $urandom_range(0, 1),
                  notional_enable: $urandom_range(0, 1)
              };
              set_throttle(0, 12, t);
            end
            default: begin
              t = '{
                  message_interval: rand_range(0, 10),
                  message_tolerance: rand_range(0, 60),
                  notional_shift: $urandom_range(0, 8),
                  notional_tolerance: rand_range(0, 5000),
                  message_enable: $urandom_range(0, 1),
                  notional_enable: $urandom_range(0, 1)
              };
              set_throttle(1, $urandom_range(0, N_SESSIONS - 1), t);
            end
          endcase
        end
      end
    join
    drain();
    for (int i = 0; i < N_SESSIONS; i++) set_throttle(1, i, '{default: 0});
    set_throttle(0, 12, '{default: 0});
    tod_step = 3;
  endtask

  // One account and one pair, back to back from every port
  task automatic phase_hot_pair();
    int accounts[$];
    bit [63:0] keys[$];
    accounts.push_back(14);
    keys.push_back(64'h484F_5450_4149_5231);
    set_risk(14, wide_t'(150_000), 900, 700);
    random_traffic(3000, accounts, keys, N_PORTS, 120, 40, 0, 3);
    drain();
  endtask

  // Reset in mid-traffic, then an op in the first cycle after the sweep
  task automatic phase_reset();
    int accounts[$];
    bit [63:0] keys[$];
    accounts.push_back(13);
    accounts.push_back(14);
    keys.push_back(64'h5253_5431);
    keys.push_back(64'h5253_5432);
    set_risk(13, wide_t'(500_000), 2000, 2000);
    stop_traffic = 0;
    fork
      random_traffic(100000, accounts, keys, N_PORTS, 200, 50, 5, 3);
      begin
        repeat ($urandom_range(80, 300)) @(negedge clk);
        rst_n = 1'b0;
        stop_traffic = 1;
        pending.delete();
        inflight.delete();
        stat_line.delete();
        cfg_queue.delete();
        cfg_done.delete();
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end
    join
    merges += model.merge_count;
    model = new();
    level_change.delete();
    commit_probe.delete();
    last_slot.delete();
    issued_coids.delete();
    issued_ports.delete();
    resets++;
    rst_n = 1'b1;
    push(make_control(CTL_READ_ACCOUNT, 13, keys[0], 0, 0, 0));
    push(make_order(OP_NEW, 0, coid_next++, 13, 0, SIDE_E_BUY, keys[0], 10, 10));
    push(make_control(CTL_READ_PAIR, 13, keys[0], 0, 0, 0));
    push(make_control(CTL_READ_THROTTLE, 13, keys[0], 0, 0, 0));
    sweep();
    drain();
    stop_traffic = 0;
    open_levels();
    set_risk(13, wide_t'(500_000), 2000, 2000);
    random_traffic(600, accounts, keys, N_PORTS, 200, 50, 5, 3);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Self-trade prevention
  // ---------------------------------------------------------------------------
  function automatic cg_item hand(cg_item it, int self_trade);
    it.self_trade_expected = self_trade;
    return it;
  endfunction

  // Prices of a case written for a buy, mirrored about 1000 for a sell
  function automatic longint unsigned mirror(bit sell, longint unsigned price);
    return sell ? 2000 - price : price;
  endfunction

  function automatic side_e opposite(bit sell, int pick);
    if (sell) return SIDE_E_BUY;
    return pick[0] ? SIDE_E_SHORT : SIDE_E_SELL;
  endfunction

  task automatic expect_pair_gone(int account, bit [63:0] key, string what);
    position_t rp, rb, rs;
    if (model.pair_exists(account, key) || rtl_pair(account, key, rp, rb, rs) != 0) begin
      $error("%s: pair (%0d, %h) still held, model %0b", what, account, key, model.pair_exists(
             account, key));
      errors++;
    end
  endtask

  // Versions ended by every report type, on both sides. Case 0 is the
  // shrinking replace whose new version a fill leaves empty, then acked.
  task automatic phase_stp_versions();
    if (!STP_EN) return;
    set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    for (int sell = 0; sell < 2; sell++) begin
      for (int variant = 0; variant < 8; variant++) begin
        bit [63:0] key;
        bit [31:0] c;
        side_e side, other;
        key   = 64'h5354_5056_0000_0000 + 64'(sell * 16 + variant);
        side  = sell ? ((variant % 2) ? SIDE_E_SHORT : SIDE_E_SELL) : SIDE_E_BUY;
        other = opposite(sell, variant);
        c     = coid_next++;
        push(make_order(OP_NEW, 0, c, 15, 0, side, key, mirror(sell, 1000), 100));
        push(make_report(RPT_ACK_NEW, 0, c, 0));
        case (variant)
          0: begin
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1005), 50));
            push(make_report(RPT_FILL, 0, c, 60));
            push(make_report(RPT_ACK_REPLACE, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1005), 5), 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
          1: begin
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1005), 50));
            push(make_report(RPT_FILL, 0, c, 60));
            push(make_report(RPT_REJECT_REPLACE, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1005), 5), 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 1));
            push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
          2: begin
            // A fill that empties the current version removes both
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1010), 150));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1008), 5), 1));
            push(make_report(RPT_FILL, 0, c, 100));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1010), 5), 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
          3: begin
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 990), 50));
            push(make_report(RPT_FILL, 0, c, 120));
            push(hand(make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 990), 5), 0
                 ));
          end
          4: begin
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1020), 80));
            push(make_report(RPT_REJECT_NEW, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
          5: begin
            // A cancel-pending order stays live until its confirm
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1020), 80));
            push(make_order(OP_CANCEL, 0, c, 15, 0, side, key, 0, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1015), 5), 1));
            push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
          6: begin
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1020), 100));
            push(hand(make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 995), 5), 1
                 ));
            push(make_report(RPT_ACK_REPLACE, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1010), 5), 1));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1021), 5), 0));
            push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
          end
          default: begin
            // Both versions on one level, removed together
            push(make_order(OP_REPLACE, 0, c, 15, 0, side, key, mirror(sell, 1000), 70));
            push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
            push(hand(
                 make_order(OP_NEW, 0, coid_next++, 15, 0, other, key, mirror(sell, 1000), 5), 0));
          end
        endcase
        drain();

        // Every version gone, so the pair frees once its position is 0
        cleanup();
        push(make_control(CTL_LOAD_POSITION, 15, key, 0, 0, 0));
        push(make_control(CTL_READ_PAIR, 15, key, 0, 0, 0));
        drain();
        expect_pair_gone(15, key, $sformatf("version case %0d side %0d", variant, sell));
      end
    end
  endtask

  // A pair slot freed while it holds a level and taken by another pair at
  // each distance of the window. The other ways of the bucket are held by
  // loaded positions, so the new pair can only take the freed way.
  task automatic phase_stp_window();
    int bucket;
    bit [63:0] holders[$];
    if (!STP_EN) return;
    set_risk(0, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    bucket = $urandom_range(0, PAIR_BUCKETS - 1);
    for (int w = 0; w < PAIR_WAYS - 1; w++) begin
      holders.push_back(key_in_bucket(0, 0, bucket));
      push(make_control(CTL_LOAD_POSITION, 0, holders[w], 0, 0, 5));
    end
    drain();

    for (int d = 1; d <= WINDOW; d++) begin
      for (int sell = 0; sell < 2; sell++) begin
        for (int how = 0; how < 3; how++) begin
          bit [63:0] freed, taker;
          int taker_account;
          bit [31:0] c;
          side_e side, other;
          taker_account = (how == 1) ? 15 : 0;
          freed         = key_in_bucket(0, 0, bucket);
          taker         = key_in_bucket(taker_account, 0, bucket);
          side          = sell ? SIDE_E_SELL : SIDE_E_BUY;
          other         = opposite(sell, d);
          c             = coid_next++;

          // The fill case starts from the opposite position, so the fill frees it
          if (how == 2) push(make_control(CTL_LOAD_POSITION, 0, freed, 0, 0, sell ? 10 : -10));
          push(make_order(OP_NEW, 0, c, 0, 0, side, freed, mirror(sell, 1000), 10));
          drain();
          case (how)
            0: push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
            1: push(make_report(RPT_REJECT_NEW, 0, c, 0));
            default: push(make_report(RPT_FILL, 0, c, 10));
          endcase
          idle(d - 1);
          push(hand(
               make_order(
                   OP_NEW,
                   1 % N_PORTS,
                   coid_next++,
                   taker_account,
                   0,
                   other,
                   taker,
                   mirror(
                       sell, 990
                   ),
                   10
               ),
               0
               ));
          push(hand(
               make_order(
                   OP_NEW,
                   1 % N_PORTS,
                   coid_next++,
                   taker_account,
                   0,
                   other,
                   taker,
                   mirror(
                       sell, 1000
                   ),
                   10
               ),
               0
               ));
          drain();
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, taker_account, 0, other, taker, mirror(sell, 1000), 3
               ),
               0
               ));
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, taker_account, 0, side, taker, mirror(sell, 980), 3
               ),
               0
               ));
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, taker_account, 0, side, taker, mirror(sell, 990), 3
               ),
               1
               ));
          cleanup();
          expect_pair_gone(0, freed, $sformatf("freed pair, distance %0d", d));
          expect_pair_gone(taker_account, taker, $sformatf("taking pair, distance %0d", d));
        end
      end
    end
    foreach (holders[w]) push(make_control(CTL_LOAD_POSITION, 0, holders[w], 0, 0, 0));
    drain();
  endtask

  // Ladders of STP_LEVELS + 2 prices per side, STP off then on, with
  // replaces pending on a third of the orders
  task automatic phase_stp_ladder();
    if (!STP_EN) return;
    set_risk(0, wide_t'(1) << 60, 1 << 20, 1 << 20, 0);
    set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    for (int stp = 0; stp < 2; stp++) begin
      for (int sell = 0; sell < 2; sell++) begin
        for (int order = 0; order < 3; order++) begin
          bit [63:0] key;
          int account;
          longint unsigned best;
          side_e side;
          bit [31:0] first;
          account = stp ? 15 : 0;
          key     = 64'h4C41_4444_0000_0000 + 64'(stp * 64 + sell * 8 + order);
          side    = sell ? SIDE_E_SELL : SIDE_E_BUY;
          first   = coid_next;
          best    = 0;

          // Ascending, descending and alternating ladders of the buy case
          for (int i = 0; i < STP_LEVELS + 2; i++) begin
            longint unsigned price;
            case (order)
              0: price = 900 + 10 * i;
              1: price = 990 - 10 * i;
              default: price = (i % 2) ? 900 + 10 * i : 990 - 10 * i;
            endcase
            if (price > best) best = price;
            push(make_order(OP_NEW, 0, coid_next++, account, 0, side, key, mirror(sell, price), 5));
          end

          // A merge never lifts a level past the best price
          if (stp) begin
            push(hand(
                 make_order(
                     OP_NEW,
                     0,
                     coid_next++,
                     account,
                     0,
                     opposite(
                         sell, 0
                     ),
                     key,
                     mirror(
                         sell, best + 1
                     ),
                     1
                 ),
                 0
                 ));
            push(hand(
                 make_order(
                     OP_NEW,
                     0,
                     coid_next++,
                     account,
                     0,
                     opposite(
                         sell, 1
                     ),
                     key,
                     mirror(
                         sell, best
                     ),
                     1
                 ),
                 1
                 ));
          end

          // Replaces before their acks, so both versions count
          for (int i = 0; i < STP_LEVELS + 2; i += 3)
          push(make_order(
               OP_REPLACE, 0, first + i, account, 0, side, key, mirror(sell, 905 + 7 * i), 6));
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, account, 0, opposite(sell, 1), key, mirror(sell, best), 1
               ),
               stp
               ));
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, account, 0, opposite(sell, 0), key, mirror(sell, 899), 1
               ),
               stp
               ));
          push(make_order(
               OP_NEW, 0, coid_next++, account, 0, opposite(sell, 0), key, mirror(sell, 950), 1));
          for (int i = 0; i < STP_LEVELS + 2; i += 3)
          push(make_report((i % 2) ? RPT_REJECT_REPLACE : RPT_ACK_REPLACE, 0, first + i, 0));
          push(make_order(
               OP_NEW, 0, coid_next++, account, 0, opposite(sell, 1), key, mirror(sell, 930), 1));
          cleanup();
          push(hand(
               make_order(
                   OP_NEW, 0, coid_next++, account, 0, opposite(sell, 0), key, mirror(sell, 899), 1
               ),
               0
               ));
          cleanup();
        end

        // Exact while the side holds STP_LEVELS prices, after the best leaves
        begin
          bit [63:0] key;
          bit [31:0] first;
          key   = 64'h4C41_4444_4558_0000 + 64'(stp * 2 + sell);
          first = coid_next;
          for (int i = 0; i < STP_LEVELS; i++)
          push(make_order(
               OP_NEW,
               0,
               coid_next++,
               stp ? 15 : 0,
               0,
               sell ? SIDE_E_SHORT : SIDE_E_BUY,
               key,
               mirror(
                   sell, 990 - 10 * i
               ),
               5
               ));
          push(make_report(RPT_CANCEL_CONFIRM, 0, first, 0));
          push(hand(
               make_order(
                   OP_NEW,
                   0,
                   coid_next++,
                   stp ? 15 : 0,
                   0,
                   opposite(
                       sell, 0
                   ),
                   key,
                   mirror(
                       sell, 985
                   ),
                   1
               ),
               0
               ));
          push(hand(
               make_order(
                   OP_NEW,
                   0,
                   coid_next++,
                   stp ? 15 : 0,
                   0,
                   opposite(
                       sell, 1
                   ),
                   key,
                   mirror(
                       sell, 980
                   ),
                   1
               ),
               stp
               ));
          cleanup();
        end
      end
    end
  endtask

  // Random traffic on few prices with STP on, and its enable changed in flight
  task automatic phase_stp_random(int n);
    int accounts[$];
    bit [63:0] keys[$];
    if (!STP_EN) return;
    accounts.push_back(0);
    accounts.push_back(15);
    keys.push_back(64'h5354_5052_4E44_0001);
    keys.push_back(64'h5354_5052_4E44_0002);
    set_risk(0, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
    random_traffic(n, accounts, keys, N_PORTS < 4 ? N_PORTS : 4, 3 * STP_LEVELS, 30, 10, 3);
    drain();
    fork
      random_traffic(n, accounts, keys, N_PORTS, 40, 30, 5, 3);
      begin
        repeat (n / 20) begin
          repeat ($urandom_range(0, 20)) @(posedge clk);
          set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, $urandom_range(0, 1));
        end
      end
    join
    drain();
    set_risk(15, wide_t'(1) << 60, 1 << 20, 1 << 20, 1);
  endtask

  // A pair emptied by a report 1 to 4 issue slots ahead of a rejected op of
  // the same pair must end up free
  task automatic phase_empty_then_reject();
    if (!PAIR_LIMIT_EN) return;
    set_risk(0, wide_t'(1) << 60, 1 << 20, 1 << 20, STP_EN);
    for (int d = 1; d <= WINDOW; d++) begin
      for (int how = 0; how < 4; how++) begin
        bit [63:0] key;
        bit [31:0] c;
        cg_item it;
        key = 64'h454D_5054_0000_0000 + 64'(d * 8 + how);
        c   = coid_next++;
        if (how == 3) push(make_control(CTL_LOAD_POSITION, 0, key, 0, 0, -10));
        push(make_order(OP_NEW, 0, c, 0, 0, SIDE_E_BUY, key, 500, 10));
        drain();
        if (how == 3) push(make_report(RPT_FILL, 0, c, 10));
        else push(make_report(RPT_CANCEL_CONFIRM, 0, c, 0));
        idle(d - 1);
        case (how)
          0: begin
            it = make_order(OP_NEW, 1 % N_PORTS, coid_next++, 0, 0, SIDE_E_SELL, key, 500, 10);
            it.static_fail = 32'h1 << CHK_MAX_NOTIONAL;
          end
          1: it = make_order(OP_REPLACE, 1 % N_PORTS, coid_next++, 0, 0, SIDE_E_SELL, key, 500, 10);
          2: it = make_order(OP_CANCEL, 1 % N_PORTS, coid_next++, 0, 0, SIDE_E_BUY, key, 0, 0);
          default: begin
            it = make_order(OP_NEW, 1 % N_PORTS, coid_next++, 0, 0, SIDE_E_BUY, key, 500, 10);
            it.static_fail = 32'h1 << CHK_ABOVE_BAND;
          end
        endcase
        push(it);
        drain();
        expect_pair_gone(0, key, $sformatf("pair emptied %0d slots ahead of a rejected op", d));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Short-sale parts
  // ---------------------------------------------------------------------------
  function automatic cg_item short_sale(cg_item it, short_map_t parts, check_map_t beside);
    it.static_fail = beside | (32'h1 << CHK_SHORT_SALE);
    it.short_fail  = parts;
    return it;
  endfunction

  // Every legal set of parts, alone, beside other static bits and beside the
  // commit group's fails, with ops that carry no parts in the slots between
  task automatic phase_short_sale();
    bit         [63:0] key;
    bit         [31:0] live_short;
    bit         [31:0] live_sell;
    short_map_t        legal      [5];
    check_map_t        beside     [5];
    legal = '{3'b001, 3'b010, 3'b100, 3'b011, 3'b101};
    beside = '{
        32'h0,
        32'h1 << CHK_RESTRICTED,
        32'h1 << CHK_NO_REFERENCE,
        32'h1 << CHK_STALE,
        32'h1 << CHK_MAX_NOTIONAL
    };
    key = 64'h5348_4F52_5453_414C;
    cleanup();
    set_risk(1, 0, 1 << 20, 1 << 20);
    set_risk(2, wide_t'(1) << 40, 1 << 20, 1 << 20);

    // Live orders for the duplicate, replace and mismatch cases
    live_short = coid_next++;
    live_sell  = coid_next++;
    push(make_order(OP_NEW, 0, live_short, 2, 0, SIDE_E_SHORT, key, 100, 10));
    push(make_order(OP_NEW, 0, live_sell, 2, 0, SIDE_E_SELL, key, 100, 10));
    drain();

    for (int pass = 0; pass < 2; pass++) begin
      foreach (legal[p]) begin
        short_map_t parts;
        parts = legal[(p+pass)%5];
        push(short_sale(
             make_order(OP_NEW, 0, coid_next++, 2, 0, SIDE_E_SHORT, key, 100, 10), parts, beside[p]
             ));
        push(make_order(OP_NEW, 1 % N_PORTS, coid_next++, 2, 0, SIDE_E_SHORT, key, 100, 10));
        push(short_sale(
             make_order(OP_NEW, 0, live_short, 2, 0, SIDE_E_SHORT, key, 100, 10), parts, 0));
        push(make_report(RPT_ACK_NEW, 0, live_sell, 0));
        push(short_sale(
             make_order(OP_NEW, 0, coid_next++, 1, 0, SIDE_E_SHORT, key, 100, 10), parts, 0));
        push(make_control(CTL_READ_ACCOUNT, 2, key, 0, 0, 0));
        push(short_sale(
             make_order(
                 OP_REPLACE, 0, live_short, 2, 0, SIDE_E_SHORT, key, 101, 12
             ),
             parts,
             beside[p]
             ));
        push(make_order(OP_CANCEL, 0, coid_next++, 2, 0, SIDE_E_SHORT, key, 0, 0));
        push(short_sale(
             make_order(OP_REPLACE, 0, coid_next++, 2, 0, SIDE_E_SHORT, key, 100, 10), parts, 0));
        push(make_order(OP_MALFORMED, 0, coid_next++, 2, 0, SIDE_E_SHORT, key, 100, 10));
        push(short_sale(
             make_order(OP_REPLACE, 0, live_sell, 2, 0, SIDE_E_SHORT, key, 100, 10), parts, 0));
      end
    end
    cleanup();
  endtask

  // ---------------------------------------------------------------------------
  // Firm and trader limits
  // ---------------------------------------------------------------------------
  function automatic cg_item make_level_read(bit firm_level, int index);
    cg_item it;
    it           = make_control(firm_level ? CTL_READ_FIRM : CTL_READ_TRADER, 0, 64'h0, 0, 0, 0);
    it.op.trader = TRADER_W'(firm_level ? 0 : index);
    it.op.firm   = FIRM_W'(firm_level ? index : 0);
    return it;
  endfunction

  function automatic cg_item new_order(int account, bit [63:0] key, longint unsigned price,
                                       longint unsigned qty);
    cg_item it;
    it = make_order(OP_NEW, 0, coid_next++, account, 0, SIDE_E_BUY, key, price, qty);
    return it;
  endfunction

  // Accounts and levels of the hierarchy phases. The hot firm is the last
  // one, which is firm 0 itself in a build of one firm.
  localparam int HIER_ACCOUNTS[3] = '{9, 10, 11};
  localparam int HOT_FIRM = N_FIRMS - 1;
  localparam int HOT_TRADER = N_TRADERS - 1;
  localparam int SECOND_TRADER = N_TRADERS - 2;

  task automatic phase_hierarchy();
    bit [63:0] key;
    wide_t n;
    bit [31:0] first;
    bit [31:0] live;
    key = 64'h4849_4552_4152_4348;
    n   = wide_t'(100 * 10);
    foreach (HIER_ACCOUNTS[i]) set_risk(HIER_ACCOUNTS[i], n * 1000, 1 << 30, 1 << 30);
    set_account_firm(HIER_ACCOUNTS[0], HOT_FIRM);
    set_account_firm(HIER_ACCOUNTS[1], HOT_FIRM);

    // Trader limit crossed by back-to-back orders of accounts in two firms
    set_trader_risk(HOT_TRADER, n * 5);
    order_trader = HOT_TRADER;
    for (int i = 0; i < 10; i++) push(new_order(HIER_ACCOUNTS[(i%2)*2], key, 100, 10));
    order_trader = 0;
    push(make_level_read(0, HOT_TRADER));
    cleanup();

    // Firm limit crossed by back-to-back orders of two accounts and traders
    set_firm_risk(HOT_FIRM, n * 7);
    for (int i = 0; i < 12; i++) begin
      order_trader = i % 2;
      push(new_order(HIER_ACCOUNTS[i%2], key, 100, 10));
    end
    order_trader = 0;
    push(make_level_read(1, HOT_FIRM));
    cleanup();

    // Both boundaries exact at every issue distance, and a release at each
    // distance that admits the next order
    for (int d = 1; d <= 8; d++) begin
      set_trader_risk(HOT_TRADER, n * 2);
      order_trader = HOT_TRADER;
      first = coid_next;
      push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
      idle(d - 1);
      push(new_order(HIER_ACCOUNTS[2], key, 100, 10));
      idle(d - 1);
      push(new_order(HIER_ACCOUNTS[1], key, 100, 10));
      idle(d - 1);
      push(make_report(RPT_CANCEL_CONFIRM, 0, first, 0));
      idle(d - 1);
      push(new_order(HIER_ACCOUNTS[1], key, 100, 10));
      idle(d - 1);
      push(make_level_read(0, HOT_TRADER));
      cleanup();
      set_trader_risk(HOT_TRADER, {96{1'b1}});
      set_firm_risk(HOT_FIRM, n * 2);
      first = coid_next;
      order_trader = 0;
      push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
      idle(d - 1);
      order_trader = 1;
      push(new_order(HIER_ACCOUNTS[1], key, 100, 10));
      idle(d - 1);
      push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
      idle(d - 1);
      push(make_report(RPT_FILL, 0, first, 4));
      idle(d - 1);
      push(new_order(HIER_ACCOUNTS[1], key, 40, 10));
      idle(d - 1);
      push(make_level_read(1, HOT_FIRM));
      order_trader = 0;
      cleanup();
      set_firm_risk(HOT_FIRM, {96{1'b1}});
    end

    // An account moved to another firm keeps its live orders where they
    // reserved, and its later orders reserve at the new firm
    first = coid_next;
    for (int i = 0; i < 4; i++) push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
    drain();
    set_account_firm(HIER_ACCOUNTS[0], 0);
    for (int i = 0; i < 4; i++) push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
    push(make_level_read(1, HOT_FIRM));
    push(make_level_read(1, 0));
    for (int i = 0; i < 4; i++) begin
      push(make_report(RPT_FILL, 0, first + i, 3));
      push(make_order(OP_REPLACE, 0, first + i, HIER_ACCOUNTS[0], 0, SIDE_E_BUY, key, 120, 12));
      push(make_report(RPT_CANCEL_CONFIRM, 0, first + i, 0));
    end
    push(make_level_read(1, HOT_FIRM));
    push(make_level_read(1, 0));
    cleanup();
    set_account_firm(HIER_ACCOUNTS[0], HOT_FIRM);

    // Kill of the firm and of the trader: new orders and replaces fail,
    // cancels pass
    live = coid_next;
    push(new_order(HIER_ACCOUNTS[1], key, 100, 10));
    order_trader = HOT_TRADER;
    push(new_order(HIER_ACCOUNTS[2], key, 100, 10));
    order_trader = 0;
    drain();
    set_level_kill(1, HOT_FIRM, 1);
    push(new_order(HIER_ACCOUNTS[1], key, 100, 10));
    push(make_order(OP_REPLACE, 0, live, HIER_ACCOUNTS[1], 0, SIDE_E_BUY, key, 100, 20));
    begin
      cg_item it;
      it = new_order(HIER_ACCOUNTS[0], key, 100, 10);
      it.static_fail[CHK_KILL_ACCOUNT] = 1'b1;
      push(it);
    end
    push(make_order(OP_CANCEL, 0, live, HIER_ACCOUNTS[1], 0, SIDE_E_BUY, key, 0, 0));
    drain();
    set_level_kill(1, HOT_FIRM, 0);
    set_level_kill(0, HOT_TRADER, 1);
    order_trader = HOT_TRADER;
    push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
    order_trader = 0;
    push(new_order(HIER_ACCOUNTS[0], key, 100, 10));
    push(make_order(OP_REPLACE, 0, live + 1, HIER_ACCOUNTS[2], 0, SIDE_E_BUY, key, 100, 20));
    push(make_order(OP_REPLACE, 0, coid_next + 7, HIER_ACCOUNTS[2], 0, SIDE_E_BUY, key, 100, 20));
    push(make_order(OP_CANCEL, 0, live + 1, HIER_ACCOUNTS[2], 0, SIDE_E_BUY, key, 0, 0));
    drain();
    set_level_kill(0, HOT_TRADER, 0);
    cleanup();
  endtask

  // Random orders of a few accounts, firms and traders while the firm map,
  // both limits and both kills change under them
  task automatic phase_hierarchy_random(int n);
    int accounts[$];
    bit [63:0] keys[$];
    int saved_pool[$];
    foreach (HIER_ACCOUNTS[i]) accounts.push_back(HIER_ACCOUNTS[i]);
    keys.push_back(64'h4849_4552_0001);
    keys.push_back(64'h4849_4552_0002);
    saved_pool  = trader_pool;
    trader_pool = '{HOT_TRADER, SECOND_TRADER, 0};
    set_trader_risk(HOT_TRADER, 20_000);
    set_trader_risk(SECOND_TRADER, 15_000);
    set_firm_risk(HOT_FIRM, 25_000);
    fork
      random_traffic(n, accounts, keys, N_PORTS < 2 ? N_PORTS : 2, 50, 20, 5, 3);
      begin
        repeat (n / 8) begin
          repeat ($urandom_range(0, 12)) @(posedge clk);
          case ($urandom_range(
              0, 5
          ))
            0:
            set_trader_risk($urandom_range(0, 1) ? HOT_TRADER : SECOND_TRADER, wide_t'(rand_range(
                            0, 30_000)));
            1: set_firm_risk(HOT_FIRM, wide_t'(rand_range(0, 40_000)));
            2: set_account_firm(accounts[$urandom_range(0, 2)], $urandom_range(0, N_FIRMS - 1));
            3: set_level_kill(1, HOT_FIRM, $urandom_range(0, 3) == 0);
            4:
            set_level_kill(0, $urandom_range(0, 1) ? HOT_TRADER : SECOND_TRADER, $urandom_range(0, 3
                           ) == 0);
            default: begin
              bit firm_level;
              firm_level = $urandom_range(0, 1);
              push(make_level_read(firm_level, firm_level ? HOT_FIRM : HOT_TRADER));
            end
          endcase
        end
      end
    join
    drain();
    set_level_kill(1, HOT_FIRM, 0);
    set_level_kill(0, HOT_TRADER, 0);
    set_level_kill(0, SECOND_TRADER, 0);
    foreach (accounts[i]) set_account_firm(accounts[i], 0);
    trader_pool = saved_pool;
    cleanup();
    open_levels();
    set_trader_risk(HOT_TRADER, {96{1'b1}});
    set_trader_risk(SECOND_TRADER, {96{1'b1}});
  endtask

  // ---------------------------------------------------------------------------
  // Probes and generated cancels
  // ---------------------------------------------------------------------------
  localparam int GEN_ACCOUNTS[2] = '{12, 13};
  // More orders per session than its generator FIFO holds, so that a pass runs
  // out of room
  localparam int GEN_ORDERS = (GEN_FIFO_DEPTH + 2) * N_SESSIONS;

  function automatic cg_item make_generated(int port, bit [31:0] coid);
    cg_item it;
    it               = new();
    it.op            = '0;
    it.op.kind       = OP_CANCEL;
    it.op.generated  = 1'b1;
    it.op.port       = PORT_W'(port);
    it.op.coid       = coid;
    it.op.hash.book0 = hash_book(0, PORT_W'(port), coid);
    it.op.hash.book1 = hash_book(1, PORT_W'(port), coid);
    // The verdict of a generated cancel ignores every static bit
    it.static_fail   = $urandom();
    return it;
  endfunction

  function automatic cg_item make_probe(int bucket, bit cam);
    cg_item it;
    it               = new();
    it.op            = '0;
    it.op.kind       = OP_PROBE;
    it.op.probe_cam  = cam;
    it.op.hash.book0 = cam ? '0 : BOOK_BKT_W'(bucket);
    it.op.hash.book1 = it.op.hash.book0;
    it.static_fail   = $urandom();
    return it;
  endfunction

  // Kill pins and enables change only with the pipeline empty
  task automatic set_cancel_kills(bit all_kill, bit [N_SESSIONS-1:0] sessions,
                                  kill_kind_map_t enable);
    drain();
    @(negedge clk);
    kill_global         = all_kill;
    kill_session        = sessions;
    cancel_enable       = enable;
    model.kill_global   = all_kill;
    model.cancel_enable = enable;
    for (int s = 0; s < N_SESSIONS; s++) model.kill_session[s] = sessions[s];
    @(posedge clk);
  endtask

  task automatic set_account_kill(int account, bit kill);
    bit [511:0] d;
    drain();
    d    = '0;
    d[0] = kill;
    cfg_commit(CFG_ACCOUNT_KILL, account, d);
  endtask

  // FIFO pops of the egress, one credit each
  task automatic free_generated(int session);
    @(negedge clk);
    gen_credit[session] = 1'b1;
    model.credits[session]++;
    @(negedge clk);
    gen_credit[session] = 1'b0;
  endtask

  task automatic free_all_generated();
    drain();
    for (int s = 0; s < N_SESSIONS; s++) begin
      while (model.credits[s] < GEN_FIFO_DEPTH) free_generated(s);
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic check_room();
    drain();
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (cancel_room[s] !== ($bits(cancel_room[s]))'(model.credits[s])) begin
        $error("session %0d room %0d, model credits %0d", s, cancel_room[s], model.credits[s]);
        errors++;
      end
    end
  endtask

  task automatic phase_probe();
    bit [31:0] coid;
    bit [63:0] key;
    key = 64'h5052_4F42_4500_0000;
    set_risk(GEN_ACCOUNTS[0], {96{1'b1}}, 1 << 30, 1 << 30);
    for (int i = 0; i < 8; i++) begin
      coid = coid_next++;
      push(make_order(
           OP_NEW, i % N_PORTS, coid, GEN_ACCOUNTS[0], i % N_SESSIONS, SIDE_E_BUY, key, 100, 10));
      push(make_probe(int'(hash_book(i % 2, PORT_W'(i % N_PORTS), coid)), 0));
      push(make_probe(0, 1));
    end

    // Probes between the ops of one order, back to back
    coid = coid_next++;
    push(make_order(OP_NEW, 0, coid, GEN_ACCOUNTS[0], 0, SIDE_E_BUY, key, 100, 10));
    for (int i = 0; i < 3; i++) push(make_probe(int'(hash_book(0, PORT_W'(0), coid)), 0));
    push(make_report(RPT_FILL, 0, coid, 4));
    for (int i = 0; i < 3; i++) push(make_probe(int'(hash_book(1, PORT_W'(0), coid)), 0));
    push(make_order(OP_CANCEL, 0, coid, GEN_ACCOUNTS[0], 0, SIDE_E_BUY, key, 0, 0));
    drain();
    compare_all();
    cleanup();
  endtask

  task automatic generated_pass(int ports[$], bit [31:0] coids[$], int gap);
    foreach (coids[i]) begin
      push(make_generated(ports[i], coids[i]));
      idle(gap);
    end
  endtask

  // Exchange rejects of the sent cancels, so every order can be cancelled again
  task automatic reject_generated(int ports[$], bit [31:0] coids[$]);
    drain();
    foreach (coids[i]) push(make_report(RPT_REJECT_CANCEL, ports[i], coids[i], 0));
    drain();
  endtask

  task automatic phase_generated();
    bit             [63:0] key;
    int                    ports       [$];
    bit             [31:0] coids       [$];
    int                    far_session;
    kill_kind_map_t        enable;

    key         = 64'h4745_4E45_5241_5445;
    far_session = N_SESSIONS - 1;
    foreach (GEN_ACCOUNTS[i]) set_risk(GEN_ACCOUNTS[i], {96{1'b1}}, 1 << 30, 1 << 30);
    set_account_firm(GEN_ACCOUNTS[1], HOT_FIRM);

    // Orders spread over ports, sessions, accounts, firms, traders and sides
    for (int i = 0; i < GEN_ORDERS; i++) begin
      ports.push_back(i % N_PORTS);
      coids.push_back(coid_next++);
      order_trader = i % 4;
      push(make_order(
           OP_NEW,
           ports[i],
           coids[i],
           GEN_ACCOUNTS[i%2],
           (i / 2) % N_SESSIONS,
           side_e'(i % 3),
           key + 64'(i % 4),
           100 + i,
           10
           ));
    end
    order_trader = 0;
    drain();

    // Enables without a kill, and kills without their enables
    set_cancel_kills(0, '0, '1);
    generated_pass(ports, coids, 0);
    set_cancel_kills(1, '1, '0);
    set_account_kill(GEN_ACCOUNTS[0], 1);
    set_level_kill(1, HOT_FIRM, 1);
    set_level_kill(0, 1, 1);
    generated_pass(ports, coids, 0);
    set_account_kill(GEN_ACCOUNTS[0], 0);
    set_level_kill(1, HOT_FIRM, 0);
    set_level_kill(0, 1, 0);

    // Unknown orders in a global kill. The session of an unknown order is 0,
    // so its credit comes back before the next op is checked.
    set_cancel_kills(1, '0, '1);
    push(make_generated(0, coid_next++));
    push(make_generated(N_PORTS - 1, coid_next++));
    check_room();

    // One kind at a time. The first pass sends until the room of a session
    // runs out, and the second finds the sent orders cancel-pending.
    for (int k = 0; k < KILL_KINDS; k++) begin
      bit [N_SESSIONS-1:0] sessions;
      enable    = '0;
      enable[k] = 1'b1;
      sessions  = '0;
      case (k)
        KILL_KIND_GLOBAL: set_cancel_kills(1, '0, enable);
        KILL_KIND_SESSION: begin
          sessions[far_session] = 1'b1;
          set_cancel_kills(0, sessions, enable);
        end
        KILL_KIND_ACCOUNT: begin
          set_cancel_kills(0, '0, enable);
          set_account_kill(GEN_ACCOUNTS[1], 1);
        end
        KILL_KIND_FIRM: begin
          set_cancel_kills(0, '0, enable);
          set_level_kill(1, HOT_FIRM, 1);
        end
        default: begin
          set_cancel_kills(0, '0, enable);
          set_level_kill(0, 1, 1);
        end
      endcase

      // A replace leaves its order live and not cancel-pending
      push(make_order(
           OP_REPLACE, ports[1], coids[1], GEN_ACCOUNTS[1], 0, side_e'(1), key + 64'd1, 90, 10));
      drain();
      generated_pass(ports, coids, 0);

      // A cancel-pending order in scope takes a credit until its c8, so the
      // passes that can meet one leave four idle slots behind each op
      push(make_order(OP_CANCEL, ports[0], coids[0], GEN_ACCOUNTS[0], 0, side_e'(0), key, 0, 0));
      generated_pass(ports, coids, 5);
      check_room();

      // One pop in a session out of room, then a slow pass that sends
      // exactly one more there
      drain();
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (model.credits[s] == 0) begin
          free_generated(s);
          break;
        end
      end
      generated_pass(ports, coids, 5);
      check_room();

      // Back to back on one order at the forwarding distance
      reject_generated(ports, coids);
      free_all_generated();
      push(make_generated(ports[2], coids[2]));
      push(make_generated(ports[2], coids[2]));
      drain();
      push(make_report(RPT_ACK_REPLACE, ports[1], coids[1], 0));
      reject_generated(ports, coids);
      free_all_generated();
      check_room();

      case (k)
        KILL_KIND_ACCOUNT: set_account_kill(GEN_ACCOUNTS[1], 0);
        KILL_KIND_FIRM:    set_level_kill(1, HOT_FIRM, 0);
        KILL_KIND_TRADER:  set_level_kill(0, 1, 0);
        default:           ;
      endcase
    end

    // Every kind at once
    set_cancel_kills(1, '1, '1);
    generated_pass(ports, coids, 0);
    drain();
    free_all_generated();
    set_cancel_kills(0, '0, '0);
    check_room();
    compare_all();
    cleanup();
  endtask

  // Cancel confirms for every live order, so the book stays far from full
  task automatic cleanup();
    bit [63:0] ids[$];
    drain();
    foreach (model.orders[id]) ids.push_back(id);
    foreach (ids[i]) push(make_report(RPT_CANCEL_CONFIRM, int'(ids[i][63:32]), ids[i][31:0], 0));
    drain();
  endtask

  // Full comparison of committed state
  task automatic compare_all();
    for (int f = 0; f < N_FIRMS; f++) begin
      if (wide_t'(rtl_firm_reserved(f)) != model.firm_reserved[f]) begin
        $error("firm %0d reserved %0h, model %0h", f, rtl_firm_reserved(f), model.firm_reserved[f]);
        errors++;
      end
      errors += model.check_levels(f, 0);
    end
    for (int t = 0; t < N_TRADERS; t++) begin
      if (wide_t'(rtl_trader_reserved(t)) != model.trader_reserved[t]) begin
        $error("trader %0d reserved %0h, model %0h", t, rtl_trader_reserved(t),
               model.trader_reserved[t]);
        errors++;
      end
      errors += model.check_levels(0, t);
    end
    for (int a = 0; a < N_ACCOUNTS; a++) begin
      if (wide_t'(rtl_reserved(a)) != model.reserved[a]) begin
        $error("account %0d reserved %0h, model %0h", a, rtl_reserved(a), model.reserved[a]);
        errors++;
      end
      errors += model.check_invariants(a);
    end
    if (PAIR_LIMIT_EN) begin
      int n;
      n = rtl_pair_count();
      if (n != model.pairs.num()) begin
        $error("pair table holds %0d entries, model %0d", n, model.pairs.num());
        errors++;
      end
      foreach (model.pairs[pid]) begin
        position_t rp, rb, rs;
        if (rtl_pair(
                pid[79:64], pid[63:0], rp, rb, rs
            ) != 1 || rp != model.pairs[pid].position || rb != model.pairs[pid].open_buys ||
                rs != model.pairs[pid].open_sells) begin
          $error("pair %h differs from the model", pid);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    string phases;
    int    interleave_ops;
    int    stp_levels;
    model        = new();
    errors       = 0;
    checked      = 0;
    slots        = 0;
    cycle        = 0;
    next_seq     = 0;
    tod          = 64'd5000;
    tod_step     = 3;
    coid_next    = 32'd100;
    shared_count = 0;
    resets       = 0;
    merges       = 0;
    hand_checks  = 0;
    order_checks = 0;
    approved     = 0;
    rejected     = 0;
    stop_traffic = 0;
    foreach (count_fail[b]) count_fail[b] = 0;
    foreach (count_outcome[o]) count_outcome[o] = 0;
    foreach (forward_hits[d]) forward_hits[d] = 0;
    foreach (level_adds[l]) level_adds[l] = 0;
    foreach (short_parts[p]) short_parts[p] = 0;
    foreach (credit_levels[l]) credit_levels[l] = 0;
    foreach (kill_levels[l]) kill_levels[l] = 0;
    foreach (generated_outcomes[o]) generated_outcomes[o] = 0;
    probes       = 0;
    level_reads  = 0;
    order_trader = 0;
    trader_pool.delete();
    for (int t = 0; t < DEFAULT_TRADERS; t++) trader_pool.push_back(t);
    trace = $test$plusargs("trace");
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    if (!$value$plusargs("ops=%d", interleave_ops)) interleave_ops = 4000;
    if ($value$plusargs("stp_levels=%d", stp_levels) && stp_levels != STP_LEVELS) begin
      $error("built with %0d self-trade levels, the test asks for %0d", STP_LEVELS, stp_levels);
      errors++;
    end

    issue.valid    = 1'b0;
    issue.data     = '0;
    stat.valid     = 1'b0;
    stat.data      = '0;
    cfg.valid      = 1'b0;
    cfg.sweep      = 1'b0;
    cfg.sweep_addr = '0;
    cfg.table_id   = CFG_NONE;
    cfg.index      = '0;
    cfg.data       = '0;
    kill_global    = 1'b0;
    kill_session   = '0;
    cancel_enable  = '0;
    gen_credit     = '0;
    rst_n          = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    sweep();
    open_levels();

    if (phases == "hier") begin
      phase_hierarchy();
      phase_hierarchy_random(interleave_ops);
    end else begin
      phase_credit_and_position();
      phase_short_sale();
    end
    if (phases == "all") begin
      phase_replace_and_fill();
      phase_bucket();
      phase_empty_then_reject();
      cleanup();
      phase_pair_full();
      phase_throttle();
      cleanup();
      phase_saturation();
      phase_interleave(interleave_ops);
      cleanup();
      phase_limits_in_flight();
      cleanup();
      phase_hot_pair();
      compare_all();
      cleanup();
      phase_stp_versions();
      phase_stp_window();
      phase_stp_ladder();
      phase_stp_random(interleave_ops / 2);
      compare_all();
      cleanup();
      phase_hierarchy();
      phase_hierarchy_random(interleave_ops / 2);
      compare_all();
      phase_reset();
    end else if (phases == "generated") begin
      phase_probe();
      phase_generated();
    end else if (phases == "stp") begin
      phase_stp_versions();
      phase_stp_window();
      phase_stp_ladder();
      phase_stp_random(interleave_ops / 2);
    end else if (phases != "hier" && phases != "generated") begin
      phase_saturation();
      phase_interleave(interleave_ops / 8);
      phase_stp_versions();
      phase_stp_random(interleave_ops / 8);
    end
    compare_all();

    $display(
        "ops checked %0d, orders approved %0d, rejected %0d, ops sharing a pair in the window %0d",
        checked, approved, rejected, shared_count);
    $display("window hits by distance: %0d %0d %0d %0d", forward_hits[1], forward_hits[2],
             forward_hits[3], forward_hits[4]);
    $display("credit %0d long %0d short %0d pair full %0d rate %0d self-trade %0d",
             count_fail[CHK_CREDIT], count_fail[CHK_LONG_LIMIT], count_fail[CHK_SHORT_LIMIT],
             count_fail[CHK_PAIR_FULL], count_fail[CHK_RATE], count_fail[CHK_SELF_TRADE]);
    $display("reports applied %0d unmatched %0d overfill %0d malformed %0d", count_outcome[0],
             count_outcome[1], count_outcome[2], count_outcome[3]);
    $display("levels taken by index: %p, merges %0d, directed self-trade checks %0d", level_adds,
             merges + model.merge_count, hand_checks);
    $display("short sale %0d of %0d new orders and replaces", count_fail[CHK_SHORT_SALE],
             order_checks);
    $display("short-sale parts 001 %0d 010 %0d 100 %0d 011 %0d 101 %0d", short_parts[1],
             short_parts[2], short_parts[4], short_parts[3], short_parts[5]);
    if (short_parts[1] == 0 || short_parts[2] == 0 || short_parts[3] == 0 || short_parts[4] == 0 ||
        short_parts[5] == 0) begin
      $error("not every legal set of short-sale parts was exercised");
      errors++;
    end
    if (count_fail[CHK_CREDIT] == 0) begin
      $error("no credit rejection was exercised");
      errors++;
    end
    $display(
        "credit levels account %0d firm %0d trader %0d, kill levels %0d %0d %0d, level reads %0d",
        credit_levels[HIER_ACCOUNT], credit_levels[HIER_FIRM], credit_levels[HIER_TRADER],
        kill_levels[HIER_ACCOUNT], kill_levels[HIER_FIRM], kill_levels[HIER_TRADER], level_reads);
    if ((phases == "all" || phases == "hier") && (credit_levels[HIER_FIRM] == 0 ||
        credit_levels[HIER_TRADER] == 0 || kill_levels[HIER_FIRM] == 0 ||
        kill_levels[HIER_TRADER] == 0 || level_reads == 0)) begin
      $error("a firm or trader credit fail, kill or nonzero read was not exercised");
      errors++;
    end
    $display(
        "generated cancels sent %0d not live %0d cancel-pending %0d out of scope %0d no room %0d, probes %0d",
        generated_outcomes[GEN_SENT], generated_outcomes[GEN_NOT_LIVE],
        generated_outcomes[GEN_CANCEL_PENDING], generated_outcomes[GEN_OUT_OF_SCOPE],
        generated_outcomes[GEN_NO_ROOM], probes);
    if (phases == "generated" && (probes == 0 || generated_outcomes[GEN_SENT] == 0 ||
        generated_outcomes[GEN_NOT_LIVE] == 0 || generated_outcomes[GEN_CANCEL_PENDING] == 0 ||
        generated_outcomes[GEN_OUT_OF_SCOPE] == 0 || generated_outcomes[GEN_NO_ROOM] == 0)) begin
      $error("a probe or a generated-cancel outcome was not exercised");
      errors++;
    end
    if (STP_EN && phases != "hier" && phases != "generated" &&
        (count_fail[CHK_SELF_TRADE] == 0 || level_adds[LEVELS-1] == 0 ||
         merges + model.merge_count == 0 || hand_checks == 0)) begin
      $error("self-trade checks, every level or a merge not exercised");
      errors++;
    end
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d ops checked, %0d pending, %0d in flight", checked, pending.size(),
           inflight.size());
  end

endmodule
