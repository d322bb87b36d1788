// =============================================================================
// pbr_tb_hier_race_tests.svh : firm and trader limit race and rate tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Tap of the hierarchy fields and limit-write records
  // ---------------------------------------------------------------------------
  class pbr_tb_hier_race_tap extends pbr_tb_stp_tap;
    hier_map_t   credit_of[longint];
    hier_map_t   kill_of  [longint];
    int unsigned firm_of  [longint];
    longint      write_seq[longint][$];

    function new(pbr_tb_env env);
      super.new(env);
    endfunction

    function void start();
      bit first = !running;
      super.start();
      if (!first || !AUDIT_EN) return;
      fork
        watch_records();
      join_none
    endfunction

    // Sequence numbers start again at 0 after a reset
    function void clear();
      fail_of.delete();
      cycle_of.delete();
      tod_of.delete();
      credit_of.delete();
      kill_of.delete();
      firm_of.delete();
      write_seq.delete();
    endfunction

    // Kill records are kept by scope above the table IDs
    localparam int unsigned KILL_KEY = 'h100;

    static function longint write_key(int unsigned table_id, int unsigned index);
      return (longint'(table_id) << 32) | longint'(index);
    endfunction

    task watch_records();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1) begin
          longint seq = longint'(vif.data[63:32]);
          if (vif.data[7:0] == AUD_DECISION) begin
            credit_of[seq] = vif.data[448+44+:3];
            kill_of[seq]   = vif.data[448+55+:3];
            firm_of[seq]   = 32'(vif.data[448+58+:6]);
          end else if (vif.data[7:0] == AUD_LIMIT_WRITE) begin
            write_seq[write_key(32'(vif.data[15:8]), 32'(vif.data[128+:32]))].push_back(seq);
          end else if (vif.data[7:0] == AUD_KILL) begin
            write_seq[write_key(KILL_KEY + 32'(vif.data[128+:8]), 32'(vif.data[192+:31]))]
                .push_back(seq);
          end
        end
      end
    endtask

    function int unsigned writes_of(int unsigned table_id, int unsigned index);
      longint key = write_key(table_id, index);
      return write_seq.exists(key) ? write_seq[key].size() : 0;
    endfunction

    // Sequence number named by the latest limit-write record of an entry
    function longint last_write(int unsigned table_id, int unsigned index);
      longint key = write_key(table_id, index);
      if (!write_seq.exists(key) || write_seq[key].size() == 0) return -1;
      return write_seq[key][$];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Base of the hierarchy race tests
  // ---------------------------------------------------------------------------
  // Each test states the bitmap of its own messages and, where the build has
  // audit, the levels behind CREDIT and KILL_ACCOUNT. The credit outcome is
  // worked out here from the test's own tally of approved cost per level and
  // the limits it wrote, next to the model's check in the scoreboard.
  class pbr_tb_hier_race_test extends pbr_tb_test;
    pbr_tb_hier_race_tap tap;
    int unsigned    expectations;
    int unsigned    min_expectations = 1;

    // Own tally and limits by level, keyed by level_key
    wide_t          tally          [string];
    wide_t          limit_of       [string];
    int unsigned    firm_of_account[int unsigned];

    // Firm kept by each approved order, its reservation, and whether a
    // fill or a replace changed it
    int unsigned    kept_firm      [longint];
    wide_t          reserve_of     [longint];
    bit             touched        [longint];

    localparam logic [31:0] CREDIT_BIT = 32'h1 << CHK_CREDIT;
    localparam logic [31:0] KILL_BIT   = 32'h1 << CHK_KILL_ACCOUNT;
    localparam hier_map_t   AT_ACCOUNT = 3'b001;
    localparam hier_map_t   AT_FIRM    = 3'b010;
    localparam hier_map_t   AT_TRADER  = 3'b100;
    localparam longint      QUANTITY   = 10;
    localparam wide_t       COST       = wide_t'(QUANTITY) * wide_t'(REFERENCE_PRICE);
    localparam wide_t       OPEN       = wide_t'(1) << 80;

    function new(pbr_tb_env env, string name);
      super.new(env, name);
      tap = new(env);
    endfunction

    virtual task scenario();
    endtask

    task body();
      tap.start();
      foreach (env.ports[p]) env.ports[p].gap_percent = 0;
      env.report_driver.gap_percent = 0;
      scenario();
      env.wait_quiet(64);
      final_checks();
    endtask

    function void final_checks();
      $display("%s: %0d own expectations checked", name, expectations);
      if (expectations < min_expectations)
        env.control_error($sformatf("%s: only %0d own expectations checked, at least %0d needed",
                                    name, expectations, min_expectations));
    endfunction

    // -------------------------------------------------------------------------
    // Levels
    // -------------------------------------------------------------------------
    static function string level_key(int unsigned level, int unsigned index);
      return $sformatf("%0d:%0d", level, index);
    endfunction

    static function string level_name(int unsigned level);
      case (level)
        HIER_ACCOUNT: return "account";
        HIER_FIRM:    return "firm";
        default:      return "trader";
      endcase
    endfunction

    function wide_t tally_of(int unsigned level, int unsigned index);
      string key = level_key(level, index);
      return tally.exists(key) ? tally[key] : 0;
    endfunction

    function wide_t own_limit(int unsigned level, int unsigned index);
      string key = level_key(level, index);
      return limit_of.exists(key) ? limit_of[key] : 0;
    endfunction

    // Account entry with its firm, keeping wide pair limits
    task account_entry(int unsigned account, wide_t credit, int unsigned firm);
      env.set_account_risk(account, credit, 64'd1 << 40, 64'd1 << 40, 0, int'(firm));
      firm_of_account[account] = firm;
      limit_of[level_key(HIER_ACCOUNT, account)] = saturate(credit, NOTIONAL_W);
    endtask

    task level_limit(int unsigned level, int unsigned index, wide_t credit);
      case (level)
        HIER_ACCOUNT: env.set_account_risk(index, credit, 64'd1 << 40, 64'd1 << 40);
        HIER_FIRM:    env.set_firm_risk(index, credit);
        default:      env.set_trader_risk(index, credit);
      endcase
      limit_of[level_key(level, index)] = saturate(credit, NOTIONAL_W);
    endtask

    function int unsigned firm_of(int unsigned account);
      return firm_of_account.exists(account) ? firm_of_account[account] : 0;
    endfunction

    // Levels that a new order of this cost fails on, from the own tally
    function hier_map_t credit_levels(int unsigned account, int unsigned trader, wide_t cost);
      hier_map_t levels = '0;
      if (cost == 0) return levels;
      levels[HIER_ACCOUNT] = tally_of(HIER_ACCOUNT, account) + cost >
          own_limit(HIER_ACCOUNT, account);
      levels[HIER_FIRM] = tally_of(HIER_FIRM, firm_of(account)) + cost >
          own_limit(HIER_FIRM, firm_of(account));
      levels[HIER_TRADER] = tally_of(HIER_TRADER, trader) + cost > own_limit(HIER_TRADER, trader);
      return levels;
    endfunction

    function void add_cost(int unsigned account, int unsigned trader, int unsigned firm,
                           wide_t cost, bit give_back = 0);
      string keys[3];
      keys[0] = level_key(HIER_ACCOUNT, account);
      keys[1] = level_key(HIER_FIRM, firm);
      keys[2] = level_key(HIER_TRADER, trader);
      foreach (keys[k]) begin
        wide_t current = tally.exists(keys[k]) ? tally[keys[k]] : 0;
        tally[keys[k]] = give_back ? current - cost : current + cost;
      end
    endfunction

    // Reserved notional of one level by a control read, against the model
    // and against the own tally
    task read_level(int unsigned level, int unsigned index, string what, bit own = 1);
      bit ok;
      logic [63:0] results[4];
      logic [2:0] code = (level == HIER_ACCOUNT) ? CTL_OP_READ_ACCOUNT :
          (level == HIER_FIRM) ? CTL_OP_READ_FIRM : CTL_OP_READ_TRADER;
      wide_t seen;
      wide_t expected;
      env.control_op(code, index, 0, 0, 0, 0, ok, results);
      seen = wide_t'({results[1][31:0], results[0]});
      case (level)
        HIER_ACCOUNT: expected = env.model.reserved_of(index);
        HIER_FIRM:    expected = env.model.firm_reserved_of(index);
        default:      expected = env.model.trader_reserved_of(index);
      endcase
      expectations++;
      if (seen !== wide_t'(expected[95:0]) || (level != HIER_ACCOUNT && ok !== 1'b1))
        env.control_error($sformatf("%s: %s: %s %0d reserved notional %0d ok %0d, the model has %0d",
                                    name, what, level_name(level), index, seen, ok, expected));
      if (own && seen !== tally_of(level, index))
        env.control_error($sformatf("%s: %s: %s %0d reserved notional %0d, expected %0d", name,
                                    what, level_name(level), index, seen, tally_of(level, index)));
    endtask

    // -------------------------------------------------------------------------
    // Orders and outcomes
    // -------------------------------------------------------------------------
    function pbr_tb_frame level_order(int unsigned port, int unsigned account, int unsigned trader,
                                      longint quantity = QUANTITY, longint price = REFERENCE_PRICE,
                                      int unsigned symbol = 0);
      pbr_tb_frame frame = order(port, port % N_SESSIONS, account, symbol, SIDE_BUY, quantity,
                                 price);
      frame.set_trader(trader);
      return frame;
    endfunction

    function bit responded(pbr_tb_frame frame);
      return frame.seq >= 0 && tap.fail_of.exists(frame.seq);
    endfunction

    function logic [31:0] bitmap(pbr_tb_frame frame);
      if (!responded(frame)) begin
        env.control_error($sformatf("%s: no response seen for %s", name, frame.describe()));
        return 'x;
      end
      return tap.fail_of[frame.seq];
    endfunction

    function bit approved(pbr_tb_frame frame);
      return responded(frame) && tap.fail_of[frame.seq] === 32'h0;
    endfunction

    // Bitmap, and with audit the credit and kill levels and the firm of the
    // op (a firm below 0 is not compared)
    function bit expect_outcome(pbr_tb_frame frame, logic [31:0] expected, hier_map_t credit,
                                hier_map_t kill, string what, int firm = -1);
      logic [31:0] seen = bitmap(frame);
      expectations++;
      if (seen !== expected) begin
        env.control_error($sformatf("%s: %s: bitmap %08h, expected %08h (%s)", name, what, seen,
                                    expected, frame.describe()));
        return 0;
      end
      if (!AUDIT_EN) return 1;
      if (!tap.credit_of.exists(frame.seq)) begin
        env.control_error($sformatf("%s: %s: no audit record for seq %0d", name, what, frame.seq));
        return 0;
      end
      if (tap.credit_of[frame.seq] !== credit || tap.kill_of[frame.seq] !== kill ||
          (firm >= 0 && tap.firm_of[frame.seq] !== 32'(firm))) begin
        env.control_error($sformatf(
                          "%s: %s: credit levels %03b kill levels %03b firm %0d, expected %03b %03b %0d",
                          name, what, tap.credit_of[frame.seq], tap.kill_of[frame.seq],
                          tap.firm_of[frame.seq], credit, kill, firm));
        return 0;
      end
      return 1;
    endfunction

    // A new order of QUANTITY at the reference price, judged by the own
    // tally, which it then joins when approved
    function void expect_credit(pbr_tb_frame frame, string what);
      wide_t cost = wide_t'(frame.quantity()) * wide_t'(frame.price());
      hier_map_t levels = credit_levels(frame.account(), frame.trader(), cost);
      void'(expect_outcome(frame, (levels != 0) ? CREDIT_BIT : 32'h0, levels, 3'b000, what,
                           int'(firm_of(frame.account()))));
      if (levels == 0 && approved(frame)) took(frame);
    endfunction

    static function wide_t cost_of(pbr_tb_frame frame);
      return wide_t'(frame.quantity()) * wide_t'(frame.price());
    endfunction

    static function longint key_of_frame(pbr_tb_frame frame);
      return pbr_tb_model::order_key(frame.port, frame.client_order_id());
    endfunction

    // An approved new order joins the own tally at its account's firm
    function void took(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      kept_firm[key] = firm_of(frame.account());
      reserve_of[key] = cost_of(frame);
      add_cost(frame.account(), frame.trader(), kept_firm[key], cost_of(frame));
    endfunction

    // An approved replace of a live order adds its growth
    function void grew(pbr_tb_frame frame, wide_t growth);
      longint key = key_of_frame(frame);
      reserve_of[key] += growth;
      touched[key] = 1;
      add_cost(frame.account(), frame.trader(), kept_firm[key], growth);
    endfunction

    function int unsigned kept_firm_of(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      return kept_firm.exists(key) ? kept_firm[key] : firm_of(frame.account());
    endfunction

    // Fill of part of an approved new order that no replace has grown
    task partial_fill(pbr_tb_frame frame, longint quantity);
      longint key = key_of_frame(frame);
      wide_t amount = wide_t'(quantity) * wide_t'(frame.price());
      env.send_report(REPORT_FILL, frame.port, frame.client_order_id(), 32'(quantity));
      add_cost(frame.account(), frame.trader(), kept_firm_of(frame), amount, 1);
      reserve_of[key] -= amount;
      touched[key] = 1;
    endtask

    // Cancel confirm of an approved new order, taken off the own tally
    task retire(pbr_tb_frame frame);
      longint key;
      if (frame == null || frame.message_type() != MSG_NEW || !approved(frame)) return;
      key = key_of_frame(frame);
      if (!live.exists(key) || live[key] != frame) return;
      env.send_report(REPORT_CANCEL_CONFIRM, frame.port, frame.client_order_id());
      add_cost(frame.account(), frame.trader(), kept_firm_of(frame), reserve_of[key], 1);
      live.delete(key);
      kept_firm.delete(key);
      reserve_of.delete(key);
      touched.delete(key);
    endtask

    // An approved order that stays live through the test, out of reach of
    // retire_all
    function void keep(pbr_tb_frame frame);
      if (!approved(frame))
        env.control_error($sformatf("%s: resting order rejected: %s", name, frame.describe()));
      live.delete(key_of_frame(frame));
    endfunction

    task retire_all();
      pbr_tb_frame frames[$];
      foreach (live[key]) frames.push_back(live[key]);
      foreach (frames[i]) retire(frames[i]);
      env.wait_quiet(24);
    endtask

    task send_check(pbr_tb_frame frame, logic [31:0] expected, hier_map_t credit, hier_map_t kill,
                    string what);
      send_wait(frame);
      void'(expect_outcome(frame, expected, credit, kill, what));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Base of the commit races: a stream of orders on every port against one
  // COMMIT write at a given delay
  // ---------------------------------------------------------------------------
  class pbr_tb_hier_commit_race extends pbr_tb_hier_race_test;
    localparam int OFFSET_FIRST = -4;
    localparam int OFFSET_LAST = 25;
    int unsigned offsets[int];
    int unsigned exact_old;
    int unsigned exact_new;
    int unsigned either;

    // Outcomes of the entry before and after the write
    logic [31:0] old_bits;
    logic [31:0] new_bits;
    hier_map_t   old_levels;
    hier_map_t   new_levels;
    hier_map_t   old_kills;
    hier_map_t   new_kills;
    int          old_firm;
    int          new_firm;

    // The race of the last trial
    longint      commit_start;
    longint      response;
    longint      first_seq;

    // Delays of the COMMIT write into the stream: every cycle of an 8-beat
    // frame, and three late enough that orders are answered before it
    int unsigned delays[$];

    function new(pbr_tb_env env, string name);
      super.new(env, name);
      for (int unsigned d = 0; d < 16; d++) delays.push_back(d);
      delays.push_back(24);
      delays.push_back(32);
      delays.push_back(40);
    endfunction

    // Frames per port, enough to cover the offsets on either side of the
    // write response at any delay
    function int unsigned per_port();
      return (N_PORTS > 8) ? 6 : 9;
    endfunction

    // Commits one entry at the given delay into the stream
    task race(int unsigned table_id, int unsigned index, logic [511:0] data, int unsigned words,
              int unsigned delay, ref pbr_tb_frame frames[$]);
      pbr_tb_change change = new();
      env.write_shadow(data, words);
      change.table_id = table_id;
      change.index = index;
      change.data = data;
      change.expect_audit = AUDIT_EN;
      change.audit_kind = AUD_LIMIT_WRITE;
      change.audit_sub_kind = 8'(table_id);
      env.snapshot_shadow(change);
      stream(change, REG_COMMIT, {index[23:0], 4'h0, 4'(table_id)}, table_id, index, delay,
             frames);
    endtask

    // A FIRM_KILL or TRADER_KILL write in place of the COMMIT
    task race_kill(int unsigned level, int unsigned index, bit value, int unsigned delay,
                   ref pbr_tb_frame frames[$]);
      pbr_tb_change change = new();
      logic [7:0] scope = (level == HIER_FIRM) ? AUDIT_SCOPE_FIRM : AUDIT_SCOPE_TRADER;
      logic [31:0] word = {value, 31'(index)};
      change.table_id = (level == HIER_FIRM) ? TABLE_FIRM_KILL : TABLE_TRADER_KILL;
      change.index = index;
      change.data = 512'(value);
      change.expect_audit = AUDIT_EN;
      change.audit_kind = AUD_KILL;
      change.audit_sub_kind = scope;
      change.audit_value = 64'(word);
      stream(change, (level == HIER_FIRM) ? REG_FIRM_KILL : REG_TRADER_KILL, word,
             pbr_tb_hier_race_tap::KILL_KEY + 32'(scope), index, delay, frames);
    endtask

    // Sends the frames and makes the write at the given delay. The first
    // frame of port p waits p cycles, so the first beats of eight ports
    // cover every cycle.
    task stream(pbr_tb_change change, logic [15:0] addr, logic [31:0] value,
                int unsigned record_table, int unsigned index, int unsigned delay,
                ref pbr_tb_frame frames[$]);
      int unsigned records_before = tap.writes_of(record_table, index);
      foreach (frames[i]) if (i < N_PORTS) frames[i].idle_before = 1 + i % 8;
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      fork
        begin
          env.cycles(delay);
          change.issue_cycle = env.sys.cycle;
          commit_start = env.sys.cycle;
          env.model.add_change(change);
          env.write(addr, value);
          change.response_cycle = env.axil.last_resp_cycle;
          response = env.axil.last_resp_cycle;
        end
        foreach (frames[i]) send(frames[i]);
      join
      env.wait_quiet(30);
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      first_seq = -1;
      if (AUDIT_EN) begin
        if (tap.writes_of(record_table, index) != records_before + 1)
          env.control_error($sformatf("%s: %0d records for table %0h index %0d, expected one",
                                      name, tap.writes_of(record_table, index) - records_before,
                                      record_table, index));
        else first_seq = tap.last_write(record_table, index);
      end
    endtask

    // With audit each order is judged exactly by the record's sequence
    // number. Without, an order 16 cycles late sees the new entry, one
    // answered before the write began sees the old one, and any other may
    // see either.
    function void judge(pbr_tb_frame frame, string what);
      int offset;
      logic [31:0] seen;
      if (!responded(frame)) begin
        env.control_error($sformatf("%s: %s: no response for %s", name, what, frame.describe()));
        return;
      end
      offset = int'(frame.first_cycle - response);
      offsets[offset]++;
      seen = tap.fail_of[frame.seq];
      if (first_seq >= 0) begin
        bit sees = frame.seq >= first_seq;
        if (offset >= 16 && !sees)
          env.control_error($sformatf(
                            "%s: %s: seq %0d arrived %0d cycles after the write response, before the record's seq %0d",
                            name, what, frame.seq, offset, first_seq));
        if (tap.cycle_of[frame.seq] < commit_start && sees)
          env.control_error($sformatf(
                            "%s: %s: seq %0d answered before the COMMIT write, at or after the record's seq %0d",
                            name, what, frame.seq, first_seq));
        if (sees) begin
          void'(expect_outcome(frame, new_bits, new_levels, new_kills,
                               $sformatf("%s, new entry, offset %0d", what, offset), new_firm));
          exact_new++;
        end else begin
          void'(expect_outcome(frame, old_bits, old_levels, old_kills,
                               $sformatf("%s, old entry, offset %0d", what, offset), old_firm));
          exact_old++;
        end
      end else if (offset >= 16) begin
        void'(expect_outcome(frame, new_bits, new_levels, new_kills,
                             $sformatf("%s, offset %0d", what, offset), new_firm));
        exact_new++;
      end else if (tap.cycle_of[frame.seq] < commit_start) begin
        void'(expect_outcome(frame, old_bits, old_levels, old_kills,
                             $sformatf("%s, answered before the write", what), old_firm));
        exact_old++;
      end else begin
        expectations++;
        either++;
        if (seen !== old_bits && seen !== new_bits)
          env.control_error($sformatf("%s: %s, offset %0d: bitmap %08h, neither entry's %08h or %08h",
                                      name, what, offset, seen, old_bits, new_bits));
      end
    endfunction

    function void report_offsets();
      string line = $sformatf("%s: first-beat offsets from the write response:", name);
      foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
      $display("%s", line);
      $display("%s: %0d orders exact on the old entry, %0d on the new, %0d either", name,
               exact_old, exact_new, either);
      for (int o = OFFSET_FIRST; o <= OFFSET_LAST; o++)
        if (!offsets.exists(o))
          env.control_error($sformatf("%s: no order at offset %0d from the write response", name, o));
      if (exact_old == 0 || exact_new == 0)
        env.control_error($sformatf("%s: both sides of the boundary must be checked exactly", name));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // hier_limit_update: TRADER_RISK and FIRM_RISK commits in a stream of the
  // level's orders
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_limit_update extends pbr_tb_hier_commit_race;
    int unsigned trader;
    int unsigned other_trader;
    int unsigned firm;
    int unsigned other_firm;
    wide_t       resting_cost;

    function new(pbr_tb_env env);
      super.new(env, "hier_limit_update");
      trader = 5 % N_TRADERS;
      other_trader = 6 % N_TRADERS;
      firm = 1 % N_FIRMS;
      other_firm = 2 % N_FIRMS;
      min_decisions = 64 * N_PORTS * per_port();
      min_expectations = 64 * N_PORTS * per_port();
    endfunction

    // Trader trials use accounts 1 and 2 of two firms, firm trials accounts
    // 1 and 3 of one firm and two traders
    function pbr_tb_frame stream_order(int unsigned level, int unsigned port, int unsigned k);
      bit other = (port + k) % 2 != 0;
      if (level == HIER_TRADER) return level_order(port, other ? 2 : 1, trader);
      return level_order(port, other ? 3 : 1, other ? other_trader : trader);
    endfunction

    task trial(int unsigned level, bit raise, int unsigned delay);
      int unsigned index = (level == HIER_TRADER) ? trader : firm;
      int unsigned table_id = (level == HIER_TRADER) ? TABLE_TRADER_RISK : TABLE_FIRM_RISK;
      int unsigned count = N_PORTS * per_port();
      wide_t low = resting_cost + COST - 1;
      wide_t high = resting_cost + wide_t'(count) * COST;
      hier_map_t at_level = (level == HIER_TRADER) ? AT_TRADER : AT_FIRM;
      logic [511:0] data = '0;
      pbr_tb_frame frames[$];
      string what = $sformatf("%s limit %s, delay %0d", level_name(level),
                              raise ? "raised" : "lowered", delay);

      if (own_limit(HIER_FIRM, firm) != OPEN) level_limit(HIER_FIRM, firm, OPEN);
      if (own_limit(HIER_TRADER, trader) != OPEN) level_limit(HIER_TRADER, trader, OPEN);
      level_limit(level, index, raise ? low : high);
      env.wait_quiet(24);
      old_bits = raise ? CREDIT_BIT : 32'h0;
      new_bits = raise ? 32'h0 : CREDIT_BIT;
      old_levels = raise ? at_level : 3'b000;
      new_levels = raise ? 3'b000 : at_level;
      old_kills = 3'b000;
      new_kills = 3'b000;
      old_firm = -1;
      new_firm = -1;

      for (int unsigned k = 0; k < per_port(); k++)
        foreach (env.ports[p]) frames.push_back(stream_order(level, p, k));
      data[0+:96] = raise ? high[95:0] : low[95:0];
      race(table_id, index, data, 3, delay, frames);
      limit_of[level_key(level, index)] = raise ? high : low;

      foreach (frames[i]) begin
        judge(frames[i], what);
        if (approved(frames[i])) took(frames[i]);
      end

      // The write leaves every reservation as the approvals made it
      read_level(HIER_TRADER, trader, $sformatf("%s, after the race", what));
      read_level(HIER_FIRM, firm, $sformatf("%s, after the race", what));
      read_level(HIER_ACCOUNT, 1, $sformatf("%s, after the race", what));
      retire_all();
      read_level(level, index, $sformatf("%s, after the release", what));
    endtask

    task set_kill(int unsigned level, bit value);
      if (level == HIER_FIRM) env.set_firm_kill(firm, value);
      else env.set_trader_kill(trader, value);
    endtask

    // FIRM_KILL and TRADER_KILL fall under the same rule as the limits
    task kill_trial(int unsigned level, bit value, int unsigned delay);
      int unsigned index = (level == HIER_TRADER) ? trader : firm;
      hier_map_t at_level = (level == HIER_TRADER) ? AT_TRADER : AT_FIRM;
      pbr_tb_frame frames[$];
      string what = $sformatf("%s kill %s, delay %0d", level_name(level), value ? "set" :
                              "cleared", delay);

      if (own_limit(HIER_FIRM, firm) != OPEN) level_limit(HIER_FIRM, firm, OPEN);
      if (own_limit(HIER_TRADER, trader) != OPEN) level_limit(HIER_TRADER, trader, OPEN);
      set_kill(level, !value);
      env.wait_quiet(24);
      old_bits = value ? 32'h0 : KILL_BIT;
      new_bits = value ? KILL_BIT : 32'h0;
      old_levels = 3'b000;
      new_levels = 3'b000;
      old_kills = value ? 3'b000 : at_level;
      new_kills = value ? at_level : 3'b000;
      old_firm = -1;
      new_firm = -1;

      for (int unsigned k = 0; k < per_port(); k++)
        foreach (env.ports[p]) frames.push_back(stream_order(level, p, k));
      race_kill(level, index, value, delay, frames);
      foreach (frames[i]) begin
        judge(frames[i], what);
        if (approved(frames[i])) took(frames[i]);
      end
      read_level(level, index, $sformatf("%s, after the race", what));
      retire_all();
    endtask

    task scenario();
      pbr_tb_frame resting;
      env.set_firm_risk(0, OPEN);
      env.set_trader_risk(0, OPEN);
      account_entry(1, OPEN, firm);
      account_entry(2, OPEN, other_firm);
      account_entry(3, OPEN, firm);
      account_entry(4, OPEN, firm);
      level_limit(HIER_FIRM, firm, OPEN);
      level_limit(HIER_FIRM, other_firm, OPEN);
      level_limit(HIER_TRADER, trader, OPEN);
      level_limit(HIER_TRADER, other_trader, OPEN);
      env.wait_quiet(24);

      // A resting order of the trader and the firm, so neither starts at 0
      resting = level_order(0, 4, trader, 3 * QUANTITY);
      resting_cost = 3 * COST;
      send_wait(resting);
      expect_credit(resting, "resting order");
      keep(resting);

      foreach (delays[d])
        for (int unsigned level = HIER_FIRM; level <= HIER_TRADER; level++) begin
          trial(level, 0, delays[d]);
          trial(level, 1, delays[d]);
          kill_trial(level, 1, delays[d]);
          kill_trial(level, 0, delays[d]);
        end
      report_offsets();
      read_level(HIER_TRADER, trader, "end of test");
      read_level(HIER_FIRM, firm, "end of test");
      read_level(HIER_ACCOUNT, 4, "end of test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_account_risk_update: one ACCOUNT_RISK commit moves the account to
  // another firm and changes its credit limit
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_account_risk_update extends pbr_tb_hier_commit_race;
    int unsigned account;
    int unsigned filler;
    int unsigned trader;
    int unsigned room_firm;
    int unsigned full_firm;
    bit          moves;
    wide_t       full_reserved;
    int unsigned mixed_approvals;

    function new(pbr_tb_env env);
      super.new(env, "hier_account_risk_update");
      account = 6;
      filler = 5;
      trader = 9 % N_TRADERS;
      room_firm = 1 % N_FIRMS;
      full_firm = 2 % N_FIRMS;
      moves = N_FIRMS > 1;
      min_decisions = 16 * N_PORTS * per_port();
      min_expectations = 16 * N_PORTS * per_port();
    endfunction

    // Setting s of the account: 0 has room at its firm and a credit limit
    // below the cost, 1 a full firm and an open credit limit. With one firm
    // the account cannot move, so setting 1 keeps firm 0 and approves.
    function logic [511:0] setting(bit s);
      logic [511:0] data = '0;
      wide_t credit = s ? OPEN : COST - 1;
      data[0+:96] = credit[95:0];
      data[128+:64] = 64'd1 << 40;
      data[192+:64] = 64'd1 << 40;
      data[32*ACCOUNT_FIRM_WORD+:16] = 16'(s ? full_firm : room_firm);
      return data;
    endfunction

    function void outcome_of(bit s, output logic [31:0] bits, output hier_map_t levels,
                             output int firm);
      firm = int'(s ? full_firm : room_firm);
      if (!s) begin
        bits = CREDIT_BIT;
        levels = AT_ACCOUNT;
      end else if (moves) begin
        bits = CREDIT_BIT;
        levels = AT_FIRM;
      end else begin
        bits = 32'h0;
        levels = 3'b000;
      end
    endfunction

    task set_entry(logic [511:0] data);
      wide_t credit = wide_t'(data[0+:96]);
      account_entry(account, credit, 32'(data[32*ACCOUNT_FIRM_WORD+:16]));
    endtask

    task trial(bit to_full, int unsigned delay);
      logic [511:0] data = setting(to_full);
      pbr_tb_frame frames[$];
      string what = $sformatf("account %s, delay %0d", to_full ? "to the full firm" :
                              "back to room", delay);
      set_entry(setting(!to_full));
      env.wait_quiet(24);
      outcome_of(!to_full, old_bits, old_levels, old_firm);
      outcome_of(to_full, new_bits, new_levels, new_firm);
      old_kills = 3'b000;
      new_kills = 3'b000;
      for (int unsigned k = 0; k < per_port(); k++)
        foreach (env.ports[p]) frames.push_back(level_order(p, account, trader));
      race(TABLE_ACCOUNT_RISK, account, data, ACCOUNT_FIRM_WORD + 1, delay, frames);
      firm_of_account[account] = 32'(data[32*ACCOUNT_FIRM_WORD+:16]);
      limit_of[level_key(HIER_ACCOUNT, account)] = wide_t'(data[0+:96]);

      // Both settings reject when the account moves, so an approval saw the
      // room of the old firm with the new credit limit
      foreach (frames[i]) begin
        if (moves && approved(frames[i])) begin
          mixed_approvals++;
          env.control_error($sformatf("%s: %s: seq %0d approved on the old firm with the new limit",
                                      name, what, frames[i].seq));
        end
        judge(frames[i], what);
      end
      retire_all();
      read_level(HIER_ACCOUNT, account, what, 0);
      read_level(HIER_FIRM, full_firm, what, 0);
      read_level(HIER_FIRM, room_firm, what, 0);
    endtask

    // The mixed settings decide differently from both pure ones, so the race
    // would show them
    task mixed_probe();
      pbr_tb_frame frame;
      logic [511:0] data = setting(0);
      data[0+:96] = OPEN[95:0];
      set_entry(data);
      env.wait_quiet(24);
      frame = level_order(0, account, trader);
      send_check(frame, 32'h0, 3'b000, 3'b000, "old firm with the new limit");
      retire(frame);
      env.wait_quiet(24);
      data = setting(1);
      data[0+:96] = 96'(COST - 1);
      set_entry(data);
      env.wait_quiet(24);
      send_check(level_order(0, account, trader), CREDIT_BIT, AT_ACCOUNT | AT_FIRM, 3'b000,
                 "new firm with the old limit");
    endtask

    // An entry naming a firm past N_FIRMS is refused whole, with no record
    task refused_probe();
      pbr_tb_frame frame;
      int unsigned records_before = tap.writes_of(TABLE_ACCOUNT_RISK, account);
      set_entry(setting(0));
      env.wait_quiet(24);
      env.refused_account_risk(account, N_FIRMS);
      env.refused_account_risk(account, 32'hFFFF);
      env.wait_quiet(40);
      frame = level_order(0, account, trader);
      send_check(frame, CREDIT_BIT, AT_ACCOUNT, 3'b000, "after two refused entries");
      if (AUDIT_EN && tap.writes_of(TABLE_ACCOUNT_RISK, account) != records_before + 1)
        env.control_error($sformatf("%s: %0d limit-write records around the refused entries, expected one",
                                    name, tap.writes_of(TABLE_ACCOUNT_RISK, account) - records_before));
    endtask

    task scenario();
      pbr_tb_frame resting;
      env.set_firm_risk(0, OPEN);
      env.set_trader_risk(0, OPEN);
      level_limit(HIER_TRADER, trader, OPEN);
      level_limit(HIER_FIRM, room_firm, OPEN);
      level_limit(HIER_FIRM, full_firm, OPEN);
      account_entry(filler, OPEN, full_firm);
      env.wait_quiet(24);

      // The full firm holds one order of another account and has no room for
      // one more
      resting = level_order(0, filler, trader, 3 * QUANTITY);
      send_wait(resting);
      expect_credit(resting, "order of the full firm");
      keep(resting);
      full_reserved = 3 * COST;
      if (moves) level_limit(HIER_FIRM, full_firm, full_reserved + COST - 1);
      env.wait_quiet(24);
      if (moves) mixed_probe();
      refused_probe();

      foreach (delays[d]) begin
        trial(1, delays[d]);
        trial(0, delays[d]);
      end
      report_offsets();
      $display("%s: %0d orders approved on a mixed entry", name, mixed_approvals);
      read_level(HIER_FIRM, full_firm, "end of test", 0);
      read_level(HIER_TRADER, trader, "end of test", 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_distance: two orders of one trader and one firm from two accounts at
  // every issue distance, with the limit between them
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_distance extends pbr_tb_hier_race_test;
    localparam int unsigned VARIANTS = 8;
    localparam int unsigned MAX_GAP = 10;
    int unsigned trader;
    int unsigned firm;
    int unsigned older_port;
    int unsigned younger_port;
    int unsigned distances[longint];

    function new(pbr_tb_env env);
      super.new(env, "hier_distance");
      trader = 7 % N_TRADERS;
      firm = 3 % N_FIRMS;
      older_port = 0;
      younger_port = (N_PORTS > 1) ? 1 : 0;
      min_decisions = 2 * VARIANTS * (MAX_GAP + 1);
      min_expectations = 2 * VARIANTS * (MAX_GAP + 1);
    endfunction

    // Variant v sets the limits for an older order of cost c1 and a younger
    // one of cost c2, and names the levels the younger one must fail on. In
    // variants 6 and 7 the older op is a replace that grows a resting order
    // by c1.
    task limits(int unsigned variant, wide_t c1, wide_t c2, output hier_map_t younger_fails,
                output bit older_fails, output string what);
      wide_t trader_base = tally_of(HIER_TRADER, trader);
      wide_t firm_base = tally_of(HIER_FIRM, firm);
      wide_t trader_limit = OPEN;
      wide_t firm_limit = OPEN;
      older_fails = 0;
      younger_fails = 3'b000;
      case (variant)
        0, 6: begin
          trader_limit = trader_base + c1 + c2 - 1;
          younger_fails = AT_TRADER;
          what = "trader full after the older order";
        end
        1: begin
          trader_limit = trader_base + c1 + c2;
          what = "trader exactly at its limit";
        end
        2: begin
          firm_limit = firm_base + c1 + c2 - 1;
          younger_fails = AT_FIRM;
          what = "firm full after the older order";
        end
        3, 7: begin
          firm_limit = firm_base + c1 + c2;
          what = "firm exactly at its limit";
        end
        4: begin
          trader_limit = trader_base + c1 + c2 - 1;
          firm_limit = firm_base + c1 + c2 - 1;
          younger_fails = AT_TRADER | AT_FIRM;
          what = "both full after the older order";
        end
        default: begin
          trader_limit = trader_base + c2;
          firm_limit = firm_base + c2;
          older_fails = 1;
          what = "older order rejected by its account";
        end
      endcase
      if (variant >= 6) what = {what, ", older op a growing replace"};
      level_limit(HIER_TRADER, trader, trader_limit);
      level_limit(HIER_FIRM, firm, firm_limit);
      env.wait_quiet(24);
    endtask

    task trial(int unsigned variant, int unsigned gap);
      pbr_tb_frame older, younger, first, second;
      wide_t c1 = 2 * COST;
      wide_t c2 = 3 * COST;
      hier_map_t younger_fails;
      bit older_fails;
      string what;
      longint distance;
      pbr_tb_frame resting = null;

      // The replaced order rests under open limits first
      if (variant >= 6) begin
        level_limit(HIER_TRADER, trader, OPEN);
        level_limit(HIER_FIRM, firm, OPEN);
        env.wait_quiet(24);
        resting = level_order(older_port, 1, trader);
        send_wait(resting);
        expect_credit(resting, $sformatf("order to be replaced, gap %0d", gap));
      end
      limits(variant, c1, c2, younger_fails, older_fails, what);
      if (resting != null) older = follow_up(resting, MSG_REPLACE, 3 * QUANTITY, REFERENCE_PRICE);
      else older = level_order(older_port, older_fails ? 4 : 1, trader, 2 * QUANTITY);
      younger = level_order(younger_port, 2, trader, 3 * QUANTITY);

      // Both frames queued in one cycle, so their last beats arrive gap
      // cycles apart on two ports. On one port the younger frame follows
      // the older one after gap idle cycles.
      older.idle_before = 1;
      younger.idle_before = (N_PORTS > 1) ? 1 + gap : gap;
      send(older);
      send(younger);
      env.wait_quiet(24);
      if (!responded(older) || !responded(younger)) begin
        env.control_error($sformatf("%s: %s, gap %0d: not decided", name, what, gap));
        return;
      end

      // The arbiter may put the younger frame first in one cycle
      first = (older.seq < younger.seq) ? older : younger;
      second = (older.seq < younger.seq) ? younger : older;
      distance = tap.distance(first.seq, second.seq);
      if (distance > 0) distances[distance]++;
      if (first == older) begin
        void'(expect_outcome(older, older_fails ? CREDIT_BIT : 32'h0,
                             older_fails ? AT_ACCOUNT : 3'b000, 3'b000,
                             $sformatf("%s, gap %0d, older", what, gap), int'(firm)));
        if (!older_fails && approved(older)) begin
          if (resting != null) grew(resting, c1);
          else took(older);
        end
        void'(expect_outcome(younger, (younger_fails != 0) ? CREDIT_BIT : 32'h0, younger_fails,
                             3'b000, $sformatf("%s, distance %0d, younger", what, distance),
                             int'(firm)));
        if (younger_fails == 0 && approved(younger)) took(younger);
      end else begin
        expect_credit(younger, $sformatf("%s, gap %0d, younger decided first", what, gap));
        if (resting == null) begin
          expect_credit(older, $sformatf("%s, gap %0d, older decided second", what, gap));
        end else begin
          hier_map_t levels = credit_levels(1, trader, c1);
          void'(expect_outcome(older, (levels != 0) ? CREDIT_BIT : 32'h0, levels, 3'b000,
                               $sformatf("%s, gap %0d, replace decided second", what, gap),
                               int'(firm)));
          if (levels == 0 && approved(older)) grew(resting, c1);
        end
      end
    endtask

    // Orders on every port in one cycle with room for half of them: the
    // first half in sequence order passes and the rest fails
    task chain(int unsigned level);
      pbr_tb_frame frames[$];
      int unsigned room = N_PORTS / 2;
      int unsigned index = (level == HIER_TRADER) ? trader : firm;
      level_limit(HIER_TRADER, trader, OPEN);
      level_limit(HIER_FIRM, firm, OPEN);
      level_limit(level, index, tally_of(level, index) + wide_t'(room) * COST);
      env.wait_quiet(24);
      foreach (env.ports[p]) begin
        frames.push_back(level_order(p, 1 + p % 2, trader));
        frames[$].idle_before = 1;
        send(frames[$]);
      end
      env.wait_quiet(24);
      frames.sort() with (item.seq);
      foreach (frames[i])
        expect_credit(frames[i], $sformatf("%s chain of %0d, place %0d", level_name(level),
                                           N_PORTS, i));
      for (int i = 1; i < frames.size(); i++) begin
        longint distance = tap.distance(frames[i-1].seq, frames[i].seq);
        if (distance > 0) distances[distance]++;
      end
    endtask

    // Releases by a partial fill and a cancel confirm, then every level read
    task release_some(int unsigned gap);
      pbr_tb_frame unfilled[$];
      foreach (live[key])
        if (approved(live[key]) && !touched.exists(key)) unfilled.push_back(live[key]);
      if (unfilled.size() >= 2) begin
        partial_fill(unfilled[0], 5);
        retire(unfilled[1]);
      end
      env.wait_quiet(24);
      read_level(HIER_TRADER, trader, $sformatf("gap %0d", gap));
      read_level(HIER_FIRM, firm, $sformatf("gap %0d", gap));
      read_level(HIER_ACCOUNT, 1, $sformatf("gap %0d", gap));
      read_level(HIER_ACCOUNT, 2, $sformatf("gap %0d", gap));
    endtask

    task scenario();
      env.set_firm_risk(0, OPEN);
      env.set_trader_risk(0, OPEN);
      account_entry(1, OPEN, firm);
      account_entry(2, OPEN, firm);
      account_entry(4, 2 * COST - 1, firm);
      env.wait_quiet(24);
      for (int unsigned gap = 0; gap <= MAX_GAP; gap++) begin
        for (int unsigned variant = 0; variant < VARIANTS; variant++) trial(variant, gap);
        release_some(gap);
      end
      if (N_PORTS > 2) begin
        chain(HIER_TRADER);
        chain(HIER_FIRM);
        release_some(MAX_GAP + 1);
      end
      begin
        string line = $sformatf("%s: issue distances seen:", name);
        foreach (distances[d]) line = {line, $sformatf(" %0d", d)};
        $display("%s", line);
      end
      if (N_PORTS > 1) begin
        for (longint d = 1; d <= 8; d++)
          if (!distances.exists(d))
            env.control_error($sformatf("%s: no pair of orders %0d cycles apart", name, d));
      end else if (!distances.exists(8)) begin
        env.control_error($sformatf("%s: no pair of orders 8 cycles apart", name));
      end
      retire_all();
      read_level(HIER_TRADER, trader, "after every release");
      read_level(HIER_FIRM, firm, "after every release");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_saturation: trader and firm reserved notional at the top of the field
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_saturation extends pbr_tb_hier_race_test;
    localparam int unsigned SYMBOL = 3;
    longint top_price;
    longint top_qty;
    wide_t  top_cost;
    wide_t  field_max;
    wide_t  all_ones;
    pbr_tb_frame held[$];

    function new(pbr_tb_env env);
      super.new(env, "hier_saturation");
      top_price = (PRICE_W >= 64) ? 64'h7FFF_FFFF_FFFF_FFFF : (longint'(1) << (PRICE_W - 1)) - 1;
      top_qty = (longint'(1) << QTY_W) - 1;
      top_cost = wide_t'(top_price) * wide_t'(top_qty);
      field_max = (wide_t'(1) << NOTIONAL_W) - 1;
      all_ones = '1;
      min_decisions = 20;
      min_expectations = 30;
    endfunction

    task probe(int unsigned account, int unsigned trader, longint price, longint quantity,
               string what);
      pbr_tb_frame frame = level_order(0, account, trader, quantity, price, SYMBOL);
      wide_t cost = wide_t'(price) * wide_t'(quantity);
      hier_map_t levels = credit_levels(account, trader, cost);
      send_wait(frame);
      void'(expect_outcome(frame, (levels != 0) ? CREDIT_BIT : 32'h0, levels, 3'b000, what,
                           int'(firm_of(account))));
      if (levels == 0 && approved(frame)) begin
        took(frame);
        held.push_back(frame);
      end
    endtask

    task release_held();
      foreach (held[k]) retire(held[k]);
      held.delete();
      env.wait_quiet(24);
    endtask

    // Three top orders of one level from three accounts: the third passes
    // no limit, because two fill the field. Then the headroom left by two
    // is taken exactly.
    task fill_level(int unsigned level, int unsigned index, int unsigned first_account);
      int unsigned accounts[6];
      int unsigned traders[6];
      wide_t headroom;
      longint fit;
      string where = $sformatf("%s %0d", level_name(level), index);
      foreach (accounts[k]) begin
        accounts[k] = first_account + k;
        traders[k] = (level == HIER_TRADER) ? index : (20 + k) % N_TRADERS;
      end
      probe(accounts[0], traders[0], top_price, top_qty, {where, ", first top order"});
      probe(accounts[1], traders[1], top_price, top_qty, {where, ", second top order"});
      probe(accounts[2], traders[2], top_price, top_qty, {where, ", third top order"});
      probe(accounts[3], traders[3], 1, 1, {where, ", one unit on two top orders"});

      // Largest multiple of the top price that still fits
      headroom = field_max - tally_of(level, index);
      fit = longint'(headroom / wide_t'(top_price));
      if (fit > top_qty) fit = top_qty;
      if (fit > 0) begin
        probe(accounts[4], traders[4], top_price, fit + 1, {where, ", one top price past the field"});
        probe(accounts[4], traders[4], top_price, fit, {where, ", the rest of the field"});
      end
      probe(accounts[5], traders[5], 1, 1, {where, ", one unit on a full field"});
      read_level(level, index, {where, ", full"});
      read_level(HIER_ACCOUNT, accounts[0], {where, ", full"});

      // A fill of all but one unit, and the top order confirmed cancelled
      partial_fill(held[0], top_qty - 1);
      env.wait_quiet(24);
      read_level(level, index, {where, ", after a fill of all but one unit"});
      probe(accounts[5], traders[5], top_price, top_qty, {where, ", top order after the fill"});
      probe(accounts[5], traders[5], 1, 1, {where, ", one unit after the fill"});
      read_level(level, index, {where, ", full again"});
      release_held();
      read_level(level, index, {where, ", released"});
    endtask

    task scenario();
      int unsigned trader = 11 % N_TRADERS;
      int unsigned firm = 1 % N_FIRMS;
      env.set_firm_risk(0, OPEN);
      env.set_trader_risk(0, OPEN);
      env.send_reference(SYMBOL, 10000, top_price);
      env.set_tick_class(0, 1);
      for (int unsigned a = 0; a < 6; a++) begin
        env.set_account_order(8 + a, wide_t'(top_qty), all_ones);
        account_entry(8 + a, all_ones, a % N_FIRMS);
        level_limit(HIER_FIRM, a % N_FIRMS, all_ones);
        level_limit(HIER_TRADER, (20 + a) % N_TRADERS, all_ones);
      end
      level_limit(HIER_TRADER, trader, all_ones);
      env.wait_quiet(40);
      fill_level(HIER_TRADER, trader, 8);

      // The same accounts in one firm, each with its own trader
      for (int unsigned a = 0; a < 6; a++) account_entry(8 + a, all_ones, firm);
      env.wait_quiet(24);
      fill_level(HIER_FIRM, firm, 8);

      // A limit wider than the field saturates, so it takes a top order only
      // up to the field
      if (NOTIONAL_W < 96) begin
        level_limit(HIER_TRADER, trader, (wide_t'(1) << NOTIONAL_W) + 3);
        level_limit(HIER_FIRM, firm, (wide_t'(1) << 95) | 1);
        env.wait_quiet(24);
        probe(8, trader, top_price, top_qty, "wide limits, first top order");
        probe(9, trader, top_price, top_qty, "wide limits, second top order");
        probe(10, trader, top_price, top_qty, "wide limits, third top order");
        release_held();
      end

      // A limit of exactly two top orders
      level_limit(HIER_TRADER, trader, 2 * top_cost);
      level_limit(HIER_FIRM, firm, all_ones);
      env.wait_quiet(24);
      probe(8, trader, top_price, top_qty, "limit of two top orders, first");
      probe(9, trader, top_price, top_qty, "limit of two top orders, second");
      probe(10, trader, 1, 1, "limit of two top orders, one unit more");
      release_held();
      read_level(HIER_TRADER, trader, "end of test");
      read_level(HIER_FIRM, firm, "end of test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_reset: reset with orders of several firms and traders live
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_reset extends pbr_tb_hier_race_test;
    int unsigned firms_used;
    int unsigned killed_trader;
    int unsigned killed_firm;

    function new(pbr_tb_env env);
      super.new(env, "hier_reset");
      firms_used = (N_FIRMS < 4) ? N_FIRMS : 4;
      killed_trader = 5;
      killed_firm = N_FIRMS - 1;
      min_decisions = 60;
      min_expectations = 60;
    endfunction

    function int unsigned trader_of(int unsigned k);
      return (3 + k) % 6;
    endfunction

    task levels_before();
      for (int unsigned f = 0; f < firms_used; f++) level_limit(HIER_FIRM, f, OPEN);
      for (int unsigned t = 0; t < 6; t++) level_limit(HIER_TRADER, t, OPEN);
      for (int unsigned a = 1; a < 7; a++) account_entry(a, OPEN, a % firms_used);
      env.wait_quiet(24);
    endtask

    // Orders of accounts 1 to 6, traders 0 to 5, on every port
    task traffic(int unsigned cycles, int unsigned start);
      int unsigned k = start;
      repeat (cycles) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 2) begin
            send(level_order(p, 1 + k % 6, trader_of(k)));
            k++;
          end
        env.cycles(1);
      end
    endtask

    // Reset in mid-traffic, with an order on every port and a firm read
    // waiting for the first cycle after it. The shadow words read 0 after
    // reset, so the read names firm 0.
    task restart(int unsigned hold, ref pbr_tb_frame first[$], ref pbr_tb_control read);
      env.in_reset = 1;
      env.sys.rst_n <= 1'b0;
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.report_driver.abort = 1;
      env.report_driver.flush();
      env.cycles(hold);
      env.scoreboard.reset();
      tap.clear();
      live.delete();
      next_client_order_id.delete();
      tally.delete();
      limit_of.delete();
      firm_of_account.delete();
      env.cycles(2);
      foreach (env.ports[p]) begin
        first.push_back(level_order(p, 2, 3));
        send(first[$]);
      end
      read = new();
      read.kind = CTL_OP_READ_FIRM;
      read.account = 0;
      env.sys.rst_n <= 1'b1;
      env.in_reset = 0;
      env.control_launch(read);
      env.wait_init();
      env.control_finish(read);
    endtask

    // Every level as reset left it: no reservation, every limit 0, no kill
    // and every account in firm 0
    task probe_reset(int unsigned round);
      pbr_tb_frame frame;
      logic [31:0] no_entry = CREDIT_BIT | (PAIR_LIMIT_EN ? 32'h1 << CHK_LONG_LIMIT : 32'h0);
      string where = $sformatf("after reset %0d", round);
      for (int unsigned f = 0; f < firms_used; f++) read_level(HIER_FIRM, f, where);
      read_level(HIER_FIRM, killed_firm, where);
      for (int unsigned t = 0; t < 6; t++) read_level(HIER_TRADER, t, where);
      for (int unsigned a = 1; a < 7; a++) read_level(HIER_ACCOUNT, a, where);

      // Symbols and order limits, and no risk entry yet
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.insert_symbol(key_of(0), 0);
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.quote_all_symbols();
      for (int unsigned a = 1; a < 7; a++) env.set_account_order(a, 100_000, OPEN);
      env.wait_quiet(40);

      // Account 2 has no risk entry yet, so its long limit of 0 fails too
      frame = level_order(0, 2, 3);
      send_check(frame, no_entry, AT_ACCOUNT | AT_FIRM | AT_TRADER, 3'b000,
                 {where, ", no limit written"});
      level_limit(HIER_FIRM, 0, OPEN);
      env.wait_quiet(24);
      send_check(level_order(0, 2, 3), no_entry, AT_ACCOUNT | AT_TRADER, 3'b000,
                 {where, ", firm 0 written"});
      level_limit(HIER_TRADER, 3, OPEN);
      env.wait_quiet(24);
      send_check(level_order(0, 2, 3), no_entry, AT_ACCOUNT, 3'b000,
                 {where, ", firm 0 and the trader written"});
      if (AUDIT_EN && tap.firm_of.exists(frame.seq) && tap.firm_of[frame.seq] !== 0)
        env.control_error($sformatf("%s: %s: account 2 still in firm %0d", name, where,
                                    tap.firm_of[frame.seq]));

      // The kills written before reset are gone
      level_limit(HIER_TRADER, killed_trader, OPEN);
      level_limit(HIER_FIRM, killed_firm, OPEN);
      account_entry(2, OPEN, 0);
      account_entry(3, OPEN, killed_firm);
      env.wait_quiet(24);
      frame = level_order(0, 2, killed_trader);
      send_check(frame, 32'h0, 3'b000, 3'b000, {where, ", trader killed before reset"});
      retire(frame);
      frame = level_order(0, 3, 3);
      send_check(frame, 32'h0, 3'b000, 3'b000, {where, ", firm killed before reset"});
      retire(frame);
      env.wait_quiet(24);
    endtask

    task scenario();
      env.level_defaults = 0;
      for (int unsigned round = 0; round < 3; round++) begin
        pbr_tb_frame first[$];
        pbr_tb_control read;
        levels_before();
        env.set_trader_kill(killed_trader, 1);
        env.set_firm_kill(killed_firm, 1);
        env.report_driver.gap_percent = 10;
        foreach (env.ports[p]) env.ports[p].back_to_back = 1;
        traffic(200, 0);
        foreach (live[key])
          if ($urandom_range(3) == 0)
            env.send_report(REPORT_FILL, live[key].port, live[key].client_order_id(), 1);
        traffic($urandom_range(40, 5), 200);
        restart(3 + 2 * round, first, read);
        foreach (env.ports[p]) env.ports[p].back_to_back = 0;
        env.report_driver.gap_percent = 0;
        env.wait_quiet(40);

        // The first orders meet an empty symbol table and no limit
        foreach (first[k]) begin
          logic [31:0] seen = bitmap(first[k]);
          expectations++;
          if (seen[CHK_UNKNOWN_SYMBOL] !== 1'b1 || seen[CHK_CREDIT] !== 1'b1 ||
              seen[CHK_KILL_ACCOUNT] !== 1'b0)
            env.control_error($sformatf("%s: order in the first cycle after reset: bitmap %08h",
                                        name, seen));
          else if (AUDIT_EN && tap.credit_of.exists(first[k].seq) &&
                   tap.credit_of[first[k].seq] !== (AT_ACCOUNT | AT_FIRM | AT_TRADER))
            env.control_error($sformatf("%s: order in the first cycle after reset: credit levels %03b",
                                        name, tap.credit_of[first[k].seq]));
        end

        // The firm read that met the first cycle after reset
        env.cycles(20);
        send_wait(level_order(0, 1, 0));
        env.control_compare(read);
        expectations++;
        if (!read.ok || {read.results[1][31:0], read.results[0]} !== '0)
          env.control_error($sformatf("%s: firm read in the first cycle after reset: ok %0d value %0d",
                                      name, read.ok, {read.results[1][31:0], read.results[0]}));
        probe_reset(round);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_throughput: the throughput test with every level's limit engaged
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_throughput extends pbr_tb_test_throughput;
    pbr_tb_hier_race_tap tap;
    int unsigned    trader;
    int unsigned    firm;
    longint unsigned level_rejects[3];
    longint unsigned phases;
    localparam int unsigned PHASE = 3000;
    localparam int unsigned ROOM = 40;
    localparam wide_t COST = 10 * wide_t'(REFERENCE_PRICE);

    function new(pbr_tb_env env);
      super.new(env);
      name = "hier_throughput";
      tap = new(env);
      trader = 13 % N_TRADERS;
      firm = 1 % N_FIRMS;
    endfunction

    // Each phase gives one level room for ROOM more orders and the other two
    // a little more, so each level in turn rejects the orders
    task limits();
      int unsigned level = 32'(phases % 3);
      wide_t reserved = env.model.reserved_of(1);
      wide_t tight = reserved + ROOM * COST;
      wide_t loose = tight + 10 * COST;
      env.set_account_risk(1, (level == HIER_ACCOUNT) ? tight : loose, 64'd1 << 40, 64'd1 << 40);
      env.set_firm_risk(firm, (level == HIER_FIRM) ? tight : loose);
      env.set_trader_risk(trader, (level == HIER_TRADER) ? tight : loose);
      phases++;
    endtask

    task rotate(longint stop);
      while (env.sys.cycle < stop) begin
        limits();
        env.cycles(PHASE);
      end
    endtask

    task body();
      longint start, count;
      real rate;
      longint released[longint];
      tap.start();
      env.set_firm_risk(0, wide_t'(1) << 80);
      env.set_trader_risk(0, wide_t'(1) << 80);
      env.set_account_risk(1, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40, 0, int'(firm));
      limits();
      env.wait_quiet(40);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      start = env.sys.cycle;
      env.scoreboard.window_start = start + 200;
      env.scoreboard.window_end = start + 200 + longint'(window);
      fork
        rotate(start + longint'(window) + 200);
      join_none
      while (env.sys.cycle < start + longint'(window) + 400) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 3) begin
            pbr_tb_frame frame = order(p, p % N_SESSIONS, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
            frame.set_trader(trader);
            env.ports[p].send(frame);
          end

        // A live order confirmed cancelled now and then makes room again
        if ((env.sys.cycle - start) % 211 == 0) begin
          foreach (env.model.orders[key])
            if (!released.exists(key)) begin
              released[key] = 1;
              env.send_report(REPORT_CANCEL_CONFIRM, env.model.orders[key].port,
                              env.model.orders[key].client_order_id);
              break;
            end
        end
        if ((env.sys.cycle - start) % 1499 == 0)
          env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(64);
      count = env.scoreboard.window_count;
      rate = real'(count) / real'(window);
      foreach (tap.fail_of[seq])
        if (tap.fail_of[seq][CHK_CREDIT] && tap.credit_of.exists(seq))
          for (int l = 0; l < 3; l++) if (tap.credit_of[seq][l]) level_rejects[l]++;
      $display("hier_throughput: %0d responses in %0d cycles, %0.3f decisions per cycle on %0d ports",
               count, window, rate, N_PORTS);
      $display("hier_throughput: %0d approvals, %0d limit phases, CREDIT rejects by level: account %0d firm %0d trader %0d",
               env.scoreboard.approvals_checked, phases, level_rejects[HIER_ACCOUNT],
               level_rejects[HIER_FIRM], level_rejects[HIER_TRADER]);
      if (N_PORTS >= 8 && rate < 0.95)
        env.control_error($sformatf("hier_throughput %0.3f below the 0.95 target", rate));
      if (env.scoreboard.approvals_checked < 100)
        env.control_error("hier_throughput: fewer than 100 approvals");
      if (AUDIT_EN)
        for (int l = 0; l < 3; l++)
          if (level_rejects[l] == 0)
            env.control_error($sformatf("hier_throughput: no CREDIT reject at the %s level",
                                        pbr_tb_hier_race_test::level_name(l)));
      env.check_trader(trader);
      env.check_firm(firm);
      env.check_account(1);
      live.delete();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_latency: the latency test with credit and kill rejects of each level
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_latency extends pbr_tb_test_latency;
    pbr_tb_hier_race_tap tap;
    int unsigned    expectations;
    localparam logic [31:0] CREDIT_BIT = 32'h1 << CHK_CREDIT;
    localparam logic [31:0] KILL_BIT = 32'h1 << CHK_KILL_ACCOUNT;
    localparam wide_t OPEN = wide_t'(1) << 80;
    localparam wide_t COST = 10 * wide_t'(REFERENCE_PRICE);

    function new(pbr_tb_env env);
      super.new(env);
      name = "hier_latency";
      tap = new(env);
      min_decisions = 30;
    endfunction

    function pbr_tb_frame level_order(int unsigned account, int unsigned trader,
                                      longint quantity = 10);
      pbr_tb_frame frame = order(0, 0, account, 0, SIDE_BUY, quantity, REFERENCE_PRICE);
      frame.set_trader(trader);
      return frame;
    endfunction

    task expect_bitmap(pbr_tb_frame frame, logic [31:0] expected, hier_map_t credit,
                       hier_map_t kill, string what);
      expectations++;
      if (frame.seq < 0 || !tap.fail_of.exists(frame.seq) || tap.fail_of[frame.seq] !== expected)
        env.control_error($sformatf("hier_latency: %s was not decided as expected", what));
      else if (AUDIT_EN && (!tap.credit_of.exists(frame.seq) ||
                            tap.credit_of[frame.seq] !== credit || tap.kill_of[frame.seq] !== kill))
        env.control_error($sformatf("hier_latency: %s: levels in the audit record", what));
    endtask

    task place(pbr_tb_frame frame, logic [31:0] expected, hier_map_t credit, hier_map_t kill,
               string what);
      send_wait(frame, 40);
      expect_bitmap(frame, expected, credit, kill, what);
    endtask

    // Rejects by the limit or the kill of one level: a new order and a
    // growing replace, then the cancel of the resting order passes
    task level_case(int unsigned level, int unsigned account, int unsigned trader, int unsigned firm);
      pbr_tb_frame resting = level_order(account, trader);
      hier_map_t at_level = hier_map_t'(1 << level);
      string where = pbr_tb_hier_race_test::level_name(level);
      place(resting, 0, 3'b000, 3'b000, {where, " resting order"});

      case (level)
        HIER_ACCOUNT: env.set_account_risk(account, 2 * COST - 1, 64'd1 << 40, 64'd1 << 40);
        HIER_FIRM:    env.set_firm_risk(firm, 2 * COST - 1);
        default:      env.set_trader_risk(trader, 2 * COST - 1);
      endcase
      env.wait_quiet(40);
      place(level_order(account, trader), CREDIT_BIT, at_level, 3'b000, {where, " credit, new"});
      place(follow_up(resting, MSG_REPLACE, 20, REFERENCE_PRICE), CREDIT_BIT, at_level, 3'b000,
            {where, " credit, replace"});
      case (level)
        HIER_ACCOUNT: env.set_account_risk(account, OPEN, 64'd1 << 40, 64'd1 << 40);
        HIER_FIRM:    env.set_firm_risk(firm, OPEN);
        default:      env.set_trader_risk(trader, OPEN);
      endcase

      case (level)
        HIER_ACCOUNT: env.set_account_kill(account, 1);
        HIER_FIRM:    env.set_firm_kill(firm, 1);
        default:      env.set_trader_kill(trader, 1);
      endcase
      env.wait_quiet(40);
      place(level_order(account, trader), KILL_BIT, 3'b000, at_level, {where, " kill, new"});
      place(follow_up(resting, MSG_REPLACE, 20, REFERENCE_PRICE), KILL_BIT, 3'b000, at_level,
            {where, " kill, replace"});
      place(follow_up(resting, MSG_CANCEL, 0, 0), 0, 3'b000, 3'b000, {where, " kill, cancel"});
      case (level)
        HIER_ACCOUNT: env.set_account_kill(account, 0);
        HIER_FIRM:    env.set_firm_kill(firm, 0);
        default:      env.set_trader_kill(trader, 0);
      endcase
      env.send_report(REPORT_CANCEL_CONFIRM, 0, resting.client_order_id());
      live.delete(pbr_tb_model::order_key(0, resting.client_order_id()));
      env.wait_quiet(40);
    endtask

    task body();
      int unsigned trader = 4 % N_TRADERS;
      int unsigned firm = 1 % N_FIRMS;
      tap.start();
      env.set_firm_risk(0, OPEN);
      env.set_trader_risk(0, OPEN);
      env.set_firm_risk(firm, OPEN);
      env.set_trader_risk(trader, OPEN);
      env.set_account_risk(5, OPEN, 64'd1 << 40, 64'd1 << 40, 0, int'(firm));
      env.wait_quiet(40);
      env.scoreboard.measure_latency = 1;
      for (int unsigned level = HIER_ACCOUNT; level <= HIER_TRADER; level++)
        level_case(level, 5, trader, firm);
      $display("hier_latency: %0d own expectations checked", expectations);
      if (expectations < 18)
        env.control_error($sformatf("hier_latency: only %0d own expectations checked", expectations));
      super.body();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection of the hierarchy race tests by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test hier_race_test(string name, pbr_tb_env env);
    pbr_tb_test_hier_limit_update test_hier_limit_update;
    pbr_tb_test_hier_account_risk_update test_hier_account_risk_update;
    pbr_tb_test_hier_distance test_hier_distance;
    pbr_tb_test_hier_saturation test_hier_saturation;
    pbr_tb_test_hier_reset test_hier_reset;
    pbr_tb_test_hier_throughput test_hier_throughput;
    pbr_tb_test_hier_latency test_hier_latency;
    case (name)
      "hier_limit_update": begin
        test_hier_limit_update = new(env);
        return test_hier_limit_update;
      end
      "hier_account_risk_update": begin
        test_hier_account_risk_update = new(env);
        return test_hier_account_risk_update;
      end
      "hier_distance": begin
        test_hier_distance = new(env);
        return test_hier_distance;
      end
      "hier_saturation": begin
        test_hier_saturation = new(env);
        return test_hier_saturation;
      end
      "hier_reset": begin
        test_hier_reset = new(env);
        return test_hier_reset;
      end
      "hier_throughput": begin
        test_hier_throughput = new(env);
        return test_hier_throughput;
      end
      "hier_latency": begin
        test_hier_latency = new(env);
        return test_hier_latency;
      end
      default: return null;
    endcase
  endfunction
