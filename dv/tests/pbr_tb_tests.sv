// =============================================================================
// pbr_tb_tests.sv : top-level tests selected by name
// =============================================================================

package pbr_tb_tests_pkg;

  import pbr_pkg::*;
  import pbr_tb_regs_pkg::*;
  import pbr_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Base test: common setup, order builders and the final verdict
  // ---------------------------------------------------------------------------
  class pbr_tb_test;
    pbr_tb_env   env;
    string       name;
    int unsigned min_decisions                       = 1;
    int unsigned min_reports;
    int unsigned next_client_order_id[int unsigned];
    pbr_tb_frame live[longint];
    int unsigned accounts_used;
    int unsigned symbols_used                        = 4;

    localparam longint REFERENCE_PRICE = 1_000_000;
    localparam int unsigned REFERENCE_BPS = 500;

    function new(pbr_tb_env env, string name);
      this.env = env;
      this.name = name;
      accounts_used = (N_ACCOUNTS < 8) ? N_ACCOUNTS : 8;
    endfunction

    virtual task body();
    endtask

    // Symbol keys are eight ASCII bytes, SYM00000 and up
    static function logic [63:0] key_of(int unsigned index);
      logic [63:0] key = {"SYM", 40'h0};
      int unsigned value = index;
      for (int b = 0; b < 5; b++) begin
        key[8*b+:8] = 8'h30 + 8'(value % 10);
        value /= 10;
      end
      return key;
    endfunction

    function logic [31:0] fresh_client_order_id(int unsigned port);
      if (!next_client_order_id.exists(port)) next_client_order_id[port] = 1;
      return next_client_order_id[port]++;
    endfunction

    // Builders
    function pbr_tb_frame order(int unsigned port, int unsigned session, int unsigned account,
                                int unsigned symbol, logic [7:0] side, longint quantity,
                                longint price, logic [31:0] client_order_id = 0,
                                logic [7:0] message_type = MSG_NEW, int unsigned trader = 0);
      pbr_tb_frame frame;
      if (client_order_id == 0) client_order_id = fresh_client_order_id(port);
      frame = pbr_tb_frame::order(
          port,
          message_type,
          session,
          account,
          side,
          1'b0,
          key_of(
              symbol
          ),
          client_order_id,
          32'(quantity),
          64'(price),
          trader
      );
      return frame;
    endfunction

    function pbr_tb_frame follow_up(pbr_tb_frame original, logic [7:0] message_type,
                                    longint quantity, longint price);
      pbr_tb_frame frame = pbr_tb_frame::order(
          original.port,
          message_type,
          original.session(),
          original.account(),
          original.side(),
          original.locate(),
          original.key(),
          original.client_order_id(),
          32'(quantity),
          64'(price)
      );
      frame.set_short_exempt(original.short_exempt());
      return frame;
    endfunction

    function void send(pbr_tb_frame frame);
      if (frame.message_type() == MSG_NEW)
        live[pbr_tb_model::order_key(frame.port, frame.client_order_id())] = frame;
      env.ports[frame.port].send(frame);
    endfunction

    // Sends one frame and waits for it to be decided
    task send_wait(pbr_tb_frame frame, int unsigned after = 24);
      send(frame);
      env.wait_quiet(after);
    endtask

    // ---------------------------------------------------------------------------
    // Setup shared by every test
    // ---------------------------------------------------------------------------
    task setup();
      env.reset();
      configure();
    endtask

    task configure();
      env.wait_init();
      env.check_identity();
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.set_tick_class(1, 100);
      env.set_lot_class(1, 10);
      for (int s = 0; s < symbols_used; s++)
        env.insert_symbol(key_of(s), s, (s == 2) ? 1 : 0, (s == 2) ? 1 : 0);
      for (int s = 0; s < symbols_used; s++)
        if (s != 3) env.send_reference(s, REFERENCE_BPS, REFERENCE_PRICE);
      env.quote_all_symbols();
      for (int a = 0; a < accounts_used; a++) begin
        env.set_account_order(a, 100_000, wide_t'(1) << 80);
        env.set_account_risk(a, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40);
      end
      env.wait_quiet(40);
    endtask

    task finish();
      int unsigned errors;
      env.wait_quiet(64);
      env.scoreboard.final_check();
      env.check_counters();
      errors = env.total_errors();
      $display(
          "%s: %0d decisions, %0d approvals, %0d copies, %0d reports checked, %0d decided by either value, %0d with STALE left free",
          name, env.scoreboard.decisions_checked, env.scoreboard.approvals_checked,
          env.scoreboard.copies_checked, env.scoreboard.reports_checked,
          env.scoreboard.ambiguous_decisions, env.scoreboard.stale_from_range);
      if (env.scoreboard.decisions_checked < longint'(min_decisions)) begin
        $error("%s: only %0d decisions checked, at least %0d needed", name,
               env.scoreboard.decisions_checked, min_decisions);
      end else if (env.scoreboard.reports_checked < longint'(min_reports)) begin
        $error("%s: only %0d reports checked, at least %0d needed", name,
               env.scoreboard.reports_checked, min_reports);
      end else if (errors == 0) $display("TEST PASSED %s", name);
      if (errors != 0) $display("TEST FAILED %s: %0d errors", name, errors);
    endtask

    task run();
      setup();
      body();
      finish();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // smoke: one approval, one band reject, one cancel, then every route
  // ---------------------------------------------------------------------------
  class pbr_tb_test_smoke extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "smoke");
      min_decisions = 3 + N_PORTS * N_SESSIONS;
    endfunction

    task body();
      pbr_tb_frame first = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE);
      send_wait(first);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 100, 2 * REFERENCE_PRICE));
      send_wait(follow_up(first, MSG_CANCEL, 0, 0));
      env.check_account(1);
      env.check_pair(1, key_of(0));

      // One order from every port to every session
      for (int p = 0; p < N_PORTS; p++)
        for (int s = 0; s < N_SESSIONS; s++)
          send(order(p, s, 2, 1, SIDE_SELL, 10, REFERENCE_PRICE));
      env.wait_quiet(40);
      if (env.scoreboard.approvals_checked != longint'(2 + N_PORTS * N_SESSIONS))
        env.control_error($sformatf(
                          "smoke: %0d approvals, expected one per route, the first and its cancel",
                          env.scoreboard.approvals_checked
                          ));
      env.check_account(2);
      env.check_pair(2, key_of(1));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // checks: every message type, report type and check bit on one port
  // ---------------------------------------------------------------------------
  class pbr_tb_test_checks extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "checks");
      min_decisions = 40;
      min_reports   = 10;
    endfunction

    function pbr_tb_frame malformed(int unsigned variant);
      pbr_tb_frame frame = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
      case (variant)
        0: frame.keeps[2] = 8'h0F;
        1: begin
          frame.lasts[5] = 1;
          frame.beats = frame.beats[0:5];
          frame.keeps = frame.keeps[0:5];
          frame.lasts = frame.lasts[0:5];
        end
        2: frame.beats[0][7:0] = 8'h07;
        default: begin
          frame.lasts[7] = 0;
          frame.beats.push_back(64'h1111);
          frame.keeps.push_back(8'hFF);
          frame.lasts.push_back(1);
        end
      endcase
      return frame;
    endfunction

    task body();
      pbr_tb_frame base, grow, other;
      int unsigned sym_attr = 1;

      // Malformed frames
      for (int v = 0; v < 4; v++) send_wait(malformed(v));

      // Field checks
      send_wait(order(0, N_SESSIONS, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 'hFFFF, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 0, 3, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 0, REFERENCE_PRICE));
      if (QTY_W < 32) send_wait(order(0, 0, 1, 0, SIDE_BUY, longint'(1) << QTY_W, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, 0));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, -5));
      if (PRICE_W < 64) send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, longint'(1) << (PRICE_W - 1)));
      send_wait(order(0, N_SESSIONS, 'hFFFF, 0, 8'd4, 0, 0));

      // Kill, with the registers read back
      env.set_global_kill(1);
      env.cycles(20);
      env.expect_read(REG_KILL, 32'h1, "KILL");
      env.expect_read(REG_STATUS, 32'h5, "STATUS with global kill");
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_global_kill(0);
      env.set_kill_pin(1);
      env.cycles(20);
      env.expect_read(REG_STATUS, 32'h7, "STATUS with the kill pin");
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_kill_pin(0);
      env.set_session_kill(8'h01);
      env.cycles(20);
      env.expect_read(REG_SESSION_KILL, 32'h1, "SESSION_KILL");
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_session_kill(8'h00);
      env.set_account_kill(1, 1);
      env.cycles(20);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_account_kill(1, 0);
      env.cycles(20);

      // Symbol, attributes and reference
      send_wait(order(0, 0, 1, 50, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_symbol_attr(sym_attr, 0, 0, 1);
      env.cycles(20);
      send_wait(order(0, 0, 1, sym_attr, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_symbol_attr(sym_attr, 1, 0, 0);
      env.cycles(20);
      send_wait(order(0, 0, 1, sym_attr, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_symbol_attr(sym_attr, 0, 1, 0);
      env.cycles(20);
      send_wait(order(0, 0, 1, sym_attr, SIDE_SHORT, 10, REFERENCE_PRICE));
      other = order(0, 0, 1, sym_attr, SIDE_SHORT, 10, REFERENCE_PRICE);
      other.beats[0][24] = 1'b1;
      send_wait(other);
      env.set_symbol_attr(sym_attr, 1, 1, 0);
      env.cycles(20);
      send_wait(order(0, 0, 1, sym_attr, SIDE_SHORT, 10, REFERENCE_PRICE));
      env.set_symbol_attr(sym_attr, 0, 0, 0);
      env.cycles(20);
      send_wait(order(0, 0, 1, 3, SIDE_BUY, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE + REFERENCE_PRICE / 10));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE - REFERENCE_PRICE / 10));
      send_wait(order(0, 0, 1, 2, SIDE_BUY, 10, REFERENCE_PRICE + 50));
      send_wait(order(0, 0, 1, 2, SIDE_BUY, 15, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 2, SIDE_BUY, 20, REFERENCE_PRICE + 100));

      // Staleness: age the reference past a short limit, then refresh it
      env.set_stale_limit(1_000_000);
      env.sys.tod_jump <= 2_000_000;
      env.sys.tod_jump_valid <= 1'b1;
      env.cycles(1);
      env.sys.tod_jump_valid <= 1'b0;
      env.cycles(20);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, 2 * REFERENCE_PRICE));
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.cycles(30);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.invalidate_reference(1);
      env.cycles(20);
      send_wait(order(0, 0, 1, 1, SIDE_BUY, 10, REFERENCE_PRICE));
      env.send_reference(1, 20000, REFERENCE_PRICE);
      env.send_reference(N_SYMBOLS, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_reference(1, REFERENCE_BPS, -7);
      env.cycles(30);
      send_wait(order(0, 0, 1, 1, SIDE_BUY, 10, REFERENCE_PRICE * 19 / 10));

      // Per-order limits
      env.set_account_order(2, 50, 40 * REFERENCE_PRICE);
      env.cycles(20);
      send_wait(order(0, 0, 2, 0, SIDE_BUY, 51, REFERENCE_PRICE));
      send_wait(order(0, 0, 2, 0, SIDE_BUY, 41, REFERENCE_PRICE));
      send_wait(order(0, 0, 2, 0, SIDE_BUY, 40, REFERENCE_PRICE));

      // Book: duplicate, unknown, mismatch, pending, replace both ways
      base = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE);
      send_wait(base);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, base.client_order_id()));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, 32'hFFFF_0000, MSG_CANCEL));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, 32'hFFFF_0000, MSG_REPLACE));
      other = follow_up(base, MSG_CANCEL, 0, 0);
      other.beats[0][23:16] = SIDE_SELL;
      send_wait(other);
      other = follow_up(base, MSG_REPLACE, 120, REFERENCE_PRICE);
      other.beats[1] = key_of(1);
      send_wait(other);
      other = follow_up(base, MSG_REPLACE, 120, 2 * REFERENCE_PRICE);
      other.beats[0][23:16] = SIDE_SELL;
      send_wait(other);
      grow = follow_up(base, MSG_REPLACE, 150, REFERENCE_PRICE + 1000);
      send_wait(grow);
      send_wait(follow_up(base, MSG_REPLACE, 160, REFERENCE_PRICE));
      env.send_report(REPORT_ACK_REPLACE, 0, base.client_order_id());
      env.wait_quiet(24);
      send_wait(follow_up(base, MSG_REPLACE, 60, REFERENCE_PRICE));
      env.send_report(REPORT_FILL, 0, base.client_order_id(), 30);
      env.wait_quiet(24);
      env.check_account(1);
      env.check_pair(1, key_of(0));
      env.send_report(REPORT_REJECT_REPLACE, 0, base.client_order_id());
      env.send_report(REPORT_ACK_NEW, 0, base.client_order_id());
      env.send_report(REPORT_REJECT_CANCEL, 0, base.client_order_id());
      send_wait(follow_up(base, MSG_CANCEL, 0, 0));
      send_wait(follow_up(base, MSG_CANCEL, 0, 0));
      env.send_report(REPORT_REJECT_CANCEL, 0, base.client_order_id());
      env.send_report(REPORT_FILL, 0, base.client_order_id(), 10);
      env.check_account(1);
      env.check_pair(1, key_of(0));
      env.send_report(REPORT_CANCEL_CONFIRM, 0, base.client_order_id());
      env.send_report(REPORT_CANCEL_CONFIRM, 0, base.client_order_id());
      env.check_account(1);
      env.check_pair(1, key_of(0));

      // Orders read back, position load, registers and symbol commands
      grow = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE);
      send_wait(grow);
      send_wait(follow_up(grow, MSG_REPLACE, 90, REFERENCE_PRICE + 100));
      env.send_report(REPORT_FILL, 0, grow.client_order_id(), 25);
      env.check_order(0, grow.client_order_id());
      send_wait(follow_up(grow, MSG_CANCEL, 0, 0));
      env.check_order(0, grow.client_order_id());
      env.check_order(0, 32'h7777_7777);
      env.load_position(1, key_of(2), -500, 1);
      env.check_pair(1, key_of(2));
      send_wait(order(0, 0, 1, 2, SIDE_SHORT, 20, REFERENCE_PRICE));
      env.check_pair(1, key_of(2));
      env.check_unmapped();
      env.check_access_rules();
      env.expect_symbol(SYM_INSERT, key_of(0), N_SYMBOLS, SYM_BAD_INDEX);
      env.expect_read(REG_STATUS, 32'h1, "STATUS");
      env.expect_symbol(SYM_INSERT, key_of(0), 40, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, key_of(40), 0, SYM_DUPLICATE);
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.cycles(30);
      env.expect_symbol(SYM_INSERT, key_of(41), N_SYMBOLS, SYM_BAD_INDEX);
      env.expect_symbol(SYM_DELETE, key_of(42), 0, SYM_NOT_FOUND);
      env.set_symbol_classes(key_of(0), 1, 1);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 15, REFERENCE_PRICE + 50));
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 20, REFERENCE_PRICE + 100));
      env.set_symbol_classes(key_of(0), 0, 0);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 15, REFERENCE_PRICE + 50));
      env.expect_symbol(SYM_DELETE, key_of(1), 0, SYM_DONE);
      send_wait(order(0, 0, 1, 1, SIDE_BUY, 10, REFERENCE_PRICE));
      env.insert_symbol(key_of(1), 1);
      send_wait(order(0, 0, 1, 1, SIDE_BUY, 10, REFERENCE_PRICE));
      env.send_reference(1, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_quote(1, 0, 0);
      env.cycles(30);
      send_wait(order(0, 0, 1, 1, SIDE_BUY, 10, REFERENCE_PRICE));

      // Reports: reject of a new order, overfill, malformed
      base = order(0, 0, 1, 0, SIDE_SELL, 100, REFERENCE_PRICE);
      send_wait(base);
      env.send_report(REPORT_REJECT_NEW, 0, base.client_order_id());
      base = order(0, 0, 1, 0, SIDE_SHORT, 100, REFERENCE_PRICE);
      send_wait(base);
      env.send_report(REPORT_FILL, 0, base.client_order_id(), 150);
      env.send_report(9, 0, base.client_order_id());
      env.send_report(REPORT_FILL, N_PORTS, base.client_order_id(), 5);
      env.send_report(REPORT_FILL, 0, base.client_order_id(), 0);
      env.wait_quiet(24);
      env.check_account(1);
      env.check_pair(1, key_of(0));

      // Credit and position limits
      env.set_account_risk(3, 250 * REFERENCE_PRICE, 300, 200);
      env.cycles(20);
      send_wait(order(0, 0, 3, 0, SIDE_BUY, 200, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_BUY, 100, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 1, SIDE_SELL, 40, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 1, SIDE_SELL, 11, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 1, SIDE_SELL, 10, REFERENCE_PRICE));
      env.set_account_risk(3, wide_t'(1) << 60, 250, 30);
      env.cycles(20);
      send_wait(order(0, 0, 3, 0, SIDE_BUY, 60, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_BUY, 50, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_SELL, 40, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_SHORT, 20, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_SELL, 10, REFERENCE_PRICE));
      send_wait(order(0, 0, 3, 0, SIDE_SELL, 1, REFERENCE_PRICE));
      env.check_account(3);
      env.check_pair(3, key_of(0));

      // Throttles: a message bucket, then a notional bucket
      if (THROTTLE_EN) begin
        env.set_throttle(0, 4, 1000, 1000, 0, 0, 1, 0);
        env.cycles(20);
        send(order(0, 0, 4, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        send_wait(order(0, 0, 4, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.set_throttle(1, 1, 0, 0, 4, 32'(10 * REFERENCE_PRICE >> 4), 0, 1);
        env.cycles(20);
        send(order(0, 1 % N_SESSIONS, 5, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        send_wait(order(0, 1 % N_SESSIONS, 5, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.check_throttle(4);
        env.set_throttle(1, 1, 0, 0, 0, 0, 0, 0);
        env.set_throttle(0, 4, 0, 0, 0, 0, 0, 0);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // random: ports, sessions, a random mix, reports and backpressure
  // ---------------------------------------------------------------------------
  class pbr_tb_test_random extends pbr_tb_test;
    int unsigned orders            = 3000;
    int unsigned random_symbols    = 16;
    int unsigned session_throttles = 1;
    int unsigned notional_shift    = 22;
    int unsigned write_gap         = 900;
    bit          require_options;
    bit          writing;
    bit          stp;
    bit          quotes;
    longint unsigned short_parts[8];
    longint unsigned exempt_ignored;
    pbr_tb_frame flagged[$];
    logic [2:0]  parts_of[longint];

    function new(pbr_tb_env env);
      super.new(env, "random");
      min_decisions = 1000;
      min_reports   = 100;
      void'($value$plusargs("ORDERS=%d", orders));
      void'($value$plusargs("SESSION_THROTTLES=%d", session_throttles));
      void'($value$plusargs("NOTIONAL_SHIFT=%d", notional_shift));
      require_options = $test$plusargs("REQUIRE_OPTIONS");
      stp = $test$plusargs("STP");
      quotes = $test$plusargs("QUOTES");
      void'($value$plusargs("SYMBOLS=%d", random_symbols));
    endfunction

    // Every port and session carried approved orders. With REQUIRE_OPTIONS
    // the checks of each option in the build must also have failed.
    function void check_reach();
      string line = "random: failed checks by bit";
      int unsigned needed[$];
      foreach (env.scoreboard.check_failures[b])
      line = {line, $sformatf(" %0d:%0d", b, env.scoreboard.check_failures[b])};
      $display("%s", line);
      for (int p = 0; p < N_PORTS; p++)
      if (!env.scoreboard.port_approvals.exists(p))
        env.control_error($sformatf("random: no approved order from port %0d", p));
      for (int s = 0; s < N_SESSIONS; s++)
      if (!env.scoreboard.session_approvals.exists(s))
        env.control_error($sformatf("random: no approved order to session %0d", s));
      if (THROTTLE_EN && require_options) begin
        needed.push_back(32'(CHK_RATE));
      end
      if (PAIR_LIMIT_EN && require_options) begin
        needed.push_back(32'(CHK_LONG_LIMIT));
        needed.push_back(32'(CHK_SHORT_LIMIT));
      end
      if (STP_EN && stp) needed.push_back(32'(CHK_SELF_TRADE));
      if (quotes) begin
        needed.push_back(32'(CHK_SHORT_SALE));
        short_reach();
      end
      foreach (needed[i])
      if (!env.scoreboard.check_failures.exists(needed[i]))
        env.control_error($sformatf("random: check bit %0d never failed", needed[i]));
    endfunction

    function void set_sinks();
      foreach (env.response_monitors[p]) begin
        env.response_monitors[p].sink.mode = ready_mode_e'($urandom_range(2));
      end
      foreach (env.session_monitors[s]) begin
        env.session_monitors[s].sink.mode = ready_mode_e'($urandom_range(2));
      end
      env.audit_monitor.sink.mode = ready_mode_e'($urandom_range(2));
    endfunction

    function pbr_tb_frame pick_live();
      longint key;
      if (live.size() == 0) return null;
      void'(live.first(key));
      repeat ($urandom_range(live.size() - 1)) void'(live.next(key));
      return live[key];
    endfunction

    // Malformed frames of every kind
    function pbr_tb_frame malformed(int unsigned port);
      pbr_tb_frame frame = order(port, 0, 0, 0, SIDE_BUY, 1, REFERENCE_PRICE);
      int unsigned cut = $urandom_range(6);
      case ($urandom_range(
          3
      ))
        0: frame.keeps[$urandom_range(frame.keeps.size()-1)] = 8'h7F;
        1: begin
          frame.beats = frame.beats[0:cut];
          frame.keeps = frame.keeps[0:cut];
          frame.lasts = frame.lasts[0:cut];
          frame.lasts[cut] = 1;
        end
        2: begin
          frame.lasts[7] = 0;
          repeat ($urandom_range(
              3, 1
          )) begin
            frame.beats.push_back({$urandom(), $urandom()});
            frame.keeps.push_back(8'hFF);
            frame.lasts.push_back(0);
          end
          frame.lasts[frame.lasts.size()-1] = 1;
        end
        default: frame.beats[0][7:0] = 8'($urandom_range(255, 4));
      endcase
      return frame;
    endfunction

    virtual function pbr_tb_frame random_frame(int unsigned port);
      int unsigned choice = $urandom_range(99);
      int unsigned session = $urandom_range(N_SESSIONS - 1);
      int unsigned account = $urandom_range(accounts_used - 1);
      int unsigned symbol = $urandom_range(random_symbols - 1);
      logic [7:0] side = 8'($urandom_range(2));
      longint quantity = longint'($urandom_range(200, 1));
      longint price = REFERENCE_PRICE + longint'($urandom_range(120_000)) - 60_000;
      pbr_tb_frame original = pick_live();
      pbr_tb_frame frame;

      // Follow-ups of a live order of this port
      if (choice >= 60 && choice < 92 && original != null && original.port == port) begin
        if (choice < 75) begin
          frame = follow_up(original, MSG_CANCEL, 0, 0);
          if ($urandom_range(19) == 0) frame.beats[0][15:8] = 8'((original.session() + 1) % 8);
          return frame;
        end
        return follow_up(original, MSG_REPLACE, longint'($urandom_range(300, 1)), price);
      end
      if (choice >= 97) return malformed(port);
      if (choice == 96 && original != null && original.port == port)
        return order(
            port, session, account, symbol, side, quantity, price, original.client_order_id()
        );
      return order(port, session, account, symbol, side, quantity, price);
    endfunction

    function void random_report();
      int unsigned kinds[] = '{1, 2, 3, 3, 3, 3, 4, 5, 6, 7, 7};
      int unsigned kind = kinds[$urandom_range(kinds.size()-1)];
      longint quantity = longint'($urandom_range(120, 1));
      pbr_tb_frame original = pick_live();
      longint key;
      if (original == null) return;
      key = pbr_tb_model::order_key(original.port, original.client_order_id());

      // Fills that close the order exactly, or overfill it by one
      if (kind == REPORT_FILL && env.model.orders.exists(key) && $urandom_range(2) == 0)
        quantity = env.model.orders[key].open_quantity() + longint'($urandom_range(1));
      if ($urandom_range(49) == 0) kind = $urandom_range(15, 8);
      env.send_report(kind, original.port, original.client_order_id(), 32'(quantity));
      if ($urandom_range(9) == 0) live.delete(key);
    endfunction

    // With +STP the odd accounts have the STP enable set, and under traffic
    // one write in four of their limits clears it
    task account_risk(int unsigned account, wide_t credit, logic [63:0] long_limit,
                      logic [63:0] short_limit);
      bit enable = stp && account % 2 == 1 && !(writing && $urandom_range(3) == 0);
      env.set_account_risk(account, credit, long_limit, short_limit, enable);
    endtask

    // Limits, kills and references changed under traffic
    virtual task random_write();
      table_write();
    endtask

    // Derived tests that want these writes alone call this task. Verilator
    // 5.052 dispatches a class-scoped call such as
    // pbr_tb_test_random::random_write() to the override, which would run a
    // derived test's own writes in its place.
    task table_write();
      int unsigned account = $urandom_range(accounts_used - 1);
      int unsigned choice = $urandom_range(5);
      int unsigned symbol = $urandom_range(random_symbols - 1, 4);
      int unsigned bps = $urandom_range(800, 300);
      logic [7:0] mask = ($urandom_range(1) == 0) ? 8'h00 : 8'(1 << $urandom_range(7));
      wide_t credit = wide_t'($urandom_range(30_000, 5_000)) * REFERENCE_PRICE;
      case (choice)
        0:
        env.set_account_order(account, wide_t'($urandom_range(250, 100)), wide_t'(1) << 80,
                              quotes && account % 2 == 0);
        1: env.set_account_kill(account, $urandom_range(3) == 0);
        2: account_risk(account, credit, 64'($urandom_range(2000, 500)), 1500);
        3: env.send_reference(symbol % 3, bps, REFERENCE_PRICE);
        4: env.send_reference(symbol, bps, REFERENCE_PRICE + 1000);
        default: env.set_session_kill(mask);
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Quotes, restriction and exempt traffic (+QUOTES)
    // -------------------------------------------------------------------------
    // Bids sit in the price range of the orders, so sells short fall on both
    // sides of them. A few are no bid or past the price range.
    function void random_quote(int unsigned symbol);
      logic [63:0] bid;
      case ($urandom_range(9))
        0, 1, 2: bid = 0;
        3: bid = -64'sd1000;
        4: bid = 64'h7FFF_FFFF_FFFF_FFFF;
        default: bid = 64'(REFERENCE_PRICE + longint'($urandom_range(80_000)) - 40_000);
      endcase
      env.send_quote(symbol, 1'($urandom_range(1)), bid);
    endfunction

    // Records of an unknown kind, or of an index past the table
    function void dropped_record();
      logic [127:0] data = '0;
      data[127:64] = 64'(REFERENCE_PRICE);
      data[REF_RESTRICT_BIT] = 1'b1;
      if ($urandom_range(1) == 0) begin
        data[31:0] = $urandom_range(random_symbols - 1);
        data[REF_KIND_LSB+:REF_KIND_W] = 4'($urandom_range(15, 2));
      end else begin
        data[31:0] = N_SYMBOLS + $urandom_range(100);
        data[REF_KIND_LSB+:REF_KIND_W] = 4'($urandom_range(1));
      end
      env.send_reference_record(data);
    endfunction

    task quote_write();
      int unsigned account = $urandom_range(accounts_used - 1);
      case ($urandom_range(4))
        0, 1: random_quote($urandom_range(random_symbols - 1));
        2: env.set_account_order(account, 100_000, wide_t'(1) << 80, 1'($urandom_range(1)));
        3: env.set_symbol_attr($urandom_range(random_symbols - 1, 1), 0, 1'($urandom_range(1)), 0);
        default: dropped_record();
      endcase
    endtask

    // Even accounts may sell short exempt, symbols 1 to 3 need a locate
    task quote_setup();
      for (int a = 0; a < accounts_used; a++)
        env.set_account_order(a, 100_000, wide_t'(1) << 80, a % 2 == 0);
      for (int s = 1; s < 4 && s < random_symbols; s++) env.set_symbol_attr(s, 0, 1, 0);
      for (int s = 0; s < random_symbols; s++) random_quote(s);
      if (AUDIT_EN) begin
        fork
          watch_short_parts();
        join_none
      end
    endtask

    // Locate and exempt flags on new orders and replaces
    function pbr_tb_frame with_flags(pbr_tb_frame frame);
      if (frame.malformed() || frame.message_type() == MSG_CANCEL) return frame;
      frame.beats[0][24+FLAG_LOCATE] = $urandom_range(3) == 0;
      frame.beats[0][24+FLAG_SHORT_EXEMPT] = $urandom_range(2) == 0;
      if (frame.side() == SIDE_SHORT && frame.beats[0][24+FLAG_SHORT_EXEMPT])
        flagged.push_back(frame);
      return frame;
    endfunction

    task watch_short_parts();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1 &&
            vif.data[7:0] == AUD_DECISION) begin
          logic [2:0] parts = vif.data[448+52+:3];
          parts_of[longint'(vif.data[63:32])] = parts;
          short_parts[parts]++;
        end
      end
    endtask

    // Each combination of failed parts, and the exempt flag ignored, were
    // seen in the audit records
    function void short_reach();
      int unsigned combinations[5] = '{1, 2, 4, 3, 5};
      if (!AUDIT_EN) return;
      foreach (flagged[k])
        if (flagged[k].seq >= 0 && parts_of.exists(flagged[k].seq) &&
            parts_of[flagged[k].seq][2:1] != 0)
          exempt_ignored++;
      $display("random: short-sale parts locate %0d, at bid %0d, no bid %0d, locate and at bid %0d, locate and no bid %0d",
               short_parts[1], short_parts[2], short_parts[4], short_parts[3], short_parts[5]);
      $display("random: %0d of %0d sells short with the exempt flag failed the price part",
               exempt_ignored, flagged.size());
      foreach (combinations[k])
        if (short_parts[combinations[k]] == 0)
          env.control_error($sformatf("random: short-sale parts %03b never failed together",
                                      3'(combinations[k])));
      if (short_parts[6] != 0 || short_parts[7] != 0)
        env.control_error("random: both price parts failed in one decision");
      if (exempt_ignored == 0) env.control_error("random: the exempt flag was never ignored");
    endfunction

    task body();
      int unsigned sent = 0;
      for (int s = symbols_used; s < random_symbols; s++) begin
        env.insert_symbol(key_of(s), s);
        env.send_reference(s, REFERENCE_BPS, REFERENCE_PRICE);
        env.send_quote(s, 0, 0);
      end
      for (int a = 0; a < accounts_used; a++) begin
        account_risk(a, 20_000 * REFERENCE_PRICE, 1500, 1500);
        if (a % 3 == 0) env.set_throttle(0, a, 200, 4000, 7'(notional_shift), 3000, 1, 1);
      end
      for (int s = 0; s < session_throttles && s < N_SESSIONS; s++)
        env.set_throttle(1, s, 100, 2000, 23, 3000, 1, 1);
      if (quotes) quote_setup();
      env.wait_quiet(40);
      set_sinks();
      fork
        begin
          writing = 1;
          forever begin
            env.cycles($urandom_range(write_gap, write_gap / 3));
            if (sent >= orders) break;
            if (quotes && $urandom_range(2) == 0) quote_write();
            else random_write();
          end
          writing = 0;
        end
      join_none
      while (sent < orders) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (env.ports[p].queue.size() < 2 && sent < orders) begin
            send(quotes ? with_flags(random_frame(p)) : random_frame(p));
            sent++;
          end
        end
        if ($urandom_range(3) == 0) random_report();
        if (quotes && $urandom_range(31) == 0) random_quote($urandom_range(random_symbols - 1));
        if ($urandom_range(999) == 0) set_sinks();
        env.cycles(1);
      end
      wait (!writing);
      env.wait_quiet(100);
      foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = READY_ALWAYS;
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_ALWAYS;
      env.audit_monitor.sink.mode = READY_ALWAYS;
      env.wait_quiet(64);
      for (int a = 0; a < accounts_used; a++) begin
        env.check_account(a);
        for (int s = 0; s < random_symbols; s++) env.check_pair(a, key_of(s));
      end
      check_reach();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // latency: uncontended first beat after the last ingress beat
  // ---------------------------------------------------------------------------
  class pbr_tb_test_latency extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "latency");
      min_decisions = 18;
    endfunction

    task body();
      pbr_tb_frame first, second;
      int unsigned seen[int unsigned][int];
      env.scoreboard.measure_latency = 1;

      // Lone messages, approved and rejected
      for (int k = 0; k < 2; k++) begin
        first = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
        send_wait(first, 40);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, 2 * REFERENCE_PRICE), 40);
        send_wait(follow_up(first, MSG_REPLACE, 20, REFERENCE_PRICE), 40);
        send_wait(follow_up(first, MSG_REPLACE, 20, REFERENCE_PRICE), 40);
        send_wait(follow_up(first, MSG_CANCEL, 0, 0), 40);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE, 32'hFFFF_FF00, MSG_CANCEL), 40);
      end

      // Follow-ups right behind their order on one port. Their session copies
      // wait for the order's own copy, so only responses are timed.
      env.scoreboard.measure_egress = 0;
      env.ports[0].back_to_back = 1;
      first = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
      send(first);
      send_wait(follow_up(first, MSG_CANCEL, 0, 0), 40);
      first = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
      send(first);
      send_wait(follow_up(first, MSG_REPLACE, 30, REFERENCE_PRICE), 40);
      first = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE);
      send(first);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE, first.client_order_id()), 40);
      env.ports[0].back_to_back = 0;

      env.scoreboard.print_latency();
      foreach (env.scoreboard.latency.samples[name, cycles]) begin
        int unsigned beats = name.substr(name.len() - 7, name.len() - 7).atoi();
        if (cycles > STAGE_OUTPUT)
          env.control_error($sformatf("%s: %0d cycles, above 10", name, cycles));
        seen[beats][cycles] = 1;
      end
      foreach (seen[beats])
        if (seen[beats].size() != 1) begin
          env.control_error(
              $sformatf(
              "%0d-beat messages leave after %0d different latencies", beats, seen[beats].size()));
        end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // throughput: every port back to back, one account and one symbol
  // ---------------------------------------------------------------------------
  class pbr_tb_test_throughput extends pbr_tb_test;
    int unsigned window   = 100_000;
    int unsigned admitted = 1000;

    function new(pbr_tb_env env);
      super.new(env, "throughput");
      void'($value$plusargs("WINDOW=%d", window));
      min_decisions = window / 16;
      min_reports   = window / 1000;
    endfunction

    task body();
      longint start, count;
      real rate;
      env.set_account_risk(1, admitted * 10 * REFERENCE_PRICE, 64'd1 << 40, 64'd1 << 40);
      env.wait_quiet(40);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      start = env.sys.cycle;
      env.scoreboard.window_start = start + 200;
      env.scoreboard.window_end = start + 200 + longint'(window);
      while (env.sys.cycle < start + longint'(window) + 400) begin
        foreach (env.ports[p]) begin
          if (env.ports[p].queue.size() < 3)
            env.ports[p].send(order(p, p % N_SESSIONS, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        end

        // Sparse reports and reference updates under the full order load
        if ((env.sys.cycle - start) % 997 == 0)
          env.send_report(REPORT_ACK_NEW, $urandom_range(N_PORTS - 1), $urandom_range(50, 1));
        if ((env.sys.cycle - start) % 1499 == 0)
          env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(64);
      count = env.scoreboard.window_count;
      rate  = real'(count) / real'(window);
      $display("throughput: %0d responses in %0d cycles, %0.3f decisions per cycle on %0d ports",
               count, window, rate, N_PORTS);
      if (N_PORTS >= 8 && rate < 0.95)
        env.control_error($sformatf("throughput %0.3f below the 0.95 target", rate));
      if (AUDIT_EN) begin
        $display("throughput: longest report wait from transfer to audit record %0d cycles",
                 env.scoreboard.max_report_delay);
        if (env.scoreboard.max_report_delay > 40) begin
          env.control_error(
              $sformatf(
              "a report waited %0d cycles under full load", env.scoreboard.max_report_delay));
        end
      end
      live.delete();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // limit_update: a limit written around an order's first beat
  // ---------------------------------------------------------------------------
  class pbr_tb_test_limit_update extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "limit_update");
      min_decisions = 40;
    endfunction

    task body();
      int unsigned offsets[int];
      for (int k = 0; k < 60; k++) begin
        int delay = k % 30;
        pbr_tb_frame frame = order(0, 0, 1, 0, SIDE_BUY, 500, REFERENCE_PRICE);
        logic [511:0] data = '0;
        data[0+:32] = (k % 2 != 0) ? 1000 : 100;
        data[32+:96] = 96'(wide_t'(1) << 80);
        frame.idle_before = 1;
        env.write_shadow(data, 4);
        fork
          begin
            pbr_tb_change change = new();
            change.table_id = TABLE_ACCOUNT_ORDER;
            change.index = 1;
            change.data = data;
            change.expect_audit = AUDIT_EN;
            change.audit_kind = AUD_LIMIT_WRITE;
            change.audit_sub_kind = 8'(TABLE_ACCOUNT_ORDER);
            change.issue_cycle = env.sys.cycle;
            env.snapshot_shadow(change);
            env.model.add_change(change);
            env.write(REG_COMMIT, {24'd1, 4'h0, 4'(TABLE_ACCOUNT_ORDER)});
            change.response_cycle = env.axil.last_resp_cycle;
          end
          begin
            env.cycles(delay);
            send(frame);
          end
        join
        env.wait_quiet(30);
        offsets[int'(frame.first_cycle-env.axil.last_resp_cycle)]++;
      end
      begin
        string line = "limit_update: first-beat offsets from the write response:";
        foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
        $display("%s", line);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reset: reset under traffic, then every input in the first cycle after it
  // ---------------------------------------------------------------------------
  class pbr_tb_test_reset extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "reset");
      min_decisions = 50;
    endfunction

    task body();
      logic [31:0] data;
      logic [1:0] response_code;
      longint start;
      for (int k = 0; k < 200; k++) begin
        int unsigned p = $urandom_range(N_PORTS - 1);
        if (env.ports[p].queue.size() < 3)
          send(order(p, $urandom_range(N_SESSIONS - 1), 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.send_report(REPORT_FILL, p, $urandom_range(20, 1), 1);
        env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
        env.cycles(2);
      end

      // Reset in mid-traffic, with an access queued on every input for the
      // first cycle after reset ends
      env.sys.rst_n <= 1'b0;
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.reference_driver.abort = 1;
      env.report_driver.abort = 1;
      env.cycles(4);
      env.scoreboard.reset();
      live.delete();
      next_client_order_id.delete();
      env.cycles(4);
      foreach (env.ports[p]) send(order(p, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_report(REPORT_ACK_NEW, 0, 1);
      env.sys.rst_n <= 1'b1;
      start = env.sys.cycle;
      env.axil.read(REG_ID, data, response_code);
      if (data !== ID_VALUE || response_code !== AXI_OKAY)
        env.control_error(
            $sformatf("ID read right after reset gave %08h response_code %0d", data, response_code
            ));
      if (env.sys.cycle - start > 20) begin
        env.control_error($sformatf("first read after reset took %0d cycles", env.sys.cycle - start
                          ));
      end

      // A commit written during the init sweep is answered after it and survives it
      env.set_account_order(1, 100_000, wide_t'(1) << 80);
      if (env.sys.init_done !== 1'b1)
        env.control_error("COMMIT written during the init sweep answered before init_done");
      env.wait_init();
      env.wait_quiet(40);
      setup_again();
      for (int k = 0; k < 40; k++) send(order(k % N_PORTS, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
    endtask

    task setup_again();
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.insert_symbol(key_of(0), 0);
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_quote(0, 0, 0);
      env.set_account_risk(1, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40);
      env.wait_quiet(40);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ref_race extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "ref_race");
      min_decisions = 60;
    endfunction

    task body();
      // The band moves between two references, and an order at 1.45 times
      // the first passes only under the second
      for (int k = 0; k < 30; k++) begin
        longint high = (k % 2 != 0) ? REFERENCE_PRICE : 3 * REFERENCE_PRICE / 2;
        env.send_reference(0, 1000, high);
        env.cycles($urandom_range(6));
        send(order(0, 0, 1, 0, SIDE_BUY, 10, 3 * REFERENCE_PRICE / 2 - 50_000));
        env.cycles(20);
        send(order(0, 0, 1, 0, SIDE_BUY, 10, 3 * REFERENCE_PRICE / 2 - 50_000));
        env.wait_quiet(30);
      end
    endtask
  endclass

  class pbr_tb_test_same_coid extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "same_coid");
      min_decisions = 4;
      min_reports   = 2;
    endfunction

    task body();
      pbr_tb_frame first, second;
      if (N_PORTS < 2) begin
        $display("same_coid: one port in this build, two ports needed; single-port run only");
        first = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, 5);
        send_wait(first);
        env.send_report(REPORT_FILL, 0, 5, 40);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.send_report(REPORT_CANCEL_CONFIRM, 0, 5);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.check_account(1);
        return;
      end
      first  = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, 5);
      second = order(1, 0, 2, 0, SIDE_SELL, 70, REFERENCE_PRICE, 5);
      foreach (env.ports[p]) env.ports[p].gap_percent = 0;
      send(first);
      send(second);
      env.wait_quiet(30);
      if (first.first_cycle != second.first_cycle || first.last_cycle != second.last_cycle)
        env.control_error($sformatf(
                          "same_coid: the two orders arrived in cycles %0d and %0d",
                          first.first_cycle,
                          second.first_cycle
                          ));
      env.send_report(REPORT_FILL, 0, 5, 40);
      env.send_report(REPORT_CANCEL_CONFIRM, 1, 5);
      env.wait_quiet(30);
      env.check_account(1);
      env.check_account(2);
      env.check_pair(1, key_of(0));
      env.check_pair(2, key_of(0));
      env.send_report(REPORT_FILL, 1, 5, 10);
      env.send_report(REPORT_CANCEL_CONFIRM, 0, 5);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE, 5));
      send_wait(order(1, 0, 2, 0, SIDE_SELL, 70, REFERENCE_PRICE, 5));
      env.check_account(1);
      env.check_account(2);
      env.check_pair(1, key_of(0));
      env.check_pair(2, key_of(0));
    endtask
  endclass

  class pbr_tb_test_kill_mid extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "kill_mid");
      min_decisions = 40;
    endfunction

    task body();
      // The kill pin and register change while a frame is on the wire
      env.ports[0].gap_percent = 0;
      for (int k = 0; k < 10; k++) begin
        send(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.cycles(2 + k % 4);
        env.set_kill_pin(1);
        env.cycles(30);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        send(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.cycles(2 + k % 4);
        env.set_kill_pin(0);
        env.cycles(30);
        send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      end
      for (int k = 0; k < 4; k++) begin
        send(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.set_global_kill(k % 2 == 0);
        env.cycles(20);
      end
    endtask
  endclass

  class pbr_tb_test_saturation extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "saturation");
      min_decisions = 6;
    endfunction

    task body();
      longint top_price = (PRICE_W >= 64) ? 64'h7FFF_FFFF_FFFF_FFFF : (longint'(1) << (PRICE_W - 1)) - 1;
      longint top_qty = (longint'(1) << QTY_W) - 1;
      wide_t all_ones = '1;
      env.set_account_order(6 % N_ACCOUNTS, wide_t'(top_qty), all_ones);
      env.set_account_risk(6 % N_ACCOUNTS, all_ones, '1, '1);
      env.send_reference(3, 10000, top_price);
      env.set_tick_class(0, 1);
      env.cycles(30);
      send_wait(order(0, 0, 6 % N_ACCOUNTS, 3, SIDE_BUY, top_qty, top_price));
      send_wait(order(0, 0, 6 % N_ACCOUNTS, 3, SIDE_BUY, top_qty, top_price));
      send_wait(order(0, 0, 6 % N_ACCOUNTS, 3, SIDE_BUY, 1, top_price));
      send_wait(order(0, 0, 6 % N_ACCOUNTS, 3, SIDE_SELL, top_qty, top_price));
      send_wait(order(0, 0, 6 % N_ACCOUNTS, 3, SIDE_BUY, top_qty, top_price));
      env.set_account_order(7 % N_ACCOUNTS, wide_t'(top_qty),
                            wide_t'(top_price) * wide_t'(top_qty) - 1);
      env.cycles(20);
      send_wait(order(0, 0, 7 % N_ACCOUNTS, 3, SIDE_BUY, top_qty, top_price));
      send_wait(order(0, 0, 7 % N_ACCOUNTS, 3, SIDE_BUY, top_qty - 1, top_price));
      env.check_account(6 % N_ACCOUNTS);
      env.check_pair(6 % N_ACCOUNTS, key_of(3));
    endtask
  endclass

  // Fill every order of a full book, then fill the book again
  class pbr_tb_test_book_refill extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "book_refill");
      min_decisions = 2 * N_ORDERS + 1;
    endfunction

    task body();
      env.set_account_risk(1, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40);
      env.cycles(20);
      for (int round = 0; round < 2; round++) begin
        for (int k = 0; k < N_ORDERS; k++) begin
          int unsigned p = k % N_PORTS;
          while (env.ports[p].queue.size() > 4) env.cycles(1);
          send(order(p, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        end
        env.wait_quiet(40);
        if (round == 0) begin
          send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
          send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, 2 * REFERENCE_PRICE));
          foreach (live[key]) begin
            while (env.report_driver.reports.size() > 8) env.cycles(1);
            env.send_report(REPORT_FILL, live[key].port, live[key].client_order_id(), 10);
          end
          live.delete();
          env.wait_quiet(40);
        end
      end
      env.check_account(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // fill_replace: a fill and a replace of one order meeting in the pipeline
  // ---------------------------------------------------------------------------
  class pbr_tb_test_fill_replace extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "fill_replace");
      min_decisions = 96;
      min_reports   = 100;
    endfunction

    task body();
      env.ports[0].gap_percent = 0;
      env.report_driver.gap_percent = 0;
      for (int k = 0; k < 48; k++) begin
        int offset = k % 16 - 4;
        bit grow = k < 24;
        pbr_tb_frame base = order(
            0, 0, 1, 0, (k % 3 == 0) ? SIDE_SELL : SIDE_BUY, 100, REFERENCE_PRICE
        );
        send_wait(base);
        fork
          begin
            if (offset < 0) env.cycles(-offset);
            send(follow_up(
                 base,
                 MSG_REPLACE,
                 grow ? 150 : 60,
                 grow ? REFERENCE_PRICE + 100 : REFERENCE_PRICE - 100
                 ));
          end
          begin
            env.cycles(7 + ((offset > 0) ? offset : 0));
            env.send_report(REPORT_FILL, 0, base.client_order_id(), (k % 2 != 0) ? 30 : 80);
          end
        join
        env.wait_quiet(30);
        env.check_account(1);
        env.check_pair(1, key_of(0));
        env.send_report((k % 4 == 0) ? REPORT_REJECT_REPLACE : REPORT_ACK_REPLACE, 0,
                        base.client_order_id());
        env.send_report(REPORT_CANCEL_CONFIRM, 0, base.client_order_id());
        env.wait_quiet(30);
      end
      env.check_account(1);
      env.check_pair(1, key_of(0));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // throttle: bursts at the bucket edge and after a long idle period
  // ---------------------------------------------------------------------------
  class pbr_tb_test_throttle extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "throttle");
      min_decisions = 100;
    endfunction

    task burst(int unsigned session, int unsigned account, int unsigned count);
      env.ports[0].back_to_back = 1;
      for (int k = 0; k < count; k++)
        send(order(0, session, account, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.wait_quiet(30);
      env.ports[0].back_to_back = 0;
    endtask

    task idle_minute();
      env.sys.tod_jump <= 64'd60_000_000_000;
      env.sys.tod_jump_valid <= 1'b1;
      env.cycles(1);
      env.sys.tod_jump_valid <= 1'b0;
      env.cycles(20);
    endtask

    task body();
      // Account message bucket
      env.set_throttle(0, 2, 1000, 9000, 0, 0, 1, 0);
      env.cycles(20);
      burst(0, 2, 14);
      idle_minute();
      burst(0, 2, 14);

      // Account notional bucket, 10^7 per order
      env.set_throttle(0, 3, 0, 0, 10, 32'(5 * 10_000_000 >> 10), 0, 1);
      env.cycles(20);
      burst(0, 3, 10);
      idle_minute();
      burst(0, 3, 10);
      if (THROTTLE_EN) begin
        env.check_throttle(2);
        env.check_throttle(3);
      end

      // Session buckets
      env.set_throttle(1, N_SESSIONS - 1, 2000, 6000, 0, 0, 1, 0);
      env.cycles(20);
      burst(N_SESSIONS - 1, 4, 8);
      idle_minute();
      burst(N_SESSIONS - 1, 4, 8);
      env.set_throttle(1, N_SESSIONS - 1, 0, 0, 4, 32'(3 * 10_000_000 >> 4), 0, 1);
      env.cycles(20);
      burst(N_SESSIONS - 1, 4, 8);
      idle_minute();
      burst(N_SESSIONS - 1, 4, 8);

      // Both buckets of one account, spaced bursts
      env.set_throttle(0, 5, 500, 2000, 8, 32'(4 * 10_000_000 >> 8), 1, 1);
      env.cycles(20);
      for (int k = 0; k < 12; k++) begin
        burst(0, 5, 3);
        env.cycles(40 * k);
      end
      if (THROTTLE_EN) env.check_throttle(5);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // audit_stall: kills and limit writes while the audit stream is held off
  // ---------------------------------------------------------------------------
  class pbr_tb_test_audit_stall extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "audit_stall");
      min_decisions = 80;
    endfunction

    task body();
      longint start;
      bit written = 0;
      env.audit_monitor.sink.mode = READY_NEVER;
      fork
        env.insert_symbol(key_of(70), 70);
      join_none
      for (int k = 0; k < 40; k++) send(order(k % N_PORTS, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.cycles(300);
      start = env.sys.cycle;
      env.set_global_kill(1);
      env.set_session_kill(8'h01);
      if (env.sys.cycle - start > 40)
        env.control_error($sformatf(
                          "kill writes took %0d cycles with audit stalled", env.sys.cycle - start));
      env.set_kill_pin(1);

      // A second KILL write waits for the first record, the commit for its own
      fork
        begin
          env.set_global_kill(0);
          env.set_account_order(1, 5, wide_t'(1) << 80);
          written = 1;
        end
      join_none
      env.cycles(500);
      env.audit_monitor.sink.mode = READY_ALWAYS;
      wait (written);
      env.wait_quiet(40);
      for (int k = 0; k < 20; k++) send(order(k % N_PORTS, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.wait_quiet(40);
      env.set_kill_pin(0);
      env.set_session_kill(8'h00);
      env.cycles(20);
      for (int k = 0; k < 20; k++)
        send(order(k % N_PORTS, 0, 1, 0, SIDE_BUY, (k % 2 != 0) ? 5 : 6, REFERENCE_PRICE));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // symbol_churn: inserts and deletes under full lookup load
  // ---------------------------------------------------------------------------
  class pbr_tb_test_symbol_churn extends pbr_tb_test;
    logic [63:0] present [$];
    bit          running;

    function new(pbr_tb_env env);
      super.new(env, "symbol_churn");
      min_decisions = 1000;
    endfunction

    task traffic();
      while (running) begin
        foreach (env.ports[p])
        if (env.ports[p].queue.size() < 2) begin
          pbr_tb_frame frame = order(p, 0, 9, 0, SIDE_BUY, 10, REFERENCE_PRICE);
          frame.beats[1] = present[$urandom_range(present.size()-1)];
          env.ports[p].send(frame);
        end
        env.cycles(1);
      end
    endtask

    task body();
      int unsigned target = (N_SYMBOLS * 7 / 8 < 1500) ? N_SYMBOLS * 7 / 8 : 1500;
      int unsigned inserted = 0;

      // Account 9 rejects every order on quantity, so only the lookup varies
      env.set_account_order(9, 0, 0);
      env.cycles(20);
      for (int s = 0; s < symbols_used; s++) present.push_back(key_of(s));
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      running = 1;
      fork
        traffic();
      join_none
      for (int s = symbols_used; s < symbols_used + target; s++) begin
        logic [63:0] key = {$urandom(), $urandom()};
        env.insert_symbol(key, s, 0, 0, 1);
        if (!env.model.symbol_index.exists(key)) break;
        env.send_quote(s, 0, 0);
        present.push_back(key);
        inserted++;
      end

      // Deletes run with traffic stopped, then the deleted keys are sent again
      running = 0;
      env.wait_quiet(30);
      for (int k = 0; k < inserted / 4; k++) begin
        env.expect_symbol(SYM_DELETE, present[symbols_used+k], 0, SYM_DONE);
      end
      env.cycles(20);
      running = 1;
      fork
        traffic();
      join_none
      env.cycles(2000);
      running = 0;
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      $display("symbol_churn: %0d symbols inserted under load, %0d deleted", inserted,
               inserted / 4);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // hazard: ops on one order close together, under contention
  // ---------------------------------------------------------------------------
  class pbr_tb_test_hazard extends pbr_tb_test_random;
    pbr_tb_frame recent[$];

    function new(pbr_tb_env env);
      super.new(env);
      name = "hazard";
    endfunction

    // A new order with its follow-ups right behind it on the same port
    function void burst(int unsigned port, ref int unsigned sent);
      pbr_tb_frame base = order(
          port,
          $urandom_range(
              N_SESSIONS - 1
          ),
          $urandom_range(
              accounts_used - 1
          ),
          $urandom_range(
              2
          ),
          8'($urandom_range(
              2
          )),
          longint'($urandom_range(
              200, 1
          )),
          REFERENCE_PRICE
      );
      send(base);
      sent++;
      repeat ($urandom_range(
          3
      )) begin
        case ($urandom_range(
            3
        ))
          0: send(follow_up(base, MSG_CANCEL, 0, 0));
          1:
          send(follow_up(base, MSG_REPLACE, longint'($urandom_range(300, 1)), REFERENCE_PRICE + 100
               ));
          2:
          send(follow_up(base, MSG_REPLACE, longint'($urandom_range(100, 1)), REFERENCE_PRICE - 100
               ));
          default: send(follow_up(base, MSG_NEW, 10, REFERENCE_PRICE));
        endcase
        sent++;
      end
      recent.push_back(base);
      if (recent.size() > 4 * N_PORTS) void'(recent.pop_front());
    endfunction

    function void recent_report();
      pbr_tb_frame original = recent[$urandom_range(recent.size()-1)];
      int unsigned kinds[] = '{2, 3, 3, 5, 6, 7};
      int unsigned kind = kinds[$urandom_range(kinds.size()-1)];
      longint key = pbr_tb_model::order_key(original.port, original.client_order_id());
      longint quantity = longint'($urandom_range(150, 1));
      if (kind == REPORT_FILL && env.model.orders.exists(key) && $urandom_range(1) == 0)
        quantity = env.model.orders[key].open_quantity();
      env.send_report(kind, original.port, original.client_order_id(), 32'(quantity));
    endfunction

    task body();
      int unsigned sent = 0;
      for (int a = 0; a < accounts_used; a++)
        env.set_account_risk(a, 50_000 * REFERENCE_PRICE, 3000, 3000);
      env.wait_quiet(40);
      set_sinks();
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      env.report_driver.gap_percent = 0;
      while (sent < orders) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (env.ports[p].queue.size() < 2 && sent < orders) burst(p, sent);
        end
        if (recent.size() > 0 && $urandom_range(1) == 0) recent_report();
        if ($urandom_range(999) == 0) set_sinks();
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(100);
      foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = READY_ALWAYS;
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_ALWAYS;
      env.audit_monitor.sink.mode = READY_ALWAYS;
      env.wait_quiet(64);
      for (int a = 0; a < accounts_used; a++) begin
        env.check_account(a);
        for (int s = 0; s < 3; s++) env.check_pair(a, key_of(s));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // symbol_stash: keys that share both cuckoo slots, under lookup load
  // ---------------------------------------------------------------------------
  class pbr_tb_test_symbol_stash extends pbr_tb_test_symbol_churn;
    function new(pbr_tb_env env);
      super.new(env);
      name = "symbol_stash";
      min_decisions = 300;
    endfunction

    task body();
      logic [63:0] groups[longint][$];
      longint slot_pair;
      int unsigned index = symbols_used;
      int unsigned refused = 0;
      int unsigned inserted = 0;
      logic [63:0] removed[$];
      int unsigned removed_index[$];

      // Random keys bucketed by their two slots; groups of two or more collide
      for (int k = 0; k < 20000; k++) begin
        logic [63:0] key = {$urandom(), $urandom()};
        slot_pair = (longint'(hash_symbol(1'b0, key)) << 32) | longint'(hash_symbol(1'b1, key));
        groups[slot_pair].push_back(key);
      end

      env.set_account_order(9, 0, 0);
      env.cycles(20);
      for (int s = 0; s < symbols_used; s++) present.push_back(key_of(s));
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      running = 1;
      fork
        traffic();
      join_none
      foreach (groups[pair_key]) begin
        if (groups[pair_key].size() < 2) continue;
        for (int k = 0; k < groups[pair_key].size(); k++) begin
          logic [63:0] key = groups[pair_key][k];
          if (index >= N_SYMBOLS) break;
          env.insert_symbol(key, index, 0, 0, 1);
          if (env.model.symbol_index.exists(key)) begin
            env.send_quote(index, 0, 0);
            present.push_back(key);
            index++;
            inserted++;
          end else refused++;
        end
        if (index >= N_SYMBOLS || refused > 8) break;
      end

      // Remove every other colliding key, then put them back under load. A key
      // joins the traffic again only once its insert has finished.
      running = 0;
      env.wait_quiet(30);
      for (int k = present.size() - 1; k >= int'(symbols_used); k -= 2) begin
        env.expect_symbol(SYM_DELETE, present[k], 0, SYM_DONE);
        removed.push_back(present[k]);
        removed_index.push_back(k);
        present.delete(k);
      end
      running = 1;
      fork
        traffic();
      join_none
      foreach (removed[k]) begin
        env.insert_symbol(removed[k], removed_index[k], 0, 0, 1);
        if (env.model.symbol_index.exists(removed[k])) begin
          env.send_quote(removed_index[k], 0, 0);
          present.push_back(removed[k]);
        end
      end
      env.cycles(500);
      running = 0;
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      $display("symbol_stash: %0d colliding keys inserted, %0d refused as full", inserted, refused);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // pair_full: the pair table filled by position loads
  // ---------------------------------------------------------------------------
  class pbr_tb_test_pair_full extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "pair_full");
      min_decisions = PAIR_LIMIT_EN ? 8 : 4;
    endfunction

    task body();
      logic [63:0] loaded[$];
      logic [63:0] refused[$];
      int unsigned attempts = 0;
      logic [63:0] key = {"P", 24'($urandom()), 32'($urandom())};
      longint position = 1;

      // Account and high position word, shared by every load
      env.write(REG_SHADOW0, 32'd1);
      env.write(REG_SHADOW0 + 20, 32'h0);

      // Loads succeed at least until half the table is used, and may be
      // refused after that when both buckets of a pair are full
      env.write_load_words(key, position);
      env.issue_position_load();
      forever begin
        logic [63:0] next_key = {"P", 24'($urandom()), 32'($urandom())};
        longint next_position = (longint'(attempts) + 1) % 5 + 1;
        bit ok;

        // Write the next load's words while this one is still busy. An op
        // takes its arguments when it is issued, and the overlap cuts the
        // fill from 29 to 17 cycles a load.
        env.write_load_words(next_key, next_position);
        env.wait_position_load(ok);
        env.position_loaded(1, key, position, ok);
        attempts++;
        if (ok) loaded.push_back(key);
        else refused.push_back(key);
        if (!ok && PAIR_LIMIT_EN && loaded.size() < N_PAIRS / 2)
          env.control_error(
              $sformatf("position load refused with %0d of %0d pairs in use", loaded.size(), N_PAIRS
              ));
        if (refused.size() >= 8 || attempts >= 2 * N_PAIRS) break;

        env.issue_position_load();
        key = next_key;
        position = next_position;
      end
      $display("pair_full: %0d pairs loaded, %0d refused, after %0d loads", loaded.size(),
               refused.size(), attempts);

      // Symbols for the keys traded below
      for (int k = 0; k < 4 && k < refused.size(); k++) begin
        env.insert_symbol(refused[k], 20 + k);
        env.send_reference(20 + k, REFERENCE_BPS, REFERENCE_PRICE);
        env.send_quote(20 + k, 0, 0);
      end
      for (int k = 0; k < 4 && k < loaded.size(); k++) begin
        env.insert_symbol(loaded[k], 30 + k);
        env.send_reference(30 + k, REFERENCE_BPS, REFERENCE_PRICE);
        env.send_quote(30 + k, 0, 0);
      end
      env.wait_quiet(40);

      // A refused pair rejects a new order, loaded pairs still trade
      for (int k = 0; k < 4; k++) begin
        pbr_tb_frame frame;
        if (k < refused.size()) begin
          frame = order(0, 0, 1, 0, SIDE_BUY, 10, (k == 0) ? 2 * REFERENCE_PRICE : REFERENCE_PRICE);
          frame.beats[1] = refused[k];
          send_wait(frame);
        end
        if (k < loaded.size()) begin
          frame = order(0, 0, 1, 0, SIDE_SELL, 10, REFERENCE_PRICE);
          frame.beats[1] = loaded[k];
          send_wait(frame);
        end
      end
      for (int k = 0; k < 4 && k < loaded.size(); k++) env.check_pair(1, loaded[k]);
      for (int k = 0; k < 2 && k < refused.size(); k++) begin
        bit ok;
        env.load_position_fast(1, refused[k], 7, ok);
        if (ok && PAIR_LIMIT_EN) env.control_error("a refused pair was loaded on a second try");
        env.check_pair(1, refused[k]);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // fairness: ports competing for sessions under session backpressure
  // ---------------------------------------------------------------------------
  class pbr_tb_test_fairness extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "fairness");
      min_decisions = 300;
    endfunction

    task load(int unsigned cycles, int unsigned active_percent, bit split);
      bit active[N_PORTS];
      repeat (cycles) begin
        foreach (env.ports[p]) begin
          int unsigned session = (split && p % 2 == 1) ? 1 % N_SESSIONS : 0;
          if ($urandom_range(199) == 0) active[p] = $urandom_range(99) < active_percent;
          if ((active[p] || active_percent == 100) && env.ports[p].queue.size() < 2)
            send(order(p, session, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        end
        env.cycles(1);
      end
    endtask

    task body();
      env.scoreboard.check_fairness = 1;
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;

      // Every port to session 0, which is throttled by its sink
      env.session_monitors[0].sink.mode = READY_RANDOM;
      load(3000, 100, 0);

      // Odd ports to another session, ports joining and leaving
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_STALLS;
      load(4000, 60, 1);
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_ALWAYS;
      env.wait_quiet(64);

      env.scoreboard.fairness_check();
      $display("fairness: %0d approved messages, longest wait %0d messages of other ports",
               env.scoreboard.approved_frames.size(), env.scoreboard.fairness_worst);
      if (N_PORTS > 1 && env.scoreboard.fairness_worst < N_PORTS - 1)
        env.control_error($sformatf(
                          "fairness: longest wait %0d, so the sessions were never contended",
                          env.scoreboard.fairness_worst
                          ));
      live.delete();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // kill_pulse: every pin edge counted, with the audit stream stalled and not
  // ---------------------------------------------------------------------------
  class pbr_tb_test_kill_pulse extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "kill_pulse");
      min_decisions = 200;
    endfunction

    task probe(int unsigned port = 0);
      send(order(port % N_PORTS, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
    endtask

    // An order well after the last edge must see the pin's level
    task settled_probe();
      env.cycles(20);
      probe();
      env.wait_quiet(40);
    endtask

    task pulse(int unsigned width);
      env.set_kill_pin(1);
      env.cycles(width);
      env.set_kill_pin(0);
    endtask

    // Orders decided while the stream is held off fill its own entries, so
    // that later records go to the reserved entries and to control. Orders
    // still unanswered show that the decisions have stopped.
    task stall_audit();
      env.audit_monitor.sink.mode = READY_NEVER;
      for (int k = 0; k < 48; k++) probe(k);
      env.cycles(300);
      if (AUDIT_EN && env.scoreboard.unanswered() == 0)
        env.control_error("audit stall: every order was decided, so its entries never filled");
    endtask

    function void expect_pin_records(int unsigned records_before, int unsigned expected,
                                     string phase);
      int unsigned seen = env.scoreboard.pin_records - records_before;
      if (AUDIT_EN && seen != expected)
        env.control_error($sformatf("%s: %0d pin records, expected %0d", phase, seen, expected));
    endfunction

    task restart();
      live.delete();
      env.reset();
      configure();
    endtask

    task body();
      int unsigned records_before;
      int unsigned edges;
      env.ports[0].gap_percent = 0;

      // Pulses with the stream flowing
      for (int width = 1; width <= 6; width++) begin
        pulse(width);
        env.cycles(40);
        settled_probe();
      end

      // A stall of several hundred cycles. Two edges take the reserved
      // entries, one record waits in control and one counts all the rest.
      stall_audit();
      records_before = env.scoreboard.pin_records;
      edges = 0;
      for (int k = 0; k < 60; k++) begin
        pulse($urandom_range(9, 1));
        edges += 2;
        env.cycles($urandom_range(12, 1));
        if (k % 10 == 0) probe();
      end
      env.set_kill_pin(1);
      edges++;
      env.cycles(40);
      env.audit_monitor.sink.mode = READY_ALWAYS;
      env.wait_quiet(40);
      expect_pin_records(records_before, 4, "long stall");
      settled_probe();
      env.set_kill_pin(0);
      settled_probe();

      // Edges around the cycle in which the waiting record is taken: a
      // single edge at each offset from the release, then an edge every cycle
      for (int offset = 0; offset < 48; offset += (AUDIT_EN ? 1 : 12)) begin
        stall_audit();
        pulse(4);
        env.cycles(4);
        pulse(3);
        env.cycles(4);
        env.set_kill_pin(1);
        env.cycles(30);
        env.audit_monitor.sink.mode = READY_ALWAYS;
        env.cycles(offset);
        env.set_kill_pin(0);
        env.cycles(30);
        env.wait_quiet(40);
        settled_probe();
      end
      for (int period = 1; period <= 3; period++) begin
        stall_audit();
        pulse(2);
        env.cycles(2);
        pulse(2);
        env.cycles(30);
        env.audit_monitor.sink.mode = READY_ALWAYS;
        for (int k = 0; k < 40; k++) begin
          pulse(period);
          env.cycles(period);
        end
        env.wait_quiet(40);
        settled_probe();
      end

      // Pin held high through reset gives one rising edge after it
      env.set_kill_pin(1);
      env.cycles(40);
      records_before = env.scoreboard.pin_records;
      restart();
      expect_pin_records(records_before, 1, "pin high through reset");
      settled_probe();
      env.set_kill_pin(0);
      settled_probe();

      // A pulse in the first cycle after reset ends
      live.delete();
      env.reset();
      env.set_kill_pin(1);
      env.cycles(1);
      env.set_kill_pin(0);
      configure();
      settled_probe();
      pulse(1);
      settled_probe();

      // Both changes of a pulse asked for in one cycle
      env.set_kill_pin(1);
      env.set_kill_pin(0);
      settled_probe();
      if (AUDIT_EN)
        $display(
            "kill_pulse: %0d pin edges, %0d in %0d pin records, %0d of them merged, largest count %0d",
            env.scoreboard.pin_edges_driven,
            env.scoreboard.pin_edges_recorded,
            env.scoreboard.pin_records,
            env.scoreboard.pin_records_merged,
            env.scoreboard.pin_count_max
        );
      if (AUDIT_EN && env.scoreboard.pin_records_merged == 0)
        env.control_error("no pin record counted more than one edge");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // failed_insert: inserts refused on their index or key change nothing
  // ---------------------------------------------------------------------------
  class pbr_tb_test_failed_insert extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "failed_insert");
      min_decisions = 13;
    endfunction

    task probe(logic [63:0] key, longint price, logic [7:0] side = SIDE_BUY);
      pbr_tb_frame frame = order(0, 0, 1, 0, side, 10, price);
      frame.beats[1] = key;
      send_wait(frame);
    endtask

    task body();
      logic [63:0] held = key_of(60);
      logic [63:0] restricted = key_of(61);
      logic [63:0] newcomer = key_of(62);

      // Symbol C at index 5, halted, and another at index 6, restricted
      env.insert_symbol(held, 5);
      env.insert_symbol(restricted, 6);
      env.send_reference(5, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_reference(6, REFERENCE_BPS, 2 * REFERENCE_PRICE);
      env.send_quote(5, 0, 0);
      env.send_quote(6, 0, 0);
      env.set_symbol_attr(5, 0, 0, 1);
      env.set_symbol_attr(6, 1, 0, 0);
      env.wait_quiet(40);
      probe(held, REFERENCE_PRICE);
      probe(held, 2 * REFERENCE_PRICE);
      probe(restricted, 2 * REFERENCE_PRICE);

      // Inserts refused on index, key or both
      env.expect_symbol(SYM_INSERT, newcomer, 5, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, held, 6, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, restricted, 7, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, newcomer, N_SYMBOLS, SYM_BAD_INDEX);
      env.wait_quiet(40);

      // Both keep their reference and attributes
      probe(held, REFERENCE_PRICE);
      probe(held, 2 * REFERENCE_PRICE);
      probe(held, REFERENCE_PRICE / 2);
      probe(restricted, 2 * REFERENCE_PRICE);
      probe(restricted, 3 * REFERENCE_PRICE);
      probe(newcomer, REFERENCE_PRICE);

      // Released, C trades on its old reference
      env.set_symbol_attr(5, 0, 0, 0);
      env.wait_quiet(40);
      probe(held, REFERENCE_PRICE);
      probe(held, 2 * REFERENCE_PRICE);

      // The refused key fits at a free index, with nothing inherited
      env.insert_symbol(newcomer, 8);
      probe(newcomer, REFERENCE_PRICE);
      env.send_reference(8, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_quote(8, 0, 0);
      env.wait_quiet(40);
      probe(newcomer, REFERENCE_PRICE);
      env.check_account(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // report_outcomes: every report type applied, unmatched and malformed
  // ---------------------------------------------------------------------------
  class pbr_tb_test_report_outcomes extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "report_outcomes");
      min_decisions = 6;
      min_reports   = 28;
    endfunction

    task report(int unsigned kind, int unsigned port, logic [31:0] client_order_id,
                logic [31:0] quantity = 0);
      env.send_report(kind, port, client_order_id, quantity);
      env.wait_quiet(24);
    endtask

    task body();
      pbr_tb_frame first = order(0, 0, 1, 0, SIDE_BUY, 100, REFERENCE_PRICE);
      pbr_tb_frame second = order(0, 0, 1, 0, SIDE_SELL, 100, REFERENCE_PRICE);
      pbr_tb_frame third = order(0, 0, 1, 0, SIDE_SHORT, 100, REFERENCE_PRICE);

      // Applied, in the life of one order
      send_wait(first);
      report(REPORT_ACK_NEW, 0, first.client_order_id());
      report(REPORT_FILL, 0, first.client_order_id(), 10);
      report(REPORT_ACK_REPLACE, 0, first.client_order_id());
      report(REPORT_REJECT_CANCEL, 0, first.client_order_id());
      send_wait(follow_up(first, MSG_REPLACE, 150, REFERENCE_PRICE + 100));
      report(REPORT_ACK_REPLACE, 0, first.client_order_id());
      send_wait(follow_up(first, MSG_REPLACE, 120, REFERENCE_PRICE));
      report(REPORT_REJECT_REPLACE, 0, first.client_order_id());
      report(REPORT_REJECT_REPLACE, 0, first.client_order_id());
      send_wait(follow_up(first, MSG_CANCEL, 0, 0));
      report(REPORT_REJECT_CANCEL, 0, first.client_order_id());
      report(REPORT_CANCEL_CONFIRM, 0, first.client_order_id());
      send_wait(second);
      report(REPORT_REJECT_NEW, 0, second.client_order_id());
      send_wait(third);
      report(REPORT_FILL, 0, third.client_order_id(), 101);
      env.check_account(1);
      env.check_pair(1, key_of(0));

      // Unmatched and malformed, every type
      for (int kind = 1; kind <= 7; kind++) begin
        report(kind, 0, 32'hDEAD_0000 + kind, 5);
        report(kind, N_PORTS, first.client_order_id(), 5);
      end
      report(0, 0, first.client_order_id());
      report(12, 0, first.client_order_id());
      report(REPORT_FILL, 0, first.client_order_id(), 0);
      env.check_account(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stale_race: orders at the stale limit, and racing the update itself
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stale_race extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "stale_race");
      min_decisions = 120;
    endfunction

    task body();
      // 300 ns is 100 cycles, so the age of a reference crosses the limit
      // while the second order of each round is in flight
      env.set_stale_limit(300);
      env.ports[0].gap_percent = 0;
      env.wait_quiet(40);
      for (int k = 0; k < 60; k++) begin
        env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
        env.cycles($urandom_range(6));
        send(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.cycles($urandom_range(100, 80));
        send(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        env.wait_quiet(30);
      end
      env.set_stale_limit(64'h4000_0000_0000_0000);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // reset_mid: resets that catch every stream in mid-frame
  // ---------------------------------------------------------------------------
  class pbr_tb_test_reset_mid extends pbr_tb_test;
    function new(pbr_tb_env env);
      super.new(env, "reset_mid");
      min_decisions = 50;
    endfunction

    task configure();
      env.set_stale_limit(64'h4000_0000_0000_0000);
      for (int s = 0; s < 2; s++) begin
        env.insert_symbol(key_of(s), s);
        env.send_reference(s, REFERENCE_BPS, REFERENCE_PRICE);
        env.send_quote(s, 0, 0);
      end
      env.set_account_order(1, 100_000, wide_t'(1) << 80);
      env.set_account_risk(1, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40);
      env.wait_quiet(40);
    endtask

    // The drivers stop one cycle after reset is asserted, so the DUT sees
    // every input stream still offering a transfer as reset lands
    task reset_in_flight(int unsigned hold);
      env.sys.rst_n <= 1'b0;
      env.cycles(1);
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.reference_driver.abort = 1;
      env.reference_driver.flush();
      env.report_driver.abort = 1;
      env.report_driver.flush();
      env.cycles(hold);
      env.scoreboard.reset();
      env.sys.rst_n <= 1'b1;
    endtask

    task traffic(int unsigned cycles);
      repeat (cycles) begin
        foreach (env.ports[p])
        if (env.ports[p].queue.size() < 2)
          send(
              order(
              p, $urandom_range(N_SESSIONS - 1), 1, $urandom_range(1), SIDE_BUY, 10, REFERENCE_PRICE
              ));
        if (env.report_driver.reports.size() < 2)
          env.send_report(REPORT_FILL, $urandom_range(N_PORTS - 1), $urandom_range(40, 1), 1);
        if ($urandom_range(39) == 0) env.send_reference(1, REFERENCE_BPS, REFERENCE_PRICE);
        env.cycles(1);
      end
    endtask

    task body();
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      env.report_driver.gap_percent = 10;
      env.reference_driver.gap_percent = 0;
      for (int round = 0; round < 6; round++) begin
        foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = READY_RANDOM;
        foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_RANDOM;
        env.audit_monitor.sink.mode = READY_RANDOM;
        traffic($urandom_range(600, 200));

        // Outputs held off for a few cycles, then reset lands in mid-frame
        foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_NEVER;
        env.audit_monitor.sink.mode = READY_NEVER;
        traffic($urandom_range(12, 3));
        repeat (3) env.send_reference(1, REFERENCE_BPS, REFERENCE_PRICE);
        do env.cycles(1); while (env.reference_driver.vif.valid !== 1'b1);
        reset_in_flight($urandom_range(6, 2));
        live.delete();
        next_client_order_id.delete();
        foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = READY_ALWAYS;
        foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_ALWAYS;
        env.audit_monitor.sink.mode = READY_ALWAYS;
        env.wait_init();
        configure();
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.report_driver.gap_percent = 50;
      env.reference_driver.gap_percent = 50;
      for (int k = 0; k < 40; k++) send(order(k % N_PORTS, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // notional_edge: order notional and credit at the limit and one past it
  // ---------------------------------------------------------------------------
  class pbr_tb_test_notional_edge extends pbr_tb_test;
    int unsigned account;
    longint      top_price;
    longint      top_qty;
    longint      prices      [$];
    longint      quantities  [$];
    pbr_tb_frame held        [$];
    int unsigned cases_run;

    function new(pbr_tb_env env);
      super.new(env, "notional_edge");
      account = 6 % N_ACCOUNTS;
      top_price = (PRICE_W >= 64) ? 64'h7FFF_FFFF_FFFF_FFFF : (longint'(1) << (PRICE_W - 1)) - 1;
      top_qty = (longint'(1) << QTY_W) - 1;
      min_decisions = 80;
    endfunction

    function wide_t field_max();
      return (wide_t'(1) << NOTIONAL_W) - 1;
    endfunction

    function longint failures(int unsigned check);
      return env.scoreboard.check_failures.exists(check) ? longint'(env.scoreboard.check_failures[check]) : 0;
    endfunction

    // Sends one order and checks the bit against an independent product
    task probe(longint price, longint quantity, int unsigned check, bit expect_fail);
      longint failed_before = failures(check);
      pbr_tb_frame frame = order(0, 0, account, 3, SIDE_BUY, quantity, price);
      send_wait(frame);
      if ((failures(check) - failed_before) != longint'(expect_fail))
        env.control_error($sformatf(
                          "notional_edge: price %0d quantity %0d check %0d failed %0d times, expected %0d",
                          price,
                          quantity,
                          check,
                          failures(check) - failed_before,
                          expect_fail
                          ));
      if (env.model.orders.exists(pbr_tb_model::order_key(0, frame.client_order_id())))
        held.push_back(frame);
    endtask

    task release_held();
      foreach (held[k]) env.send_report(REPORT_CANCEL_CONFIRM, 0, held[k].client_order_id());
      held.delete();
      env.wait_quiet(24);
    endtask

    task max_notional(wide_t limit);
      env.set_account_order(account, wide_t'(top_qty), limit);
      env.cycles(20);
    endtask

    // Each product against limits of itself, one below and one bit flipped
    task notional_case(longint price, longint quantity);
      wide_t notional = wide_t'(price) * wide_t'(quantity);
      wide_t flipped = notional ^ (wide_t'(1) << $urandom_range(NOTIONAL_W - 1));
      max_notional(notional);
      probe(price, quantity, 32'(CHK_MAX_NOTIONAL), 0);
      max_notional(notional - 1);
      probe(price, quantity, 32'(CHK_MAX_NOTIONAL), 1);
      if (quantity > 1) probe(price, quantity - 1, 32'(CHK_MAX_NOTIONAL), 0);
      max_notional(notional + 1);
      probe(price, quantity, 32'(CHK_MAX_NOTIONAL), 0);
      max_notional(flipped);
      probe(price, quantity, 32'(CHK_MAX_NOTIONAL), notional > flipped);
      release_held();
      cases_run++;
    endtask

    task credit_limit(wide_t limit);
      env.set_account_risk(account, limit, '1, '1);
      env.cycles(20);
    endtask

    task body();
      wide_t all_ones = '1;
      wide_t top_notional = wide_t'(top_price) * wide_t'(top_qty);
      env.set_account_risk(account, all_ones, '1, '1);
      env.send_reference(3, 10000, top_price);
      env.set_tick_class(0, 1);
      env.wait_quiet(40);

      // Products at the top of the build, powers of two, long borrow chains
      prices.push_back(top_price);
      quantities.push_back(top_qty);
      prices.push_back(top_price);
      quantities.push_back(1);
      prices.push_back(1);
      quantities.push_back(top_qty);
      prices.push_back(top_price - 1);
      quantities.push_back(top_qty - 1);
      prices.push_back(longint'(1) << (PRICE_W - 2));
      quantities.push_back(longint'(1) << (QTY_W - 1));
      prices.push_back((longint'(1) << (PRICE_W - 2)) + 1);
      quantities.push_back((longint'(1) << (QTY_W - 1)) - 1);
      prices.push_back(top_price);
      quantities.push_back(longint'(1) << (QTY_W - 1));
      prices.push_back(1);
      quantities.push_back(1);
      for (int k = 0; k < 8; k++) begin
        longint price = (longint'($urandom()) << 32 | longint'($urandom())) & top_price;
        longint quantity = longint'($urandom()) & top_qty;
        if (k < 4) price = price | (longint'(1) << (PRICE_W - 2));
        if (k < 4) quantity = quantity | (longint'(1) << (QTY_W - 1));
        if (price == 0) price = 1;
        if (quantity == 0) quantity = 1;
        prices.push_back(price);
        quantities.push_back(quantity);
      end
      foreach (prices[k]) notional_case(prices[k], quantities[k]);

      // A limit wider than its field saturates, so the top product passes
      max_notional(all_ones);
      probe(top_price, top_qty, 32'(CHK_MAX_NOTIONAL), 0);
      if (NOTIONAL_W < 96) begin
        max_notional((wide_t'(1) << NOTIONAL_W) + 3);
        probe(top_price, top_qty, 32'(CHK_MAX_NOTIONAL), 0);
        probe(4, 1, 32'(CHK_MAX_NOTIONAL), 0);
      end
      release_held();

      // Credit from zero, on top of a reservation and past the field
      credit_limit(top_notional);
      probe(top_price, top_qty, 32'(CHK_CREDIT), 0);
      release_held();
      credit_limit(top_notional - 1);
      probe(top_price, top_qty, 32'(CHK_CREDIT), 1);
      if (2 * top_notional <= field_max()) begin
        credit_limit(2 * top_notional);
        probe(top_price, top_qty, 32'(CHK_CREDIT), 0);
        probe(top_price, top_qty, 32'(CHK_CREDIT), 0);
        env.check_account(account);
        probe(1, 1, 32'(CHK_CREDIT), 1);
        release_held();
      end
      credit_limit(all_ones);
      probe(top_price, top_qty, 32'(CHK_CREDIT), 0);
      probe(top_price, top_qty, 32'(CHK_CREDIT), 0);
      env.check_account(account);
      probe(top_price, top_qty, 32'(CHK_CREDIT), 3 * top_notional > field_max());
      env.check_account(account);
      release_held();
      env.check_account(account);
      env.check_pair(account, key_of(3));
      $display("notional_edge: %0d products, each at its limit, one past it and one bit off",
               cases_run);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // pair_bounds: worst-case long and short positions at the limit
  // ---------------------------------------------------------------------------
  class pbr_tb_test_pair_bounds extends pbr_tb_test;
    localparam logic [63:0] OPEN_LIMIT = 64'd1 << 40;
    int unsigned account;
    longint      top_qty;
    longint      position_top;
    pbr_tb_frame held          [$];
    int unsigned scenarios_run;

    function new(pbr_tb_env env);
      super.new(env, "pair_bounds");
      account = 5 % N_ACCOUNTS;
      top_qty = (longint'(1) << QTY_W) - 1;
      position_top = (longint'(1) << (POS_W - 1)) - 1;
      min_decisions = 150;
      min_reports = 40;
    endfunction

    function longint failures(int unsigned check);
      return env.scoreboard.check_failures.exists(check) ? longint'(env.scoreboard.check_failures[check]) : 0;
    endfunction

    function int unsigned bound_check(logic [7:0] side);
      return (side == SIDE_BUY) ? 32'(CHK_LONG_LIMIT) : 32'(CHK_SHORT_LIMIT);
    endfunction

    // Sends one frame and checks which way its position bound went
    task probe(pbr_tb_frame frame, bit expect_fail);
      int unsigned check = bound_check(frame.side());
      longint failed_before = failures(check);
      send_wait(frame);
      if (PAIR_LIMIT_EN && (failures(check) - failed_before) != longint'(expect_fail))
        env.control_error($sformatf(
                          "pair_bounds: %s %s: position bound failed %0d times, expected %0d",
                          frame.type_name(),
                          frame.describe(),
                          failures(check) - failed_before,
                          expect_fail
                          ));
      if (frame.message_type() == MSG_NEW &&
          env.model.orders.exists(pbr_tb_model::order_key(frame.port, frame.client_order_id())))
        held.push_back(frame);
    endtask

    task report(int unsigned kind, pbr_tb_frame frame, longint quantity = 0);
      env.send_report(kind, frame.port, frame.client_order_id(), 32'(quantity));
      env.wait_quiet(24);
    endtask

    task limits(logic [7:0] side, longint limit);
      bit buy = (side == SIDE_BUY);
      env.set_account_risk(account, wide_t'(1) << 80, buy ? 64'(limit) : OPEN_LIMIT,
                           buy ? OPEN_LIMIT : 64'(limit));
      env.cycles(20);
    endtask

    function pbr_tb_frame new_order(logic [7:0] side, longint quantity, int unsigned port = 0);
      return order(port, 0, account, 0, side, quantity, REFERENCE_PRICE);
    endfunction

    // Worst case of the tested side, from the model's pair
    function longint worst(logic [7:0] side);
      pbr_tb_pair pair = env.model.pair_of(account, key_of(0));
      if (pair == null) return 0;
      return (side == SIDE_BUY) ? pair.position + pair.open_buys : pair.open_sells - pair.position;
    endfunction

    task clean_up();
      foreach (held[k]) env.send_report(REPORT_CANCEL_CONFIRM, held[k].port, held[k].client_order_id());
      held.delete();
      env.wait_quiet(24);
      env.check_account(account);
      env.load_position(account, key_of(0), 0, 1);
      env.check_pair(account, key_of(0));
    endtask

    // The base order leaves the given headroom under the limit
    task scenario(logic [7:0] side, longint position, longint base_qty, longint headroom);
      bit buy = (side == SIDE_BUY);
      longint limit = (buy ? position + base_qty : base_qty - position) + headroom;
      pbr_tb_frame base;
      limits(side, limit);
      if (position != 0) env.load_position(account, key_of(0), position, 1);

      // Open quantity on the other side does not count
      probe(new_order(buy ? SIDE_SELL : SIDE_BUY, 30), 0);
      base = new_order(side, base_qty);
      probe(base, 0);

      // New orders one past the headroom, at it, and one past a full pair
      probe(new_order(side, headroom + 1), 1);
      probe(new_order(side, headroom), 0);
      probe(new_order(side, 1), 1);

      // Replaces are checked on their growth only
      probe(follow_up(base, MSG_REPLACE, base_qty, REFERENCE_PRICE + 100), 0);
      report(REPORT_ACK_REPLACE, base);
      probe(follow_up(base, MSG_REPLACE, base_qty + 1, REFERENCE_PRICE), 1);
      probe(follow_up(base, MSG_REPLACE, base_qty - 7, REFERENCE_PRICE), 0);
      probe(new_order(side, 1), 1);
      report(REPORT_ACK_REPLACE, base);
      probe(follow_up(base, MSG_REPLACE, base_qty + 1, REFERENCE_PRICE), 1);
      probe(follow_up(base, MSG_REPLACE, base_qty, REFERENCE_PRICE), 0);
      report(REPORT_ACK_REPLACE, base);

      // A partial fill moves position and open quantity alike
      report(REPORT_FILL, base, 5);
      probe(follow_up(base, MSG_REPLACE, base_qty + 1, REFERENCE_PRICE), 1);
      probe(follow_up(base, MSG_REPLACE, base_qty, REFERENCE_PRICE - 100), 0);
      report(REPORT_ACK_REPLACE, base);
      if (PAIR_LIMIT_EN && worst(side) != limit)
        env.control_error($sformatf(
                          "pair_bounds: worst case %0d after the fill, expected the limit %0d",
                          worst(side),
                          limit
                          ));
      env.check_pair(account, key_of(0));

      // Limit lowered under the worst case: a shrink still passes
      if (limit >= 10) begin
        limits(side, limit - 10);
        probe(follow_up(base, MSG_REPLACE, base_qty - 2, REFERENCE_PRICE), 0);
        report(REPORT_ACK_REPLACE, base);
        probe(new_order(side, 1), 1);
        probe(follow_up(base, MSG_REPLACE, base_qty - 1, REFERENCE_PRICE), 1);
        probe(follow_up(base, MSG_REPLACE, base_qty - 2, REFERENCE_PRICE + 100), 0);
        report(REPORT_REJECT_REPLACE, base);
      end

      // Back to back over the boundary, from every port
      limits(side, worst(side) + 30);
      begin
        longint failed_before = failures(bound_check(side));
        foreach (env.ports[p]) env.ports[p].back_to_back = 1;
        for (int k = 0; k < 4; k++) send(new_order(side, 10, k % N_PORTS));
        env.wait_quiet(24);
        foreach (env.ports[p]) env.ports[p].back_to_back = 0;
        if (PAIR_LIMIT_EN && failures(bound_check(side)) - failed_before != 1)
          env.control_error($sformatf(
                            "pair_bounds: %0d of four back-to-back orders over a headroom of 30 failed",
                            failures(bound_check(side)) - failed_before
                            ));
        foreach (live[key])
        if (env.model.orders.exists(key) && env.model.orders[key].account == account) begin
          bit known = 0;
          foreach (held[k]) if (held[k] == live[key]) known = 1;
          if (!known) held.push_back(live[key]);
        end
      end
      env.check_pair(account, key_of(0));
      clean_up();
      scenarios_run++;
    endtask

    // Far from the limit with the position at the end of its range
    task far_scenario(logic [7:0] side, longint position);
      limits(side, 0);
      env.load_position(account, key_of(0), position, 1);
      probe(new_order(side, top_qty), 0);
      env.check_pair(account, key_of(0));
      clean_up();
    endtask

    task body();
      env.set_account_order(account, wide_t'(top_qty), wide_t'(1) << 80);
      env.cycles(20);

      // Buy side: flat, long, short, across bit POS_W-1, across zero
      scenario(SIDE_BUY, 0, 100, 50);
      scenario(SIDE_BUY, 500, 40, 1);
      scenario(SIDE_BUY, -500, 700, 9);
      scenario(SIDE_BUY, position_top - 105, 100, 1000);
      scenario(SIDE_BUY, -(top_qty - 1), top_qty - 1, 20);

      // Sell side, with sell short as well
      scenario(SIDE_SELL, 0, 100, 50);
      scenario(SIDE_SHORT, -500, 40, 1);
      scenario(SIDE_SELL, 500, 700, 9);
      scenario(SIDE_SHORT, -position_top + 104, 100, 1000);
      scenario(SIDE_SELL, top_qty - 1, top_qty - 1, 20);

      far_scenario(SIDE_BUY, -position_top - 1);
      far_scenario(SIDE_SELL, position_top);
      $display("pair_bounds: %0d scenarios at the limit, two at the end of the position range",
               scenarios_run);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // control_race: control ops right before and right after a commit
  // ---------------------------------------------------------------------------
  class pbr_tb_test_control_race extends pbr_tb_test;
    localparam int RACE_ACCOUNT = 0;
    localparam int RACE_PAIR = 1;
    localparam int RACE_ORDER_NEW = 2;
    localparam int RACE_ORDER_REPLACE = 3;
    localparam int RACE_ORDER_CANCEL = 4;
    localparam int RACE_THROTTLE = 5;
    localparam int RACE_LOAD = 6;
    localparam int RACE_FILL = 7;
    localparam int RACE_CONFIRM = 8;
    localparam int OFFSET_FIRST = -4;
    localparam int OFFSET_LAST = 11;

    // Sequence distances from the commit to the control op, keyed by twice
    // the kind, plus one when the other ports were busy
    int unsigned distances[int][longint];
    bit          background;
    int unsigned trial_port;

    function new(pbr_tb_env env);
      super.new(env, "control_race");
      min_decisions = 200;
    endfunction

    function pbr_tb_report make_report(int unsigned kind, pbr_tb_frame frame, longint quantity = 0);
      pbr_tb_report report = new();
      report.kind = kind;
      report.port = frame.port;
      report.client_order_id = frame.client_order_id();
      report.quantity = 32'(quantity);
      return report;
    endfunction

    // Each approved order of the trial is confirmed cancelled afterwards
    task release_all();
      foreach (live[key])
      if (env.model.orders.exists(key))
        env.send_report(REPORT_CANCEL_CONFIRM, live[key].port, live[key].client_order_id());
      live.delete();
      env.wait_quiet(24);
    endtask

    // Rejected orders from the other ports keep every cycle busy, so that a
    // distance in sequence numbers is a distance in issue slots
    task background_traffic();
      while (background) begin
        foreach (env.ports[p])
        if (p != trial_port && env.ports[p].queue.size() < 2)
          env.ports[p].send(order(p, p % N_SESSIONS, 9, 1, SIDE_BUY, 10, REFERENCE_PRICE));
        env.cycles(1);
      end
    endtask

    task trial(int kind, int offset, int unsigned port, bit load);
      pbr_tb_control op = new();
      pbr_tb_frame frame;
      pbr_tb_frame base;
      pbr_tb_report report;
      longint distance;
      op.kind = CTL_OP_READ_ACCOUNT;
      op.port = port;

      // The commit and the op that reads what it wrote
      case (kind)
        RACE_ACCOUNT: begin
          op.account = 2;
          frame = order(port, 0, 2, 0, SIDE_BUY, longint'(offset) + 16, REFERENCE_PRICE);
        end
        RACE_PAIR: begin
          op.kind = CTL_OP_READ_PAIR;
          op.account = 1;
          op.key = key_of(1);
          frame = order(port, 0, 1, 1, SIDE_SELL, 20, REFERENCE_PRICE);
        end
        RACE_ORDER_NEW: begin
          op.kind = CTL_OP_READ_ORDER;
          frame = order(port, 0, 2, 0, SIDE_BUY, 30, REFERENCE_PRICE);
          op.client_order_id = frame.client_order_id();
        end
        RACE_ORDER_REPLACE, RACE_ORDER_CANCEL: begin
          op.kind = CTL_OP_READ_ORDER;
          base = order(port, 0, 2, 0, SIDE_BUY, 30, REFERENCE_PRICE);
          send_wait(base);
          op.client_order_id = base.client_order_id();
          frame = (kind == RACE_ORDER_CANCEL) ? follow_up(base, MSG_CANCEL, 0, 0) :
              follow_up(base, MSG_REPLACE, 45, REFERENCE_PRICE + 200);
        end
        RACE_THROTTLE: begin
          op.kind = CTL_OP_READ_THROTTLE;
          op.account = 3;
          frame = order(port, 0, 3, 0, SIDE_BUY, 10, REFERENCE_PRICE);
        end
        RACE_LOAD: begin
          op.kind = CTL_OP_LOAD_POSITION;
          op.account = 4;
          op.key = key_of(0);
          op.position = longint'(offset) + 50;
          frame = order(port, 0, 4, 0, SIDE_BUY, 60, REFERENCE_PRICE);
        end
        default: begin
          op.kind = CTL_OP_READ_PAIR;
          op.account = (kind == RACE_FILL) ? 5 : 6;
          op.key = key_of(0);
          base = order(port, 0, op.account, 0, (kind == RACE_FILL) ? SIDE_SELL : SIDE_BUY, 40,
                       REFERENCE_PRICE);
          send_wait(base);
          report = make_report((kind == RACE_FILL) ? REPORT_FILL : REPORT_CANCEL_CONFIRM, base,
                               longint'(offset) + 7);
        end
      endcase
      env.control_arguments(op);
      trial_port = port;
      background = load;
      if (background) begin
        fork
          background_traffic();
        join_none
        env.cycles(6);
      end

      // The control op goes in offset cycles after the commit starts
      fork
        begin
          if (offset < 0) env.cycles(-offset);
          if (report != null) env.report_driver.reports.push_back(report);
          else send(frame);
        end
        begin
          if (offset > 0) env.cycles(offset);
          env.control_launch(op);
        end
      join
      env.control_finish(op);
      background = 0;

      // A later decision places the op in sequence
      env.cycles(20);
      send_wait(order(0, 0, 7, 0, SIDE_BUY, 10, REFERENCE_PRICE));
      env.wait_quiet(24);
      env.control_compare(op);
      if (kind == RACE_LOAD) begin
        env.check_pair(4, key_of(0));
        distance = frame.seq - op.seq;
      end else distance = op.seq - ((report != null) ? report.seq : frame.seq);
      distances[2*kind+int'(load)][distance]++;
      if (env.scoreboard.verbose)
        $display("control_race: kind %0d offset %0d background %0d distance %0d", kind, offset,
                 load, distance);

      // Back to a known state for the next trial
      release_all();
      if (kind == RACE_LOAD) env.load_position(4, key_of(0), 0, 1);
    endtask

    task body();
      int trials = 0;
      int last_kind = AUDIT_EN ? RACE_CONFIRM : RACE_LOAD;
      env.set_account_risk(4, wide_t'(1) << 80, 100, 64'd1 << 40);
      env.set_throttle(0, 3, 50, 1_000_000_000, 10, 32'h7FFF_FFFF, 1, 1);
      env.set_account_order(9, 0, 0);
      foreach (env.ports[p]) begin
        env.ports[p].gap_percent  = 0;
        env.ports[p].back_to_back = 1;
      end
      env.report_driver.gap_percent = 0;
      env.wait_quiet(40);
      for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++)
        for (int kind = 0; kind <= last_kind; kind++) begin
          trial(kind, offset, 32'(trials) % N_PORTS, 0);
          if (N_PORTS > 1 && kind < RACE_FILL) trial(kind, offset, 32'(trials) % N_PORTS, 1);
          trials++;
        end

      // Idle, each kind must have met its commit from both sides and in the
      // next issue slot. Under load it must have landed inside the forwarding
      // window behind it.
      foreach (distances[mode]) begin
        string line = $sformatf("control_race: kind %0d%s distances", mode / 2,
                                (mode % 2 != 0) ? " under load" : "");
        bit seen_before = 0;
        bit seen_window = 0;
        foreach (distances[mode][d]) begin
          line = {line, $sformatf(" %0d:%0d", d, distances[mode][d])};
          if (d < 0) seen_before = 1;
          if (d >= 1 && d <= 8) seen_window = 1;
        end
        $display("%s", line);
        if (mode % 2 == 0 && (!distances[mode].exists(1) || !seen_before))
          env.control_error($sformatf(
                            "control_race: kind %0d never met its commit at distance 1 and from before",
                            mode / 2
                            ));
        if (mode % 2 != 0 && (!seen_window || !seen_before))
          env.control_error($sformatf(
                            "control_race: kind %0d under load never landed 1 to 8 behind its commit and before it",
                            mode / 2
                            ));
      end
      for (int kind = 0; kind <= last_kind; kind++)
        if (!distances.exists(2 * kind))
          env.control_error($sformatf("control_race: kind %0d never ran", kind));
      env.check_account(2);
      env.check_pair(1, key_of(1));
      env.check_pair(5, key_of(0));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // book_wrap: slots freed out of allocation order until every slot is reused
  // ---------------------------------------------------------------------------
  class pbr_tb_test_book_wrap extends pbr_tb_test;
    pbr_tb_frame held      [$];
    longint      allocated;
    longint      released;
    int unsigned full_rejects;

    function new(pbr_tb_env env);
      super.new(env, "book_wrap");
      min_decisions = 2 * N_ORDERS + 2;
      min_reports = 2 * N_ORDERS;
    endfunction

    function pbr_tb_frame next_order();
      int unsigned k = 32'(allocated);
      int unsigned port = k % N_PORTS;
      int unsigned quantity = 1 + k % 97;
      int unsigned tick = k % 41;
      pbr_tb_frame frame = order(port, k % N_SESSIONS, 1 + k % 3, k % 2, 8'(k % 3), longint'(quantity),
                                 REFERENCE_PRICE - 2000 + longint'(tick) * 100);
      allocated++;
      return frame;
    endfunction

    function longint failures(int unsigned check);
      return env.scoreboard.check_failures.exists(check) ? longint'(env.scoreboard.check_failures[check]) : 0;
    endfunction

    // Sends count orders and one more, so that exactly one finds the book full
    task allocate(int unsigned count);
      longint failed_before = failures(32'(CHK_BOOK_FULL));
      pbr_tb_frame sent[$];
      for (int k = 0; k <= count; k++) begin
        pbr_tb_frame frame = next_order();
        while (env.ports[frame.port].queue.size() > 4) env.cycles(1);
        send(frame);
        sent.push_back(frame);
      end
      env.wait_quiet(40);
      foreach (sent[k])
      if (env.model.orders.exists(pbr_tb_model::order_key(sent[k].port, sent[k].client_order_id())))
        held.push_back(sent[k]);
      if (env.model.orders.size() != N_ORDERS || failures(32'(CHK_BOOK_FULL)) - failed_before != 1)
        env.control_error($sformatf(
                          "book_wrap: %0d live orders and %0d BOOK_FULL after %0d more, expected %0d and 1",
                          env.model.orders.size(),
                          failures(32'(CHK_BOOK_FULL)) - failed_before,
                          count,
                          N_ORDERS
                          ));
      full_rejects++;
    endtask

    // Releases count held orders picked at random, each by a different
    // report, some after a cancel or a replace of their own
    task release_random(int unsigned count);
      pbr_tb_frame cancels[$];
      for (int k = 0; k < count && held.size() > 0; k++) begin
        int unsigned pick = $urandom_range(held.size() - 1);
        pbr_tb_frame frame = held[pick];
        int unsigned how = $urandom_range(99);
        longint quantity = longint'(frame.quantity());
        held.delete(pick);
        while (env.report_driver.reports.size() > 8) env.cycles(1);
        if (how < 10) cancels.push_back(frame);
        else if (how < 40) env.send_report(REPORT_CANCEL_CONFIRM, frame.port, frame.client_order_id());
        else if (how < 65) env.send_report(REPORT_FILL, frame.port, frame.client_order_id(), 32'(quantity));
        else if (how < 80) env.send_report(REPORT_REJECT_NEW, frame.port, frame.client_order_id());
        else if (how < 90) env.send_report(REPORT_FILL, frame.port, frame.client_order_id(), 32'(quantity + 1));
        else begin
          env.send_report(REPORT_FILL, frame.port, frame.client_order_id(), 1);
          env.send_report(REPORT_FILL, frame.port, frame.client_order_id(), 32'(quantity - 1));
        end
        released++;
      end

      // Cancels go out first and are confirmed once decided
      foreach (cancels[k]) send(follow_up(cancels[k], MSG_CANCEL, 0, 0));
      env.wait_quiet(24);
      foreach (cancels[k]) begin
        while (env.report_driver.reports.size() > 8) env.cycles(1);
        env.send_report(REPORT_CANCEL_CONFIRM, cancels[k].port, cancels[k].client_order_id());
      end
      env.wait_quiet(24);
    endtask

    task check_some(int unsigned count);
      for (int k = 0; k < count && held.size() > 0; k++) begin
        pbr_tb_frame frame = held[$urandom_range(held.size() - 1)];
        env.check_order(frame.port, frame.client_order_id());
      end
    endtask

    task body();
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      env.report_driver.gap_percent = 0;

      // Every slot once
      allocate(N_ORDERS);
      check_some(8);

      // Partial releases at full, so the ring wraps at odd places
      for (int round = 0; round < 12; round++) begin
        int unsigned count = $urandom_range(N_ORDERS / 32, 1) | 1;
        release_random(count);
        allocate(count);
        check_some(2);
      end

      // Drained in random order, then every slot a second time
      release_random(held.size());
      if (env.model.orders.size() != 0)
        env.control_error($sformatf("book_wrap: %0d orders live after the drain", env.model.orders.size()));
      for (int a = 1; a <= 3; a++) env.check_account(a);
      allocate(N_ORDERS);
      check_some(8);
      release_random(held.size());
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      live.delete();
      for (int a = 1; a <= 3; a++) begin
        env.check_account(a);
        env.check_pair(a, key_of(0));
        env.check_pair(a, key_of(1));
      end
      $display("book_wrap: %0d orders allocated, %0d released, %0d times full", allocated - longint'(full_rejects),
               released, full_rejects);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // symbol_reuse: every symbol index deleted and inserted again
  // ---------------------------------------------------------------------------
  class pbr_tb_test_symbol_reuse extends pbr_tb_test;
    localparam int unsigned BATCH = 32;
    localparam int unsigned BAND_BPS = 10;
    logic        [63:0] key_at   [int unsigned];
    int unsigned        uses     [int unsigned];
    int unsigned        passes   = 2;

    function new(pbr_tb_env env);
      super.new(env, "symbol_reuse");
      min_decisions = 2 * N_SYMBOLS;
      void'($value$plusargs("PASSES=%d", passes));
    endfunction

    // Every index and pass has its own reference, further apart than the band
    function longint price_of(int unsigned index, int unsigned pass);
      int unsigned odd = pass % 2;
      return REFERENCE_PRICE + longint'(index) * 10_000 + longint'(odd) * 5_000;
    endfunction

    function pbr_tb_frame on_key(logic [63:0] key, int unsigned slot, longint price,
                                 logic [7:0] side = SIDE_BUY);
      pbr_tb_frame frame = order(slot % N_PORTS, slot % N_SESSIONS, 1, 0, side, 10, price);
      frame.beats[1] = key;
      return frame;
    endfunction

    function void release_all();
      foreach (live[key])
      if (env.model.orders.exists(key))
        env.send_report(REPORT_CANCEL_CONFIRM, live[key].port, live[key].client_order_id());
      live.delete();
    endfunction

    task batch(int unsigned first, int unsigned pass);
      logic [63:0] old_keys[$];
      pbr_tb_frame resting;
      int unsigned last = (first + BATCH < N_SYMBOLS) ? first + BATCH : N_SYMBOLS;

      // An order rests on an old key across its delete and the reuse of its index
      if (key_at.exists(first)) begin
        logic [511:0] reference = env.model.latest(TABLE_REFERENCE, first);
        longint middle = longint'((reference[64+:128] + reference[192+:128]) / 2);
        resting = on_key(key_at[first], first, reference[0] ? middle : REFERENCE_PRICE);
        send_wait(resting);
        if (!env.model.orders.exists(pbr_tb_model::order_key(resting.port, resting.client_order_id())))
          resting = null;
      end

      // Old keys out, new keys in
      for (int unsigned i = first; i < last; i++) begin
        if (key_at.exists(i)) begin
          env.expect_symbol(SYM_DELETE, key_at[i], 0, SYM_DONE);
          old_keys.push_back(key_at[i]);
        end
        key_at[i] = {$urandom(), $urandom()};
        env.insert_symbol(key_at[i], i, (i % 4 == 0) ? 1 : 0, (i % 4 == 0) ? 1 : 0);
        uses[i]++;
      end

      // Nothing inherited: no reference, and none of the attributes that the
      // first index of the batch had
      send(on_key(key_at[first], first, price_of(first, pass)));
      send(on_key(key_at[last-1], last - 1, price_of(last - 1, pass)));
      env.wait_quiet(24);
      for (int unsigned i = first; i < last; i++) begin
        env.send_reference(i, BAND_BPS, price_of(i, pass));
        env.send_quote(i, 0, 0);
      end
      env.set_symbol_attr(first, 1, 1, 1);
      for (int unsigned i = first + 5; i < last; i += 5)
        env.set_symbol_attr(i, (i / 5 + pass) % 2 == 0, 0, (i / 5 + pass) % 3 == 0);
      env.wait_quiet(40);
      env.cycles(20);

      // Each new key finds its own index: its own reference passes, and a
      // neighbour's would fail the band
      for (int unsigned i = first; i < last; i++) begin
        send(on_key(key_at[i], i, price_of(i, pass)));
        if (i % 4 == 0) send(on_key(key_at[i], i, price_of(i, pass) + 50));
        if (i % 7 == 0) send(on_key(key_at[i], i, price_of(i + 1, pass), SIDE_SELL));
      end
      foreach (old_keys[k]) if (k % 8 == 0) send(on_key(old_keys[k], first + k, price_of(first + k, pass)));
      env.wait_quiet(24);

      // The resting order cannot be replaced on its deleted key, but can be cancelled
      if (resting != null) begin
        send_wait(follow_up(resting, MSG_REPLACE, 20, resting.price()));
        env.check_pair(1, resting.key());
        send_wait(follow_up(resting, MSG_CANCEL, 0, 0));
      end
      release_all();
      env.wait_quiet(24);
    endtask

    task body();
      for (int unsigned s = 0; s < symbols_used; s++) begin
        key_at[s] = key_of(s);
        uses[s] = 1;
      end
      for (int unsigned pass = 0; pass < passes; pass++)
        for (int unsigned first = 0; first < N_SYMBOLS; first += BATCH) batch(first, pass);
      for (int unsigned i = 0; i < N_SYMBOLS; i++)
        if (!uses.exists(i) || uses[i] < 2)
          env.control_error($sformatf("symbol_reuse: index %0d used %0d times", i, uses.exists(i) ? uses[i] : 0));
      env.check_account(1);
      $display("symbol_reuse: %0d indices, each inserted at least twice", N_SYMBOLS);
    endtask
  endclass

  `include "dv/tests/pbr_tb_stp_tests.svh"
  `include "dv/tests/pbr_tb_ssr_tests.svh"
  `include "dv/tests/pbr_tb_hier_tests.svh"
  `include "dv/tests/pbr_tb_random_hier.svh"
  `include "dv/tests/pbr_tb_hier_race_tests.svh"
  `include "dv/tests/pbr_tb_mc_tests.svh"
  `include "dv/tests/pbr_tb_report_tests.svh"
  `include "dv/tests/pbr_tb_reset_tests.svh"

  // ---------------------------------------------------------------------------
  // Selection by name
  // ---------------------------------------------------------------------------
  task automatic run(string name, pbr_tb_env env);
    pbr_tb_test test;
    pbr_tb_test_smoke test_smoke;
    pbr_tb_test_checks test_checks;
    pbr_tb_test_random test_random;
    pbr_tb_test_latency test_latency;
    pbr_tb_test_throughput test_throughput;
    pbr_tb_test_limit_update test_limit_update;
    pbr_tb_test_reset test_reset;
    pbr_tb_test_ref_race test_ref_race;
    pbr_tb_test_same_coid test_same_coid;
    pbr_tb_test_kill_mid test_kill_mid;
    pbr_tb_test_saturation test_saturation;
    pbr_tb_test_book_refill test_book_refill;
    pbr_tb_test_pair_full test_pair_full;
    pbr_tb_test_symbol_stash test_symbol_stash;
    pbr_tb_test_hazard test_hazard;
    pbr_tb_test_fill_replace test_fill_replace;
    pbr_tb_test_throttle test_throttle;
    pbr_tb_test_audit_stall test_audit_stall;
    pbr_tb_test_symbol_churn test_symbol_churn;
    pbr_tb_test_fairness test_fairness;
    pbr_tb_test_kill_pulse test_kill_pulse;
    pbr_tb_test_failed_insert test_failed_insert;
    pbr_tb_test_report_outcomes test_report_outcomes;
    pbr_tb_test_stale_race test_stale_race;
    pbr_tb_test_reset_mid test_reset_mid;
    pbr_tb_test_notional_edge test_notional_edge;
    pbr_tb_test_pair_bounds test_pair_bounds;
    pbr_tb_test_control_race test_control_race;
    pbr_tb_test_book_wrap test_book_wrap;
    pbr_tb_test_symbol_reuse test_symbol_reuse;

    if (name == "smoke") begin
      test_smoke = new(env);
      test = test_smoke;
    end else if (name == "checks") begin
      test_checks = new(env);
      test = test_checks;
    end else if (name == "random") begin
      test_random = new(env);
      test = test_random;
    end else if (name == "latency") begin
      test_latency = new(env);
      test = test_latency;
    end else if (name == "throughput") begin
      test_throughput = new(env);
      test = test_throughput;
    end else if (name == "limit_update") begin
      test_limit_update = new(env);
      test = test_limit_update;
    end else if (name == "reset") begin
      test_reset = new(env);
      test = test_reset;
    end else if (name == "ref_race") begin
      test_ref_race = new(env);
      test = test_ref_race;
    end else if (name == "same_coid") begin
      test_same_coid = new(env);
      test = test_same_coid;
    end else if (name == "kill_mid") begin
      test_kill_mid = new(env);
      test = test_kill_mid;
    end else if (name == "saturation") begin
      test_saturation = new(env);
      test = test_saturation;
    end else if (name == "book_refill") begin
      test_book_refill = new(env);
      test = test_book_refill;
    end else if (name == "fill_replace") begin
      test_fill_replace = new(env);
      test = test_fill_replace;
    end else if (name == "throttle") begin
      test_throttle = new(env);
      test = test_throttle;
    end else if (name == "audit_stall") begin
      test_audit_stall = new(env);
      test = test_audit_stall;
    end else if (name == "symbol_churn") begin
      test_symbol_churn = new(env);
      test = test_symbol_churn;
    end else if (name == "hazard") begin
      test_hazard = new(env);
      test = test_hazard;
    end else if (name == "symbol_stash") begin
      test_symbol_stash = new(env);
      test = test_symbol_stash;
    end else if (name == "pair_full") begin
      test_pair_full = new(env);
      test = test_pair_full;
    end else if (name == "fairness") begin
      test_fairness = new(env);
      test = test_fairness;
    end else if (name == "kill_pulse") begin
      test_kill_pulse = new(env);
      test = test_kill_pulse;
    end else if (name == "failed_insert") begin
      test_failed_insert = new(env);
      test = test_failed_insert;
    end else if (name == "report_outcomes") begin
      test_report_outcomes = new(env);
      test = test_report_outcomes;
    end else if (name == "stale_race") begin
      test_stale_race = new(env);
      test = test_stale_race;
    end else if (name == "reset_mid") begin
      test_reset_mid = new(env);
      test = test_reset_mid;
    end else if (name == "notional_edge") begin
      test_notional_edge = new(env);
      test = test_notional_edge;
    end else if (name == "pair_bounds") begin
      test_pair_bounds = new(env);
      test = test_pair_bounds;
    end else if (name == "control_race") begin
      test_control_race = new(env);
      test = test_control_race;
    end else if (name == "book_wrap") begin
      test_book_wrap = new(env);
      test = test_book_wrap;
    end else if (name == "symbol_reuse") begin
      test_symbol_reuse = new(env);
      test = test_symbol_reuse;
    end else begin
      test = stp_test(name, env);
      if (test == null) test = ssr_test(name, env);
      if (test == null) test = hier_test(name, env);
      if (test == null) test = random_hier_test(name, env);
      if (test == null) test = hier_race_test(name, env);
      if (test == null) test = mc_test(name, env);
      if (test == null) test = report_test(name, env);
      if (test == null) test = reset_test(name, env);
      if (test == null) $fatal(1, "unknown test '%s'", name);
    end
    test.run();
  endtask

endpackage
