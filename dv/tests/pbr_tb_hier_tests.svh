// =============================================================================
// pbr_tb_hier_tests.svh : firm, account and trader limit tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Tap of decision details and level kill records
  // ---------------------------------------------------------------------------
  class pbr_tb_hier_tap extends pbr_tb_stp_tap;
    logic   [63:0] detail_of  [longint];
    int unsigned   kill_scope [$];
    logic   [63:0] kill_value [$];
    logic   [ 7:0] kill_table [$];
    longint        kill_seq   [$];

    function new(pbr_tb_env env);
      super.new(env);
    endfunction

    function void start();
      bit first = !running;
      super.start();
      if (first && AUDIT_EN) begin
        fork
          watch_records();
        join_none
      end
    endfunction

    task watch_records();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1) begin
          if (vif.data[7:0] == AUD_DECISION)
            detail_of[longint'(vif.data[63:32])] = vif.data[448+:64];
          else if (vif.data[7:0] == AUD_KILL && vif.data[128+:32] inside {32'd4, 32'd5}) begin
            kill_scope.push_back(32'(vif.data[128+:32]));
            kill_value.push_back(vif.data[192+:64]);
            kill_table.push_back(vif.data[15:8]);
            kill_seq.push_back(longint'(vif.data[63:32]));
          end
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Base of the hierarchy tests
  // ---------------------------------------------------------------------------
  // Each test states the bitmap of its own messages and, where the build has
  // audit, the credit and kill details and the op's trader and firm. It keeps
  // the reserved notional of every level it touches from the rules of the
  // specification, and compares control reads with that and with the sums
  // over the model's live orders.
  class pbr_tb_hier_test extends pbr_tb_test;
    pbr_tb_hier_tap tap;
    int unsigned    expectations;
    int unsigned    details_checked;
    int unsigned    level_reads;
    int unsigned    min_expectations                                 = 1;
    int unsigned    min_level_reads                                  = 1;

    // Own record: firm of each account, reserved notional by level and index,
    // and the recorded firm and trader of each live order
    int unsigned    firm_of                 [int unsigned];
    wide_t          reserved_at             [int unsigned][int unsigned];
    int unsigned    order_firm              [longint];
    int unsigned    order_trader            [longint];

    // Level kill words in the order written
    logic   [ 7:0]  kill_scopes_written     [$];
    logic   [31:0]  kill_words_written      [$];

    // Bits and detail maps
    localparam logic [31:0] CREDIT_BIT      = 32'h1 << CHK_CREDIT;
    localparam logic [31:0] KILL_BIT        = 32'h1 << CHK_KILL_ACCOUNT;
    localparam hier_map_t   AT_ACCOUNT      = 3'(1 << HIER_ACCOUNT);
    localparam hier_map_t   AT_FIRM         = 3'(1 << HIER_FIRM);
    localparam hier_map_t   AT_TRADER       = 3'(1 << HIER_TRADER);

    // Prices and costs
    localparam longint      PRICE           = REFERENCE_PRICE;
    localparam wide_t       UNIT            = wide_t'(REFERENCE_PRICE) * 100;
    localparam wide_t       BIG             = wide_t'(1) << 80;

    // Firms, traders and accounts of the scenarios. With one firm both
    // firm names are firm 0, and the parts that need two firms are left out.
    int unsigned    firm_a;
    int unsigned    firm_b;
    bit             two_firms;
    int unsigned    trader_a;
    int unsigned    trader_b;
    int unsigned    trader_c;
    int unsigned    port_b;

    function new(pbr_tb_env env, string name);
      super.new(env, name);
      tap       = new(env);
      firm_a    = N_FIRMS - 1;
      firm_b    = (N_FIRMS > 2) ? 1 : 0;
      two_firms = firm_a != firm_b;
      trader_a  = N_TRADERS - 1;
      trader_b  = 3;
      trader_c  = 7;
      port_b    = (N_PORTS > 1) ? 1 : 0;
    endfunction

    virtual task scenario();
    endtask

    task body();
      tap.start();
      foreach (env.ports[p]) env.ports[p].gap_percent = 0;
      env.report_driver.gap_percent = 0;
      levels_setup();
      scenario();
      env.wait_quiet(64);
      final_checks();
    endtask

    // Every level used gets a limit that never binds. Accounts start in
    // firm 0.
    task levels_setup();
      int unsigned firms[$];
      int unsigned traders[$];
      firms   = '{0, firm_a, firm_b};
      traders = '{0, trader_a, trader_b, trader_c};
      foreach (firms[f]) set_firm_limit(firms[f], BIG);
      foreach (traders[t]) set_trader_limit(traders[t], BIG);
      for (int a = 0; a < accounts_used; a++) firm_of[a] = 0;
      env.cycles(20);
    endtask

    function void final_checks();
      $display("%s: %0d own expectations, %0d audit details, %0d level reads checked", name,
               expectations, details_checked, level_reads);
      if (expectations < min_expectations)
        env.control_error($sformatf("%s: only %0d own expectations checked, at least %0d needed",
                                    name, expectations, min_expectations));
      if (level_reads < min_level_reads)
        env.control_error($sformatf("%s: only %0d level reads checked, at least %0d needed", name,
                                    level_reads, min_level_reads));
      if (AUDIT_EN && details_checked == 0)
        env.control_error($sformatf("%s: no audit detail checked on a build with audit", name));
      check_kill_records();
    endfunction

    // -------------------------------------------------------------------------
    // Limits, firm map and kills
    // -------------------------------------------------------------------------
    task set_account(int unsigned account, int unsigned firm, wide_t credit);
      env.set_account_risk(account, credit, 64'd1 << 40, 64'd1 << 40, 0, firm);
      firm_of[account] = firm;
    endtask

    task set_trader_limit(int unsigned trader, wide_t limit);
      env.set_trader_risk(trader, limit);
    endtask

    task set_firm_limit(int unsigned firm, wide_t limit);
      env.set_firm_risk(firm, limit);
    endtask

    // Every write of a level kill makes one record, changed or not
    task level_kill(bit firm_level, int unsigned index, bit value);
      kill_scopes_written.push_back(firm_level ? AUDIT_SCOPE_FIRM : AUDIT_SCOPE_TRADER);
      kill_words_written.push_back({value, 31'(index)});
      if (firm_level) env.set_firm_kill(index, value);
      else env.set_trader_kill(index, value);
    endtask

    task firm_kill(int unsigned firm, bit value);
      level_kill(1, firm, value);
    endtask

    task trader_kill(int unsigned trader, bit value);
      level_kill(0, trader, value);
    endtask

    // Records of scope 4 and 5 in write order: table ID 0 and the word as
    // written. Their boundary is checked by the scoreboard.
    function void check_kill_records();
      if (!AUDIT_EN) return;
      if (tap.kill_scope.size() != kill_words_written.size())
        env.control_error($sformatf("%s: %0d firm and trader kill records, %0d writes", name,
                                    tap.kill_scope.size(), kill_words_written.size()));
      foreach (tap.kill_scope[i]) begin
        if (i >= kill_words_written.size()) break;
        if (tap.kill_scope[i] != 32'(kill_scopes_written[i]) ||
            tap.kill_value[i] !== 64'(kill_words_written[i]) || tap.kill_table[i] !== 8'h00)
          env.control_error($sformatf(
                            "%s: kill record %0d scope %0d table %0d value %h, expected scope %0d value %h",
                            name, i, tap.kill_scope[i], tap.kill_table[i], tap.kill_value[i],
                            kill_scopes_written[i], kill_words_written[i]));
      end
    endfunction

    // Sequence number of the last level kill record, or -1
    function longint last_kill_seq();
      if (tap.kill_seq.size() == 0) return -1;
      return tap.kill_seq[$];
    endfunction

    // -------------------------------------------------------------------------
    // Messages
    // -------------------------------------------------------------------------
    function pbr_tb_frame hier_order(int unsigned account, int unsigned trader,
                                     longint quantity = 100, longint price = PRICE,
                                     int unsigned port = 0, logic [7:0] side = SIDE_BUY);
      pbr_tb_frame frame = order(port, port % N_SESSIONS, account, 0, side, quantity, price);
      frame.set_trader(trader);
      return frame;
    endfunction

    function pbr_tb_frame replace_of(pbr_tb_frame original, longint quantity, longint price,
                                     int unsigned trader_field = 0);
      pbr_tb_frame frame = follow_up(original, MSG_REPLACE, quantity, price);
      frame.set_trader(trader_field);
      return frame;
    endfunction

    function pbr_tb_frame cancel_of(pbr_tb_frame original, int unsigned trader_field = 0);
      pbr_tb_frame frame = follow_up(original, MSG_CANCEL, 0, 0);
      frame.set_trader(trader_field);
      return frame;
    endfunction

    static function longint key_of_order(pbr_tb_frame frame);
      return pbr_tb_model::order_key(frame.port, frame.client_order_id());
    endfunction

    function logic [31:0] bitmap(pbr_tb_frame frame);
      if (frame.seq < 0 || !tap.fail_of.exists(frame.seq)) begin
        env.control_error($sformatf("%s: no response seen for %s", name, frame.describe()));
        return 'x;
      end
      return tap.fail_of[frame.seq];
    endfunction

    // Whole bitmap, then lane 7 of the decision record where audit is built
    function void expect_decision(pbr_tb_frame frame, logic [31:0] bits, hier_map_t credit,
                                  hier_map_t kill, int unsigned trader, int unsigned firm,
                                  string what);
      logic [31:0] seen = bitmap(frame);
      expectations++;
      if (seen !== bits) begin
        env.control_error($sformatf("%s: %s: bitmap %08h, expected %08h (%s)", name, what, seen,
                                    bits, frame.describe()));
        return;
      end
      if (!AUDIT_EN) return;
      if (!tap.detail_of.exists(frame.seq)) begin
        env.control_error($sformatf("%s: %s: no decision record for seq %0d", name, what,
                                    frame.seq));
        return;
      end
      begin
        logic [63:0] lane = tap.detail_of[frame.seq];
        details_checked++;
        if (lane[46:44] !== credit || lane[57:55] !== kill || lane[43:32] !== 12'(trader) ||
            lane[63:58] !== 6'(firm))
          env.control_error($sformatf(
                            "%s: %s: credit detail %03b kill detail %03b trader %0d firm %0d, expected %03b %03b %0d %0d",
                            name, what, lane[46:44], lane[57:55], lane[43:32], lane[63:58],
                            credit, kill, trader, firm));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Own record of reserved notional
    // -------------------------------------------------------------------------
    function wide_t own(int unsigned level, int unsigned index);
      if (!reserved_at.exists(level) || !reserved_at[level].exists(index)) return 0;
      return reserved_at[level][index];
    endfunction

    function void add_levels(int unsigned account, int unsigned firm, int unsigned trader,
                             wide_t amount, bit releasing = 0);
      int unsigned indexes[3];
      indexes[HIER_ACCOUNT] = account;
      indexes[HIER_FIRM]    = firm;
      indexes[HIER_TRADER]  = trader;
      for (int l = 0; l < 3; l++) begin
        wide_t value = own(l, indexes[l]);
        if (releasing && value < amount)
          env.control_error($sformatf("%s: release of %0d below zero at level %0d index %0d",
                                      name, amount, l, indexes[l]));
        reserved_at[l][indexes[l]] = releasing ? value - amount : value + amount;
      end
    endfunction

    // Approved new order: records its firm and trader and reserves its cost
    function void placed(pbr_tb_frame frame, wide_t cost);
      longint key = key_of_order(frame);
      int unsigned trader = frame.trader();
      order_firm[key]   = firm_of[frame.account()];
      order_trader[key] = trader;
      add_levels(frame.account(), order_firm[key], trader, cost);
    endfunction

    function void reserve_for(pbr_tb_frame frame, wide_t amount);
      longint key = key_of_order(frame);
      add_levels(frame.account(), order_firm[key], order_trader[key], amount);
    endfunction

    function void release_for(pbr_tb_frame frame, wide_t amount);
      longint key = key_of_order(frame);
      add_levels(frame.account(), order_firm[key], order_trader[key], amount, 1);
    endfunction

    // -------------------------------------------------------------------------
    // Control reads of one level
    // -------------------------------------------------------------------------
    function wide_t model_sum(int unsigned level, int unsigned index);
      wide_t sum = 0;
      foreach (env.model.orders[k]) begin
        pbr_tb_order order = env.model.orders[k];
        int unsigned at = (level == HIER_ACCOUNT) ? order.account :
            (level == HIER_FIRM) ? order.firm : order.trader;
        if (at == index) sum += order.reserve();
      end
      return sum;
    endfunction

    static function string level_name(int unsigned level);
      case (level)
        HIER_ACCOUNT: return "account";
        HIER_FIRM:    return "firm";
        default:      return "trader";
      endcase
    endfunction

    task read_level(int unsigned level, int unsigned index, output wide_t value, output bit ok);
      logic [63:0] results[4];
      logic [2:0] code = (level == HIER_ACCOUNT) ? CTL_OP_READ_ACCOUNT :
          (level == HIER_FIRM) ? CTL_OP_READ_FIRM : CTL_OP_READ_TRADER;
      env.control_op(code, index, 0, 0, 0, 0, ok, results);
      value = wide_t'({results[1][31:0], results[0]});
    endtask

    task check_level(int unsigned level, int unsigned index, string what);
      wide_t value;
      wide_t expected = own(level, index);
      wide_t modelled = model_sum(level, index);
      wide_t counted = (level == HIER_ACCOUNT) ? env.model.reserved_of(index) :
          (level == HIER_FIRM) ? env.model.firm_reserved_of(index) :
          env.model.trader_reserved_of(index);
      bit ok;
      read_level(level, index, value, ok);
      level_reads++;
      if (value !== expected || modelled !== expected)
        env.control_error($sformatf(
                          "%s: %s: %s %0d reserved notional read %0d, own record %0d, model %0d",
                          name, what, level_name(level), index, value, expected, modelled));
      if (counted !== modelled)
        env.control_error($sformatf(
                          "%s: %s: model keeps %0d for %s %0d, its live orders sum to %0d", name,
                          what, counted, level_name(level), index, modelled));
      if (level != HIER_ACCOUNT && ok !== 1'b1)
        env.control_error($sformatf("%s: %s: read of %s %0d answered ok 0", name, what,
                                    level_name(level), index));
    endtask

    task check_levels(int unsigned account, int unsigned firm, int unsigned trader, string what);
      check_level(HIER_ACCOUNT, account, what);
      check_level(HIER_FIRM, firm, what);
      check_level(HIER_TRADER, trader, what);
    endtask

    // Every level touched reads as the own record
    task check_all_levels(string what);
      foreach (reserved_at[l, i]) check_level(l, i, what);
    endtask

    // -------------------------------------------------------------------------
    // Reports and retirement
    // -------------------------------------------------------------------------
    task report(int unsigned kind, pbr_tb_frame frame, longint quantity = 0);
      env.send_report(kind, frame.port, frame.client_order_id(), 32'(quantity));
      env.wait_quiet(24);
    endtask

    // Cancel confirm of an approved new order, releasing what it holds
    task retire(pbr_tb_frame frame, wide_t holds);
      report(REPORT_CANCEL_CONFIRM, frame);
      release_for(frame, holds);
    endtask

    // Places a new order that the test expects approved
    task place(pbr_tb_frame frame, string what);
      send_wait(frame);
      expect_decision(frame, 0, 0, 0, frame.trader(), firm_of[frame.account()], what);
      if (bitmap(frame) === 32'h0)
        placed(frame, wide_t'(frame.price()) * wide_t'(frame.quantity()));
    endtask

    // Sends a new order that the test expects rejected for CREDIT alone
    task refused(pbr_tb_frame frame, hier_map_t levels, string what);
      send_wait(frame);
      expect_decision(frame, CREDIT_BIT, levels, 0, frame.trader(),
                      firm_of[frame.account()], what);
      if (bitmap(frame) === 32'h0)
        placed(frame, wide_t'(frame.price()) * wide_t'(frame.quantity()));
    endtask

    // The three limits of one order set so that exactly the levels in fail
    // reject a cost. Each passing level is left at exactly reserved + cost.
    task limits_for(int unsigned account, int unsigned trader, wide_t cost, hier_map_t fail);
      wide_t account_limit = own(HIER_ACCOUNT, account) + cost - (fail[HIER_ACCOUNT] ? 1 : 0);
      wide_t firm_limit = own(HIER_FIRM, firm_of[account]) + cost - (fail[HIER_FIRM] ? 1 : 0);
      wide_t trader_limit = own(HIER_TRADER, trader) + cost - (fail[HIER_TRADER] ? 1 : 0);
      set_account(account, firm_of[account], account_limit);
      set_firm_limit(firm_of[account], firm_limit);
      set_trader_limit(trader, trader_limit);
      env.cycles(20);
    endtask

    // Limits back to never binding
    task open_limits(int unsigned account, int unsigned trader);
      set_account(account, firm_of[account], BIG);
      set_firm_limit(firm_of[account], BIG);
      set_trader_limit(trader, BIG);
      env.cycles(20);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_firm_credit: a firm limit over its accounts, a trader over two
  // firms, and every combination of failing levels
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_firm_credit extends pbr_tb_hier_test;
    pbr_tb_frame approved_orders[$];

    function new(pbr_tb_env env);
      super.new(env, "hier_firm_credit");
      min_decisions    = 25;
      min_reports      = 8;
      min_expectations = 25;
      min_level_reads  = two_firms ? 26 : 25;
    endfunction

    // Orders of every combination, fail set first and the all-pass order
    // last, so that only the last one reserves
    task combinations(int unsigned account, int unsigned trader, string what);
      for (int m = 7; m >= 0; m--) begin
        pbr_tb_frame frame = hier_order(account, trader, 100);
        limits_for(account, trader, UNIT, hier_map_t'(m));
        if (m == 0) begin
          place(frame, $sformatf("%s, every level at exactly its limit", what));
          approved_orders.push_back(frame);
        end
        else refused(frame, hier_map_t'(m), $sformatf("%s, levels %03b over", what, m));
      end
      open_limits(account, trader);
    endtask

    task scenario();
      pbr_tb_frame first, second, third, fourth;
      pbr_tb_frame resting[$];

      // Two accounts of one firm
      set_account(1, firm_a, 10 * UNIT);
      set_account(2, firm_a, 10 * UNIT);
      set_firm_limit(firm_a, 3 * UNIT);
      env.cycles(20);
      first = hier_order(1, trader_b, 200);
      place(first, "first account within the firm limit");
      second = hier_order(2, trader_b, 200);
      refused(second, AT_FIRM, "second account over the firm limit, within its own");
      third = hier_order(2, trader_b, 100);
      place(third, "second account up to exactly the firm limit");
      fourth = hier_order(1, trader_b, 1);
      refused(fourth, AT_FIRM, "one share over the firm limit");
      check_levels(1, firm_a, trader_b, "two accounts of one firm");
      check_level(HIER_ACCOUNT, 2, "two accounts of one firm");
      retire(first, 2 * UNIT);
      retire(third, UNIT);
      set_firm_limit(firm_a, BIG);
      env.cycles(20);

      // One trader on accounts of two firms
      set_account(3, firm_b, 10 * UNIT);
      set_trader_limit(trader_c, 3 * UNIT);
      env.cycles(20);
      first = hier_order(1, trader_c, 200);
      place(first, "trader on the first firm");
      second = hier_order(3, trader_c, 200, PRICE, port_b);
      refused(second, AT_TRADER, "trader over its limit on the second firm");
      third = hier_order(3, trader_c, 100, PRICE, port_b);
      place(third, "trader up to exactly its limit on the second firm");
      check_levels(1, firm_a, trader_c, "one trader on two firms");
      check_levels(3, firm_b, trader_c, "one trader on two firms");
      retire(first, 2 * UNIT);
      retire(third, UNIT);
      set_trader_limit(trader_c, BIG);
      env.cycles(20);

      // Every combination from empty levels
      combinations(1, trader_b, "empty levels");
      check_levels(1, firm_a, trader_b, "combinations from empty levels");

      // And again with a different reserved notional at each level
      resting.push_back(hier_order(4, trader_b, 300));
      resting.push_back(hier_order(1, trader_c, 150, PRICE, port_b));
      set_account(4, firm_a, BIG);
      env.cycles(20);
      foreach (resting[i]) place(resting[i], "resting order");
      combinations(1, trader_b, "loaded levels");
      check_levels(1, firm_a, trader_b, "combinations from loaded levels");
      check_level(HIER_TRADER, trader_c, "combinations from loaded levels");
      check_level(HIER_ACCOUNT, 4, "combinations from loaded levels");

      // Everything back to zero
      foreach (approved_orders[i]) retire(approved_orders[i], UNIT);
      retire(resting[0], 3 * UNIT);
      retire(resting[1], 150 * wide_t'(PRICE));
      check_all_levels("after every order is retired");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_release: every report kind releases at all three levels
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_release extends pbr_tb_hier_test;
    function new(pbr_tb_env env);
      super.new(env, "hier_release");
      min_decisions    = 14;
      min_reports      = 17;
      min_expectations = 14;
      min_level_reads  = two_firms ? 58 : 57;
    endfunction

    task step(string what);
      check_levels(1, firm_a, trader_b, what);
    endtask

    task scenario();
      pbr_tb_frame background[$];
      pbr_tb_frame main, change, cancel;
      longint other_price = PRICE + 300;

      // Accounts 1 and 2 in one firm, account 3 in the other, and resting
      // orders so that the account, firm and trader sums all differ
      set_account(1, firm_a, BIG);
      set_account(2, firm_a, BIG);
      set_account(3, firm_b, BIG);
      env.cycles(20);
      background.push_back(hier_order(2, trader_b, 300));
      background.push_back(hier_order(1, trader_c, 70, PRICE, port_b, SIDE_SELL));
      background.push_back(hier_order(3, trader_b, 40, other_price));
      foreach (background[i]) place(background[i], "background order");
      step("background");

      // Acknowledge, then a partial and a closing fill
      main = hier_order(1, trader_b, 100);
      place(main, "order to fill");
      step("new order");
      report(REPORT_ACK_NEW, main);
      step("ACK_NEW releases nothing");
      report(REPORT_FILL, main, 30);
      release_for(main, 30 * wide_t'(PRICE));
      step("partial fill");
      report(REPORT_FILL, main, 70);
      release_for(main, 70 * wide_t'(PRICE));
      step("closing fill");

      // Overfill of a sell
      main = hier_order(1, trader_b, 100, other_price, port_b, SIDE_SELL);
      place(main, "order to overfill");
      report(REPORT_FILL, main, 20);
      release_for(main, 20 * wide_t'(other_price));
      report(REPORT_FILL, main, 150);
      release_for(main, 80 * wide_t'(other_price));
      step("overfill");

      // Exchange reject
      main = hier_order(1, trader_b, 120);
      place(main, "order rejected by the exchange");
      report(REPORT_REJECT_NEW, main);
      release_for(main, 120 * wide_t'(PRICE));
      step("REJECT_NEW");

      // Shrinking replace, acknowledged
      main = hier_order(1, trader_b, 100);
      place(main, "order to shrink");
      change = replace_of(main, 60, PRICE);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "shrinking replace");
      step("shrinking replace releases nothing before its ack");
      report(REPORT_ACK_REPLACE, main);
      release_for(main, 40 * wide_t'(PRICE));
      step("ACK_REPLACE of a shrink");
      report(REPORT_FILL, main, 10);
      release_for(main, 10 * wide_t'(PRICE));
      step("fill after the shrink");
      retire(main, 50 * wide_t'(PRICE));
      step("CANCEL_CONFIRM");

      // Growing replace, rejected by the exchange, then a cancel
      main = hier_order(1, trader_b, 100);
      place(main, "order to grow");
      change = replace_of(main, 150, PRICE + 100);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "growing replace");
      reserve_for(main, 150 * (wide_t'(PRICE) + 100) - 100 * wide_t'(PRICE));
      step("growing replace");
      report(REPORT_REJECT_REPLACE, main);
      release_for(main, 150 * (wide_t'(PRICE) + 100) - 100 * wide_t'(PRICE));
      step("REJECT_REPLACE");
      cancel = cancel_of(main);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel");
      report(REPORT_REJECT_CANCEL, main);
      step("REJECT_CANCEL releases nothing");
      cancel = cancel_of(main);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "second cancel");
      retire(main, 100 * wide_t'(PRICE));
      step("cancel confirmed");

      // Growing replace acknowledged, then a fill of the new version
      main = hier_order(1, trader_b, 100);
      place(main, "order to grow and fill");
      change = replace_of(main, 130, PRICE);
      send_wait(change);
      reserve_for(main, 30 * wide_t'(PRICE));
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "second growing replace");
      report(REPORT_ACK_REPLACE, main);
      step("ACK_REPLACE of a growth releases nothing");
      report(REPORT_FILL, main, 130);
      release_for(main, 130 * wide_t'(PRICE));
      step("fill of the whole new version");

      // Background gone, every level back to zero
      retire(background[0], 300 * wide_t'(PRICE));
      retire(background[1], 70 * wide_t'(PRICE));
      retire(background[2], 40 * wide_t'(other_price));
      check_all_levels("after every order is retired");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_move: an account moved to another firm with live orders
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_move extends pbr_tb_hier_test;
    function new(pbr_tb_env env);
      super.new(env, "hier_move");
      min_decisions    = two_firms ? 13 : 1;
      min_reports      = two_firms ? 9 : 1;
      min_expectations = two_firms ? 13 : 2;
      min_level_reads  = two_firms ? 40 : 6;
    endfunction

    task both_firms(string what, int unsigned old_firm, int unsigned new_firm);
      check_level(HIER_FIRM, old_firm, what);
      check_level(HIER_FIRM, new_firm, what);
      check_level(HIER_ACCOUNT, 1, what);
      check_level(HIER_TRADER, trader_b, what);
    endtask

    // With one firm no other firm can be named: the move is refused and
    // changes nothing
    task single_firm();
      pbr_tb_frame frame;
      logic [1:0] response_code;
      set_account(1, 0, BIG);
      env.cycles(20);
      env.write_shadow('0);
      env.write(REG_SHADOW0 + 16'd32, 32'(N_FIRMS));
      env.axil.write(REG_COMMIT, {24'd1, 4'h0, 4'(TABLE_ACCOUNT_RISK)}, response_code);
      env.write(REG_SHADOW0 + 16'd32, 32'h0);
      expectations++;
      if (response_code !== AXI_SLVERR)
        env.control_error($sformatf("%s: ACCOUNT_RISK with firm %0d answered %0d", name,
                                    N_FIRMS, response_code));
      env.cycles(20);
      frame = hier_order(1, trader_b, 100);
      place(frame, "account limits and firm kept after the refused move");
      check_levels(1, 0, trader_b, "after the refused move");
      retire(frame, UNIT);
      check_levels(1, 0, trader_b, "retired");
    endtask

    task scenario();
      pbr_tb_frame older[3];
      pbr_tb_frame newer, change, cancel, refused_order, probe, killed_order;
      int unsigned old_firm = firm_a;
      int unsigned new_firm = firm_b;

      if (!two_firms) begin
        single_firm();
        return;
      end

      // Live orders on the old firm
      set_account(1, old_firm, BIG);
      env.cycles(20);
      foreach (older[i]) begin
        older[i] = hier_order(1, trader_b, 100, PRICE, i % 2 == 0 ? 0 : port_b);
        place(older[i], "order before the move");
      end
      both_firms("before the move", old_firm, new_firm);

      // Move: later new orders reserve on the new firm
      set_account(1, new_firm, BIG);
      env.cycles(20);
      newer = hier_order(1, trader_b, 100);
      place(newer, "new order after the move");
      both_firms("new order after the move", old_firm, new_firm);

      // A growing replace of an older order is checked on the old firm. With
      // the old firm full it fails although the new firm has room.
      set_firm_limit(old_firm, own(HIER_FIRM, old_firm));
      env.cycles(20);
      change = replace_of(older[0], 150, PRICE);
      send_wait(change);
      expect_decision(change, CREDIT_BIT, AT_FIRM, 0, trader_b, old_firm,
                      "growing replace of an older order with its old firm full");

      // With the new firm full instead, the replace passes and reserves on
      // the old firm, and a new order fails on the new one
      set_firm_limit(old_firm, BIG);
      set_firm_limit(new_firm, own(HIER_FIRM, new_firm));
      env.cycles(20);
      change = replace_of(older[0], 150, PRICE);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, old_firm,
                      "growing replace of an older order with the new firm full");
      if (bitmap(change) === 32'h0) reserve_for(older[0], UNIT / 2);
      refused_order = hier_order(1, trader_b, 10);
      refused(refused_order, AT_FIRM, "new order with the new firm full");
      both_firms("replace after the move", old_firm, new_firm);
      report(REPORT_ACK_REPLACE, older[0]);
      both_firms("ACK_REPLACE of the grown order", old_firm, new_firm);

      // Kills follow the same firms: the old firm's kill stops the replaces
      // of the older orders only, the new firm's the new orders only
      set_firm_limit(new_firm, BIG);
      firm_kill(old_firm, 1);
      env.cycles(20);
      probe = hier_order(1, trader_b, 10);
      place(probe, "new order with the old firm killed");
      change = replace_of(older[1], 120, PRICE);
      send_wait(change);
      expect_decision(change, KILL_BIT, 0, AT_FIRM, trader_b, old_firm,
                      "replace of an older order with the old firm killed");
      firm_kill(old_firm, 0);
      firm_kill(new_firm, 1);
      env.cycles(20);
      killed_order = hier_order(1, trader_b, 10);
      send_wait(killed_order);
      expect_decision(killed_order, KILL_BIT, 0, AT_FIRM, trader_b, new_firm,
                      "new order with the new firm killed");
      cancel = cancel_of(probe);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, new_firm, "cancel with the new firm killed");
      retire(probe, 10 * wide_t'(PRICE));
      firm_kill(new_firm, 0);
      env.cycles(20);
      both_firms("after the firm kills", old_firm, new_firm);

      // Releases of the older orders return to the old firm
      report(REPORT_FILL, older[1], 40);
      release_for(older[1], 40 * wide_t'(PRICE));
      both_firms("fill of an older order", old_firm, new_firm);
      cancel = cancel_of(older[2]);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, old_firm, "cancel of an older order");
      retire(older[2], UNIT);
      both_firms("cancel confirm of an older order", old_firm, new_firm);

      // Moved back: the order placed on the new firm still releases there
      set_firm_limit(new_firm, BIG);
      set_account(1, old_firm, BIG);
      env.cycles(20);
      report(REPORT_FILL, newer, 25);
      release_for(newer, 25 * wide_t'(PRICE));
      both_firms("fill on the new firm after moving back", old_firm, new_firm);
      change = replace_of(newer, 200, PRICE);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, new_firm,
                      "replace of the order placed on the new firm");
      if (bitmap(change) === 32'h0) reserve_for(newer, 100 * wide_t'(PRICE));
      both_firms("replace after moving back", old_firm, new_firm);
      report(REPORT_REJECT_REPLACE, newer);
      release_for(newer, 100 * wide_t'(PRICE));
      retire(newer, 75 * wide_t'(PRICE));
      retire(older[0], 150 * wide_t'(PRICE));
      retire(older[1], 60 * wide_t'(PRICE));
      both_firms("after every order is retired", old_firm, new_firm);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_replace: growth on the delta, a shrink, and a fill racing a growth
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_replace extends pbr_tb_hier_test;
    int unsigned same_cycle;

    function new(pbr_tb_env env);
      super.new(env, "hier_replace");
      min_decisions    = 49;
      min_reports      = 59;
      min_expectations = 50;
      min_level_reads  = 71;
    endfunction

    task scenario();
      pbr_tb_frame background[$];
      pbr_tb_frame main, change, probe;
      wide_t delta = UNIT / 2;

      // Different sums at each level
      set_account(1, firm_a, BIG);
      set_account(2, firm_a, BIG);
      env.cycles(20);
      background.push_back(hier_order(2, trader_b, 200));
      background.push_back(hier_order(1, trader_c, 100, PRICE, port_b));
      foreach (background[i]) place(background[i], "background order");
      main = hier_order(1, trader_b, 100);
      place(main, "order to replace");

      // A growth of half a unit against limits one below reserved + delta at
      // every combination of levels, then exactly at it at all three.
      // Checked on the full new notional it would fail at every level.
      for (int m = 1; m < 8; m++) begin
        limits_for(1, trader_b, delta, hier_map_t'(m));
        change = replace_of(main, 150, PRICE);
        send_wait(change);
        expect_decision(change, CREDIT_BIT, hier_map_t'(m), 0, trader_b, firm_a,
                        $sformatf("growth one over the limit at levels %03b", m));
      end
      limits_for(1, trader_b, delta, 0);
      change = replace_of(main, 150, PRICE);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "growth exactly at every limit");
      if (bitmap(change) === 32'h0) reserve_for(main, delta);
      check_levels(1, firm_a, trader_b, "growth reserved at every level");
      report(REPORT_REJECT_REPLACE, main);
      release_for(main, delta);
      check_levels(1, firm_a, trader_b, "growth rejected by the exchange");

      // A shrink costs nothing, so it passes with every limit at 0, and it
      // releases nothing until its ack
      set_account(1, firm_a, 0);
      set_firm_limit(firm_a, 0);
      set_trader_limit(trader_b, 0);
      env.cycles(20);
      probe = hier_order(1, trader_b, 1);
      refused(probe, AT_ACCOUNT | AT_FIRM | AT_TRADER, "new order with every limit at 0");
      change = replace_of(main, 50, PRICE - 100);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "shrink with every limit at 0");
      check_levels(1, firm_a, trader_b, "shrink before its ack");
      report(REPORT_ACK_REPLACE, main);
      release_for(main, UNIT - 50 * (wide_t'(PRICE) - 100));
      check_levels(1, firm_a, trader_b, "shrink acknowledged");
      retire(main, 50 * (wide_t'(PRICE) - 100));
      open_limits(1, trader_b);

      // A fill and a growth of one order at issue offsets around the same
      // cycle. Either order gives the same end state.
      for (int k = 0; k < 18; k++) begin
        int offset = k % 9 - 4;
        longint filled = (k < 9) ? 30 : 80;
        longint new_price = PRICE + 100;
        pbr_tb_report fill = new();
        main = hier_order(1, trader_b, 100);
        place(main, "order for the fill race");
        change = replace_of(main, 150, new_price);
        fill.kind = REPORT_FILL;
        fill.port = main.port;
        fill.client_order_id = main.client_order_id();
        fill.quantity = 32'(filled);
        fork
          begin
            if (offset < 0) env.cycles(-offset);
            send(change);
          end
          begin
            env.cycles(7 + ((offset > 0) ? offset : 0));
            env.report_driver.reports.push_back(fill);
          end
        join
        env.wait_quiet(30);
        expect_decision(change, 0, 0, 0, trader_b, firm_a, "growth racing a fill");
        if (fill.accept_cycle == change.last_cycle) same_cycle++;
        release_for(main, UNIT);
        reserve_for(main, 150 * wide_t'(new_price) - wide_t'(filled) * wide_t'(new_price));
        check_levels(1, firm_a, trader_b, $sformatf("fill of %0d racing a growth at %0d", filled,
                                                     offset));
        report(REPORT_ACK_REPLACE, main);
        retire(main, (150 - wide_t'(filled)) * wide_t'(new_price));
      end
      expectations++;
      if (same_cycle == 0)
        env.control_error($sformatf("%s: no fill arrived in the cycle of its replace's last beat",
                                    name));
      $display("%s: %0d fills arrived in the cycle of their replace's last beat", name,
               same_cycle);

      retire(background[0], 2 * UNIT);
      retire(background[1], UNIT);
      check_all_levels("after every order is retired");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_kill: firm and trader kill
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_kill extends pbr_tb_hier_test;
    int unsigned killed_mid;
    int unsigned passed_mid;
    int unsigned landed_mid;

    function new(pbr_tb_env env);
      super.new(env, "hier_kill");
      min_decisions    = two_firms ? 52 : 50;
      min_reports      = two_firms ? 14 : 12;
      min_expectations = 28 + (two_firms ? 1 : 0) + (AUDIT_EN ? 48 : 24);
      min_level_reads  = 3;
    endfunction

    task killed(pbr_tb_frame frame, hier_map_t levels, int unsigned trader, int unsigned firm,
                string what);
      send_wait(frame);
      expect_decision(frame, KILL_BIT, 0, levels, trader, firm, what);
    endtask

    // A kill write launched a few cycles into a message. Either value may
    // decide it, and with audit the record's sequence number says which.
    task mid_message(bit firm_level, int unsigned delay);
      pbr_tb_frame frame = hier_order(1, trader_b, 10);
      longint boundary;
      longint answered;
      logic [31:0] seen;
      int unsigned records = tap.kill_seq.size();
      fork
        send(frame);
        begin
          env.cycles(delay);
          level_kill(firm_level, firm_level ? firm_a : trader_b, 1);
          answered = env.axil.last_resp_cycle;
        end
      join
      env.wait_quiet(24);
      if (answered >= frame.first_cycle && answered <= frame.last_cycle) landed_mid++;
      seen = bitmap(frame);
      expectations++;
      if (AUDIT_EN && tap.kill_seq.size() == records + 1) begin
        boundary = last_kill_seq();
        expect_decision(frame, (frame.seq >= boundary) ? KILL_BIT : 32'h0, 0,
                        (frame.seq >= boundary) ? (firm_level ? AT_FIRM : AT_TRADER) : 3'b000,
                        trader_b, firm_a, $sformatf("kill written %0d cycles into a message",
                                                    delay));
      end else if (AUDIT_EN) begin
        env.control_error($sformatf("%s: kill written mid-message made %0d records", name,
                                    tap.kill_seq.size() - records));
      end else if (seen !== 32'h0 && seen !== KILL_BIT) begin
        env.control_error($sformatf("%s: kill written mid-message: bitmap %08h", name, seen));
      end
      if (seen === KILL_BIT) killed_mid++;
      else if (seen === 32'h0) begin
        passed_mid++;
        placed(frame, 10 * wide_t'(PRICE));
        retire(frame, 10 * wide_t'(PRICE));
      end
      level_kill(firm_level, firm_level ? firm_a : trader_b, 0);
      env.cycles(20);
    endtask

    task scenario();
      pbr_tb_frame resting, other_trader, frame, cancel;
      int unsigned other_firm_account = 3;

      set_account(1, firm_a, BIG);
      set_account(2, firm_a, BIG);
      set_account(other_firm_account, firm_b, BIG);
      env.cycles(20);
      resting = hier_order(1, trader_b, 100);
      place(resting, "order of trader b");
      other_trader = hier_order(2, trader_c, 100, PRICE, port_b);
      place(other_trader, "order of trader c");

      // Firm kill
      firm_kill(firm_a, 1);
      env.cycles(20);
      killed(hier_order(1, trader_c), AT_FIRM, trader_c, firm_a, "new order of a killed firm");
      frame = replace_of(other_trader, 120, PRICE);
      killed(frame, AT_FIRM, trader_c, firm_a, "replace of an order of a killed firm");
      cancel = cancel_of(resting);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel passes a firm kill");
      report(REPORT_REJECT_CANCEL, resting);
      if (two_firms) begin
        frame = hier_order(other_firm_account, trader_c);
        place(frame, "new order of another firm");
        retire(frame, UNIT);
      end
      firm_kill(firm_a, 0);
      env.cycles(20);
      frame = hier_order(1, trader_c);
      place(frame, "firm kill cleared");
      retire(frame, UNIT);

      // Trader kill
      trader_kill(trader_b, 1);
      env.cycles(20);
      killed(hier_order(other_firm_account, trader_b), AT_TRADER, trader_b,
             firm_of[other_firm_account], "new order of a killed trader");
      frame = replace_of(resting, 130, PRICE, trader_c);
      killed(frame, AT_TRADER, trader_b, firm_a, "replace of an order of a killed trader");
      frame = hier_order(1, trader_c);
      place(frame, "other trader on the same account");
      retire(frame, UNIT);
      cancel = cancel_of(resting);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel passes a trader kill");
      report(REPORT_REJECT_CANCEL, resting);

      // The same value written again still makes a record
      trader_kill(trader_b, 1);
      trader_kill(trader_b, 0);
      trader_kill(trader_b, 0);
      firm_kill(firm_a, 0);
      env.cycles(20);
      frame = hier_order(1, trader_b);
      place(frame, "trader kill cleared");
      retire(frame, UNIT);

      // Every combination of account, firm and trader kill
      for (int m = 1; m < 8; m++) begin
        if (m[HIER_ACCOUNT]) env.set_account_kill(1, 1);
        if (m[HIER_FIRM]) firm_kill(firm_a, 1);
        if (m[HIER_TRADER]) trader_kill(trader_b, 1);
        env.cycles(20);
        killed(hier_order(1, trader_b), hier_map_t'(m), trader_b, firm_a,
               $sformatf("kill levels %03b", m));
        frame = replace_of(resting, 140, PRICE);
        killed(frame, hier_map_t'(m), trader_b, firm_a, $sformatf("replace, kill levels %03b", m));
        if (m[HIER_ACCOUNT]) env.set_account_kill(1, 0);
        if (m[HIER_FIRM]) firm_kill(firm_a, 0);
        if (m[HIER_TRADER]) trader_kill(trader_b, 0);
      end
      env.cycles(20);

      // Kill and credit at different levels, each with its own detail
      trader_kill(trader_b, 1);
      set_firm_limit(firm_a, own(HIER_FIRM, firm_a));
      env.cycles(20);
      frame = hier_order(1, trader_b);
      send_wait(frame);
      expect_decision(frame, KILL_BIT | CREDIT_BIT, AT_FIRM, AT_TRADER, trader_b, firm_a,
                      "killed trader and full firm");
      trader_kill(trader_b, 0);
      set_firm_limit(firm_a, BIG);
      env.set_account_kill(1, 1);
      set_trader_limit(trader_c, own(HIER_TRADER, trader_c));
      env.cycles(20);
      frame = hier_order(1, trader_c);
      send_wait(frame);
      expect_decision(frame, KILL_BIT | CREDIT_BIT, AT_TRADER, AT_ACCOUNT, trader_c, firm_a,
                      "killed account and full trader");
      env.set_account_kill(1, 0);
      set_trader_limit(trader_c, BIG);
      env.cycles(20);

      // Kill writes landing inside a message
      for (int k = 0; k < 24; k++) mid_message(k % 2 == 0, k / 2);
      $display("%s: %0d messages inside a kill write killed, %0d passed, %0d answered mid-message",
               name, killed_mid, passed_mid, landed_mid);
      expectations++;
      if (landed_mid == 0)
        env.control_error($sformatf("%s: no kill write was answered inside a message", name));

      retire(resting, UNIT);
      retire(other_trader, UNIT);
      check_levels(1, firm_a, trader_b, "after every order is retired");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_bad_trader: a new order's trader out of range, and the trader
  // field of replaces and cancels ignored
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_bad_trader extends pbr_tb_hier_test;
    localparam logic [31:0] ACCOUNT_BIT = 32'h1 << CHK_BAD_ACCOUNT;

    function new(pbr_tb_env env);
      super.new(env, "hier_bad_trader");
      min_decisions    = 23;
      min_reports      = 6;
      min_expectations = 23;
      min_level_reads  = 13;
    endfunction

    task field_error(pbr_tb_frame frame, logic [31:0] bits, string what);
      send_wait(frame);
      expect_decision(frame, bits, 0, 0, 0, 0, what);
    endtask

    task scenario();
      pbr_tb_frame frame, main, change, cancel;
      int unsigned spare_trader = (trader_c + 1 < N_TRADERS) ? trader_c + 1 : 0;

      set_account(1, firm_a, BIG);
      env.cycles(20);

      // Traders of N_TRADERS and above
      field_error(hier_order(1, N_TRADERS), ACCOUNT_BIT, "trader N_TRADERS");
      field_error(hier_order(1, 32'hFFFF), ACCOUNT_BIT, "trader 0xFFFF");
      frame = hier_order(1, N_TRADERS);
      frame.beats[0][15:8] = 8'(N_SESSIONS);
      field_error(frame, ACCOUNT_BIT | (32'h1 << CHK_BAD_SESSION), "with a bad session");
      field_error(hier_order(1, N_TRADERS + 1, 0), ACCOUNT_BIT | (32'h1 << CHK_BAD_QUANTITY),
                  "with quantity 0");
      field_error(hier_order(1, N_TRADERS, 100, 0), ACCOUNT_BIT | (32'h1 << CHK_BAD_PRICE),
                  "with price 0");
      frame = hier_order(N_ACCOUNTS, 32'hFFFF);
      field_error(frame, ACCOUNT_BIT, "with a bad account");
      frame = hier_order(1, N_TRADERS);
      frame.beats[0][23:16] = 8'd3;
      field_error(frame, ACCOUNT_BIT | (32'h1 << CHK_BAD_SIDE), "with a bad side");

      // Field errors report alone, ahead of kill and credit
      env.set_account_kill(1, 1);
      firm_kill(firm_a, 1);
      set_trader_limit(trader_a, 0);
      env.cycles(20);
      field_error(hier_order(1, N_TRADERS), ACCOUNT_BIT, "on a killed account and firm");
      env.set_account_kill(1, 0);
      firm_kill(firm_a, 0);
      set_trader_limit(trader_a, BIG);
      env.cycles(20);

      // The top trader is in range
      frame = hier_order(1, trader_a);
      place(frame, "trader N_TRADERS - 1");
      check_level(HIER_TRADER, trader_a, "top trader");
      retire(frame, UNIT);

      // Replaces and cancels use the recorded trader. The trader they name
      // is killed and has no credit, or is out of range.
      main = hier_order(1, trader_b, 100);
      place(main, "order of trader b");
      set_trader_limit(spare_trader, 0);
      trader_kill(spare_trader, 1);
      env.cycles(20);
      change = replace_of(main, 150, PRICE, spare_trader);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "replace naming a killed trader");
      if (bitmap(change) === 32'h0) reserve_for(main, UNIT / 2);
      check_level(HIER_TRADER, trader_b, "replace naming another trader");
      check_level(HIER_TRADER, spare_trader, "replace naming another trader");
      report(REPORT_ACK_REPLACE, main);
      change = replace_of(main, 180, PRICE, 32'hFFFF);
      send_wait(change);
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "replace naming trader 0xFFFF");
      if (bitmap(change) === 32'h0) reserve_for(main, 30 * wide_t'(PRICE));
      report(REPORT_ACK_REPLACE, main);
      check_level(HIER_TRADER, trader_b, "replace naming trader 0xFFFF");
      cancel = cancel_of(main, 32'hFFFF);
      send_wait(cancel);
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel naming trader 0xFFFF");
      retire(main, 180 * wide_t'(PRICE));
      check_level(HIER_TRADER, trader_b, "cancel naming another trader");
      check_level(HIER_TRADER, spare_trader, "cancel naming another trader");
      check_level(HIER_FIRM, firm_a, "cancel naming another trader");
      trader_kill(spare_trader, 0);
      env.cycles(20);
      unknown_orders();
    endtask

    // An op on an order that is not live has no firm or trader, so the kill
    // of firm 0 and trader 0 must not reject it. The ops that follow a new
    // order on its port are decided while it is still in the pipeline.
    task unknown_orders();
      localparam logic [31:0] UNKNOWN_BIT = 32'h1 << CHK_UNKNOWN_ID;
      pbr_tb_frame refused_order, approved_order, change, cancel, ghost;
      trader_kill(0, 1);
      if (firm_a != 0) firm_kill(0, 1);
      trader_kill(trader_c, 1);
      env.cycles(20);

      // Never placed
      ghost = hier_order(1, trader_b, 100);
      change = replace_of(ghost, 150, PRICE);
      send_wait(change);
      expect_decision(change, UNKNOWN_BIT, 0, 0, 0, 0, "replace of an unknown order");
      cancel = cancel_of(ghost);
      send_wait(cancel);
      expect_decision(cancel, UNKNOWN_BIT, 0, 0, 0, 0, "cancel of an unknown order");

      // Right behind a new order that is refused
      refused_order = hier_order(1, trader_c, 100);
      cancel = cancel_of(refused_order);
      change = replace_of(refused_order, 150, PRICE);
      send(refused_order);
      send(cancel);
      send(change);
      env.wait_quiet(24);
      expect_decision(refused_order, KILL_BIT, 0, AT_TRADER, trader_c, firm_a,
                      "new order of a killed trader");
      expect_decision(cancel, UNKNOWN_BIT, 0, 0, 0, 0, "cancel right behind a refused order");
      expect_decision(change, UNKNOWN_BIT, 0, 0, 0, 0, "replace right behind a refused order");

      // Right behind a new order that is approved
      approved_order = hier_order(1, trader_b, 100);
      change = replace_of(approved_order, 150, PRICE);
      cancel = cancel_of(approved_order);
      send(approved_order);
      send(change);
      send(cancel);
      env.wait_quiet(24);
      expect_decision(approved_order, 0, 0, 0, trader_b, firm_a, "new order before a replace");
      expect_decision(change, 0, 0, 0, trader_b, firm_a, "replace right behind its new order");
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel right behind its replace");
      if (bitmap(approved_order) === 32'h0) placed(approved_order, UNIT);
      if (bitmap(change) === 32'h0) reserve_for(approved_order, UNIT / 2);
      check_levels(1, firm_a, trader_b, "replace right behind its new order");
      retire(approved_order, UNIT + UNIT / 2);
      approved_order = hier_order(1, trader_b, 100);
      cancel = cancel_of(approved_order);
      send(approved_order);
      send(cancel);
      env.wait_quiet(24);
      expect_decision(approved_order, 0, 0, 0, trader_b, firm_a, "new order before a cancel");
      expect_decision(cancel, 0, 0, 0, trader_b, firm_a, "cancel right behind its new order");
      if (bitmap(approved_order) === 32'h0) placed(approved_order, UNIT);
      retire(approved_order, UNIT);
      check_levels(1, firm_a, trader_b, "after the orders right behind each other");

      trader_kill(0, 0);
      if (firm_a != 0) firm_kill(0, 0);
      trader_kill(trader_c, 0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hier_registers: build registers, refused writes and level reads
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hier_registers extends pbr_tb_hier_test;
    function new(pbr_tb_env env);
      super.new(env, "hier_registers");
      min_decisions    = 3;
      min_reports      = 2;
      min_expectations = 21;
      min_level_reads  = 14;
    endfunction

    task refused_write(logic [15:0] addr, logic [31:0] data, string what);
      logic [1:0] response_code;
      env.axil.write(addr, data, response_code);
      expectations++;
      if (response_code !== AXI_SLVERR)
        env.control_error($sformatf("%s: %s: write of %08h to %04h answered %0d, expected SLVERR",
                                    name, what, data, addr, response_code));
    endtask

    task scenario();
      pbr_tb_frame frame, first, second;

      // Identification
      env.expect_read(REG_VERSION, VERSION_VALUE, "VERSION");
      env.expect_read(REG_BUILD1, {16'(N_TRADERS), 8'(N_FIRMS), 4'(STP_LEVELS), 1'b0, AUDIT_EN,
                                   PAIR_LIMIT_EN, THROTTLE_EN}, "BUILD1");
      env.expect_read(REG_FIRM_KILL, 32'h0, "FIRM_KILL");
      env.expect_read(REG_TRADER_KILL, 32'h0, "TRADER_KILL");
      expectations += 4;

      // Every level reads 0 after reset, the top indexes included
      check_level(HIER_FIRM, 0, "after reset");
      check_level(HIER_FIRM, N_FIRMS - 1, "after reset");
      check_level(HIER_TRADER, 0, "after reset");
      check_level(HIER_TRADER, N_TRADERS - 1, "after reset");

      // Refused kills change nothing and make no record
      refused_write(REG_FIRM_KILL, {1'b1, 31'(N_FIRMS)}, "FIRM_KILL of firm N_FIRMS");
      refused_write(REG_FIRM_KILL, 32'hFFFF_FFFF, "FIRM_KILL of the top index");
      refused_write(REG_TRADER_KILL, {1'b1, 31'(N_TRADERS)}, "TRADER_KILL of trader N_TRADERS");
      refused_write(REG_TRADER_KILL, 32'h8001_0000, "TRADER_KILL of trader 0x10000");

      // Refused commits: level tables past their depth, a firm out of range
      // with a zero credit limit, and the undefined table IDs
      env.write_shadow('0);
      refused_write(REG_COMMIT, {24'(N_TRADERS), 4'h0, 4'(TABLE_TRADER_RISK)},
                    "TRADER_RISK past the depth");
      refused_write(REG_COMMIT, {24'(N_FIRMS), 4'h0, 4'(TABLE_FIRM_RISK)}, "FIRM_RISK past the depth");
      refused_write(REG_COMMIT, {24'h0, 4'h0, 4'hE}, "table ID 0xE");
      refused_write(REG_COMMIT, {24'h0, 4'h0, 4'hF}, "table ID 0xF");
      set_account(1, firm_a, BIG);
      env.cycles(20);
      env.write_shadow('0);
      env.write(REG_SHADOW0 + 16'd32, 32'(N_FIRMS));
      refused_write(REG_COMMIT, {24'd1, 4'h0, 4'(TABLE_ACCOUNT_RISK)}, "ACCOUNT_RISK of firm N_FIRMS");
      env.write(REG_SHADOW0 + 16'd32, 32'h0000_FFFF);
      refused_write(REG_COMMIT, {24'd1, 4'h0, 4'(TABLE_ACCOUNT_RISK)}, "ACCOUNT_RISK of firm 0xFFFF");
      env.write(REG_SHADOW0 + 16'd32, 32'h0);
      env.cycles(20);

      // So the account keeps its limit and firm, and nobody is killed
      first = hier_order(1, trader_a, 100);
      place(first, "order after the refused writes");
      second = hier_order(1, 0, 100, PRICE, port_b);
      place(second, "order of trader 0 after the refused writes");
      check_levels(1, firm_a, trader_a, "after the refused writes");
      check_level(HIER_TRADER, 0, "after the refused writes");

      // Control reads out of range are refused, in range they are taken
      env.write(REG_SHADOW0, 32'(N_TRADERS));
      refused_write(REG_CTL_OP, 32'(CTL_OP_READ_TRADER), "read of trader N_TRADERS");
      env.write(REG_SHADOW0, 32'(N_FIRMS));
      refused_write(REG_CTL_OP, 32'(CTL_OP_READ_FIRM), "read of firm N_FIRMS");
      env.write(REG_SHADOW0, 32'(N_ACCOUNTS));
      refused_write(REG_CTL_OP, 32'(CTL_OP_READ_ACCOUNT), "read of account N_ACCOUNTS");
      refused_write(REG_CTL_OP, 32'h0, "code 0");
      check_level(HIER_TRADER, N_TRADERS - 1, "in range after the refused reads");
      check_level(HIER_FIRM, N_FIRMS - 1, "in range after the refused reads");

      // Limits at the top indexes are taken
      set_firm_limit(N_FIRMS - 1, 0);
      set_trader_limit(N_TRADERS - 1, 0);
      env.cycles(20);
      frame = hier_order(1, trader_a, 1);
      send_wait(frame);
      expect_decision(frame, CREDIT_BIT, AT_FIRM | AT_TRADER, 0, trader_a, firm_a,
                      "top firm and trader with limit 0");

      retire(first, UNIT);
      retire(second, UNIT);
      check_all_levels("after every order is retired");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection of the hierarchy tests by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test hier_test(string name, pbr_tb_env env);
    pbr_tb_test_hier_firm_credit test_firm_credit;
    pbr_tb_test_hier_release     test_release;
    pbr_tb_test_hier_move        test_move;
    pbr_tb_test_hier_replace     test_replace;
    pbr_tb_test_hier_kill        test_kill;
    pbr_tb_test_hier_bad_trader  test_bad_trader;
    pbr_tb_test_hier_registers   test_registers;
    case (name)
      "hier_firm_credit": begin
        test_firm_credit = new(env);
        return test_firm_credit;
      end
      "hier_release": begin
        test_release = new(env);
        return test_release;
      end
      "hier_move": begin
        test_move = new(env);
        return test_move;
      end
      "hier_replace": begin
        test_replace = new(env);
        return test_replace;
      end
      "hier_kill": begin
        test_kill = new(env);
        return test_kill;
      end
      "hier_bad_trader": begin
        test_bad_trader = new(env);
        return test_bad_trader;
      end
      "hier_registers": begin
        test_registers = new(env);
        return test_registers;
      end
      default: return null;
    endcase
  endfunction
