// =============================================================================
// pbr_tb_stp_tests.svh : self-trade prevention tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Response and audit tap
  // ---------------------------------------------------------------------------
  // Keeps the bitmap and the first response cycle of every decision, and the
  // time of day of every decision and report record, by sequence number, so a
  // test can state its own expectation for a message.
  class pbr_tb_stp_tap;
    pbr_tb_env       env;
    logic     [31:0] fail_of      [longint];
    longint          cycle_of     [longint];
    logic     [63:0] tod_of       [longint];
    longint unsigned self_trades;
    bit              running;

    function new(pbr_tb_env env);
      this.env = env;
    endfunction

    function void start();
      if (running) return;
      running = 1;
      foreach (env.response_monitors[p]) begin
        automatic int unsigned port = p;
        fork
          watch_responses(port);
        join_none
      end
      if (AUDIT_EN) begin
        fork
          watch_audit();
        join_none
      end
    endfunction

    task watch_responses(int unsigned port);
      virtual pbr_tb_axis_if vif = env.response_monitors[port].vif;
      logic [63:0] first_beat;
      longint first_cycle;
      bit have_first = 0;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n !== 1'b1) have_first = 0;
        else if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
          if (!have_first) begin
            first_beat  = vif.data;
            first_cycle = env.sys.cycle;
            have_first  = 1;
          end else begin
            longint seq = longint'(first_beat[63:32]);
            fail_of[seq]  = vif.data[63:32];
            cycle_of[seq] = first_cycle;
            if (vif.data[32+CHK_SELF_TRADE] === 1'b1) self_trades++;
            have_first = 0;
          end
        end
      end
    endtask

    task watch_audit();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1 &&
            vif.data[7:0] inside {AUD_DECISION, AUD_REPORT})
          tod_of[longint'(vif.data[63:32])] = vif.data[64+:64];
      end
    endtask

    // Issue distance in cycles between two sequence numbers, or -1
    function longint distance(longint first, longint second);
      if (AUDIT_EN) begin
        if (!tod_of.exists(first) || !tod_of.exists(second)) return -1;
        return longint'(tod_of[second] - tod_of[first]) / longint'(TOD_STEP);
      end
      if (!cycle_of.exists(first) || !cycle_of.exists(second)) return -1;
      return cycle_of[second] - cycle_of[first];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Base of the directed tests
  // ---------------------------------------------------------------------------
  class pbr_tb_stp_test extends pbr_tb_test;
    pbr_tb_stp_tap tap;
    int unsigned   resting_port;
    int unsigned   incoming_port;
    int unsigned   expectations;
    int unsigned   min_expectations = 1;

    localparam longint PRICE = REFERENCE_PRICE;

    function new(pbr_tb_env env, string name);
      super.new(env, name);
      tap = new(env);
      resting_port  = 0;
      incoming_port = (N_PORTS > 1) ? 1 : 0;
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
      $display("%s: %0d own expectations checked, %0d SELF_TRADE rejects seen", name, expectations,
               tap.self_trades);
      if (expectations < min_expectations)
        env.control_error($sformatf("%s: only %0d own expectations checked, at least %0d needed",
                                    name, expectations, min_expectations));
      if (!STP_EN && tap.self_trades != 0)
        env.control_error($sformatf("%s: SELF_TRADE set %0d times in a build without STP", name,
                                    tap.self_trades));
    endfunction

    task set_stp(int unsigned account, bit enable);
      env.set_account_risk(account, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40, enable);
    endtask

    // Bitmap of a decided frame, from the tap
    function logic [31:0] bitmap(pbr_tb_frame frame);
      if (frame.seq < 0 || !tap.fail_of.exists(frame.seq)) begin
        env.control_error($sformatf("%s: no response seen for %s", name, frame.describe()));
        return 'x;
      end
      return tap.fail_of[frame.seq];
    endfunction

    function bit approved(pbr_tb_frame frame);
      return bitmap(frame) === 32'h0;
    endfunction

    // Approved, or rejected with SELF_TRADE alone where the build has STP
    function void expect_stp(pbr_tb_frame frame, bit blocked, string what);
      logic [31:0] expected = (blocked && STP_EN) ? (32'h1 << CHK_SELF_TRADE) : 32'h0;
      logic [31:0] seen = bitmap(frame);
      expectations++;
      if (seen !== expected)
        env.control_error($sformatf("%s: %s: bitmap %08h, expected %08h (%s)", name, what, seen,
                                    expected, frame.describe()));
    endfunction

    // Where the check may be conservative: a cross must still be rejected,
    // and a message that crosses nothing may be rejected for SELF_TRADE only
    function void expect_stp_at_least(pbr_tb_frame frame, bit crosses, string what);
      logic [31:0] seen;
      if (crosses || !STP_EN) begin
        expect_stp(frame, crosses, what);
        return;
      end
      seen = bitmap(frame);
      expectations++;
      if (seen !== 32'h0 && seen !== (32'h1 << CHK_SELF_TRADE))
        env.control_error($sformatf("%s: %s: bitmap %08h, expected 0 or SELF_TRADE alone", name,
                                    what, seen));
    endfunction

    // Builders on account 1, symbol 0 unless given
    function pbr_tb_frame stp_order(int unsigned port, logic [7:0] side, longint price,
                                    longint quantity = 100, int unsigned account = 1,
                                    int unsigned symbol = 0);
      return order(port, port % N_SESSIONS, account, symbol, side, quantity, price);
    endfunction

    task report(int unsigned kind, pbr_tb_frame frame, longint quantity = 0);
      env.send_report(kind, frame.port, frame.client_order_id(), 32'(quantity));
      env.wait_quiet(24);
    endtask

    // Removes an approved new order with a cancel confirm
    task retire(pbr_tb_frame frame);
      if (frame == null || frame.message_type() != MSG_NEW || !approved(frame)) return;
      env.send_report(REPORT_CANCEL_CONFIRM, frame.port, frame.client_order_id());
      live.delete(pbr_tb_model::order_key(frame.port, frame.client_order_id()));
    endtask

    // One opposite order from the incoming port, retired at once if approved
    task probe(logic [7:0] side, longint price, bit blocked, string what,
               int unsigned account = 1, int unsigned symbol = 0);
      pbr_tb_frame frame = stp_order(incoming_port, side, price, 10, account, symbol);
      send_wait(frame);
      expect_stp(frame, blocked, what);
      retire(frame);
      env.wait_quiet(24);
    endtask

    task place(pbr_tb_frame frame, bit blocked, string what);
      send_wait(frame);
      expect_stp(frame, blocked, what);
    endtask

    // Pair read back: absent in the design, and the model agrees
    task expect_pair_free(int unsigned account, logic [63:0] key, string what);
      bit ok;
      logic [63:0] results[4];
      env.control_op(CTL_OP_READ_PAIR, account, 0, 0, key, 0, ok, results);
      expectations++;
      if (ok) env.control_error($sformatf("%s: %s: pair %0d/%016h still allocated", name, what,
                                          account, key));
      env.check_pair(account, key);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_cross: two orders of one pair at every issue distance
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_cross extends pbr_tb_stp_test;
    localparam int unsigned VARIANTS = 10;
    localparam int unsigned MAX_DISTANCE = 12;
    int unsigned distances[longint];

    function new(pbr_tb_env env);
      super.new(env, "stp_cross");
      min_decisions = 200;
      min_expectations = 2 * VARIANTS * (MAX_DISTANCE + 1);
    endfunction

    // Variant v: the older message, the younger one, a resting order that
    // one of them replaces, and whether the two cross
    function void build(int unsigned variant, output pbr_tb_frame resting, output pbr_tb_frame older,
                        output pbr_tb_frame younger, output bit crosses, output string what);
      int unsigned a = resting_port;
      int unsigned b = incoming_port;
      resting = null;
      case (variant)
        0: begin
          older = stp_order(a, SIDE_BUY, PRICE);
          younger = stp_order(b, SIDE_SELL, PRICE);
          crosses = 1;
          what = "sell at the buy price";
        end
        1: begin
          older = stp_order(a, SIDE_BUY, PRICE);
          younger = stp_order(b, SIDE_SELL, PRICE + 1);
          crosses = 0;
          what = "sell one tick above the buy";
        end
        2: begin
          older = stp_order(a, SIDE_SELL, PRICE);
          younger = stp_order(b, SIDE_BUY, PRICE);
          crosses = 1;
          what = "buy at the sell price";
        end
        3: begin
          older = stp_order(a, SIDE_SELL, PRICE);
          younger = stp_order(b, SIDE_BUY, PRICE - 1);
          crosses = 0;
          what = "buy one tick below the sell";
        end
        4: begin
          older = stp_order(a, SIDE_SHORT, PRICE);
          younger = stp_order(b, SIDE_BUY, PRICE + 1);
          crosses = 1;
          what = "buy above a sell short";
        end
        5: begin
          older = stp_order(a, SIDE_BUY, PRICE);
          younger = stp_order(b, SIDE_SHORT, PRICE - 1);
          crosses = 1;
          what = "sell short below the buy";
        end
        6: begin
          older = stp_order(a, SIDE_BUY, PRICE);
          younger = stp_order(b, SIDE_SELL, PRICE, 100, 2);
          crosses = 0;
          what = "sell of another account";
        end
        7: begin
          older = stp_order(a, SIDE_BUY, PRICE);
          younger = stp_order(b, SIDE_SELL, PRICE, 100, 1, 1);
          crosses = 0;
          what = "sell of another symbol";
        end
        8: begin
          resting = stp_order(b, SIDE_BUY, PRICE - 100);
          older = stp_order(a, SIDE_SELL, PRICE);
          younger = follow_up(resting, MSG_REPLACE, 100, PRICE);
          crosses = 1;
          what = "buy replaced onto the sell price";
        end
        default: begin
          resting = stp_order(a, SIDE_SELL, PRICE + 100);
          older = follow_up(resting, MSG_REPLACE, 100, PRICE);
          younger = stp_order(b, SIDE_BUY, PRICE);
          crosses = 1;
          what = "buy at the price of a pending replace";
        end
      endcase
    endfunction

    task scenario();
      set_stp(1, 1);
      set_stp(2, 1);
      env.wait_quiet(40);
      for (int unsigned gap = 0; gap <= MAX_DISTANCE; gap++) begin
        for (int unsigned variant = 0; variant < VARIANTS; variant++) begin
          pbr_tb_frame resting, older, younger, first, second;
          bit crosses;
          string what;
          longint distance;
          build(variant, resting, older, younger, crosses, what);
          if (resting != null) place(resting, 0, "resting order");

          // Both frames are queued in one cycle, so their last beats arrive
          // gap cycles apart on two ports
          older.idle_before   = 1;
          younger.idle_before = 1 + gap;
          send(older);
          send(younger);
          env.wait_quiet(24);

          // In one cycle the arbiter picks the order, so the later decision
          // is the one that is blocked
          first  = (older.seq < younger.seq) ? older : younger;
          second = (older.seq < younger.seq) ? younger : older;
          expect_stp(first, 0, $sformatf("%s, arrival gap %0d, first", what, gap));
          expect_stp(second, crosses, $sformatf("%s, arrival gap %0d, second", what, gap));
          distance = tap.distance(first.seq, second.seq);
          if (distance > 0) distances[distance]++;

          retire(resting);
          retire(older);
          retire(younger);
          env.wait_quiet(24);
        end
      end
      env.check_account(1);
      env.check_pair(1, key_of(0));
      begin
        string line = "stp_cross: issue distances seen:";
        foreach (distances[d]) line = {line, $sformatf(" %0d", d)};
        $display("%s", line);
      end
      if (N_PORTS > 1)
        for (longint d = 1; d <= longint'(MAX_DISTANCE); d++)
          if (!distances.exists(d))
            env.control_error($sformatf("stp_cross: no pair of decisions %0d cycles apart", d));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_enable: enable off, and the enable written around the 16-cycle rule
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_enable extends pbr_tb_test_stp_cross;
    localparam int unsigned ACCOUNT = 3;
    int unsigned late_checked[2];

    function new(pbr_tb_env env);
      super.new(env);
      name = "stp_enable";
      min_decisions = 100;
      min_expectations = 80;
    endfunction

    // STP enable in ACCOUNT_RISK word 3 bit 0, with the limits of the common setup
    function logic [511:0] risk_entry(bit enable);
      logic [511:0] data = '0;
      data[0+:96]   = 96'(wide_t'(1) << 80);
      data[96]      = enable;
      data[128+:64] = 64'd1 << 40;
      data[192+:64] = 64'd1 << 40;
      return data;
    endfunction

    task scenario();
      pbr_tb_frame resting;
      int unsigned offsets[int];

      // Every cross passes with the enable off
      for (int unsigned variant = 0; variant < VARIANTS; variant++) begin
        pbr_tb_frame rest, older, younger;
        bit crosses;
        string what;
        build(variant, rest, older, younger, crosses, what);
        if (rest != null) place(rest, 0, "resting order");
        place(older, 0, {what, ", enable off, older"});
        place(younger, 0, {what, ", enable off, younger"});
        retire(rest);
        retire(older);
        retire(younger);
        env.wait_quiet(24);
      end

      // A resting sell, and a crossing buy at each offset from the enable write
      resting = stp_order(resting_port, SIDE_SELL, PRICE, 100, ACCOUNT);
      place(resting, 0, "resting sell");
      for (int unsigned k = 0; k < 80; k++) begin
        bit enable = (k % 2 == 0);
        int unsigned delay = k / 2;
        logic [511:0] data = risk_entry(enable);
        pbr_tb_frame frame = stp_order(incoming_port, SIDE_BUY, PRICE, 10, ACCOUNT);
        int offset;
        frame.idle_before = 1;
        env.write_shadow(data);

        // Band rejects of another account keep the other ports busy
        for (int unsigned p = 2; p < N_PORTS; p++) begin
          env.ports[p].back_to_back = 1;
          repeat (6) send(stp_order(p, SIDE_BUY, 2 * PRICE, 10, 4));
        end
        fork
          begin
            pbr_tb_change change = new();
            change.table_id = TABLE_ACCOUNT_RISK;
            change.index = ACCOUNT;
            change.data = data;
            change.expect_audit = AUDIT_EN;
            change.audit_kind = AUD_LIMIT_WRITE;
            change.audit_sub_kind = 8'(TABLE_ACCOUNT_RISK);
            change.issue_cycle = env.sys.cycle;
            env.snapshot_shadow(change);
            env.model.add_change(change);
            env.write(REG_COMMIT, {24'(ACCOUNT), 4'h0, 4'(TABLE_ACCOUNT_RISK)});
            change.response_cycle = env.axil.last_resp_cycle;
          end
          begin
            env.cycles(delay);
            send(frame);
          end
        join
        env.wait_quiet(30);
        offset = int'(frame.first_cycle - env.axil.last_resp_cycle);
        offsets[offset]++;

        // Sixteen cycles after the response the new value governs. Earlier
        // orders may see either value, which the model settles.
        if (offset >= 16) begin
          expect_stp(frame, enable, $sformatf("buy %0d cycles after the enable write of %0d",
                                              offset, enable));
          late_checked[enable]++;
        end else begin
          expect_stp_at_least(frame, 0, $sformatf("buy %0d cycles after the enable write", offset));
        end
        retire(frame);
        env.wait_quiet(24);
      end
      retire(resting);
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(24);
      begin
        string line = "stp_enable: first-beat offsets from the write response:";
        foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
        $display("%s", line);
      end
      for (int o = 14; o <= 18; o++)
        if (!offsets.exists(o))
          env.control_error($sformatf("stp_enable: no order at offset %0d from the write", o));
      if (late_checked[0] == 0 || late_checked[1] == 0)
        env.control_error("stp_enable: both enable values must govern a late order");
      env.check_account(ACCOUNT);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_lifecycle: each way a version ends
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_lifecycle extends pbr_tb_stp_test;
    function new(pbr_tb_env env);
      super.new(env, "stp_lifecycle");
      min_decisions = 45;
      min_expectations = 45;
    endfunction

    task scenario();
      pbr_tb_frame base, change, cancel;
      set_stp(1, 1);
      env.wait_quiet(40);

      // Replace ack: the old version ends, the new one stays
      base = stp_order(resting_port, SIDE_BUY, PRICE);
      place(base, 0, "buy");
      change = follow_up(base, MSG_REPLACE, 100, PRICE - 100);
      place(change, 0, "replace down");
      probe(SIDE_SELL, PRICE, 1, "sell at the current price of a pending replace");
      probe(SIDE_SELL, PRICE - 100, 1, "sell at the pending price");
      report(REPORT_ACK_REPLACE, base);
      probe(SIDE_SELL, PRICE, 0, "sell at the old price after the replace ack");
      probe(SIDE_SELL, PRICE - 100, 1, "sell at the new price after the replace ack");
      retire(base);

      // Replace reject: the pending version ends
      base = stp_order(resting_port, SIDE_BUY, PRICE - 100);
      place(base, 0, "buy");
      change = follow_up(base, MSG_REPLACE, 100, PRICE);
      place(change, 0, "replace up");
      probe(SIDE_SELL, PRICE, 1, "sell at the pending price");
      report(REPORT_REJECT_REPLACE, base);
      probe(SIDE_SELL, PRICE, 0, "sell at the rejected price");
      probe(SIDE_SELL, PRICE - 100, 1, "sell at the kept price");
      retire(base);

      // Exchange reject
      base = stp_order(resting_port, SIDE_BUY, PRICE);
      place(base, 0, "buy");
      probe(SIDE_SELL, PRICE, 1, "sell against an unacknowledged buy");
      report(REPORT_REJECT_NEW, base);
      probe(SIDE_SELL, PRICE, 0, "sell after the exchange reject");

      // Cancel pending still blocks until the confirm
      base = stp_order(resting_port, SIDE_BUY, PRICE);
      place(base, 0, "buy");
      cancel = follow_up(base, MSG_CANCEL, 0, 0);
      place(cancel, 0, "cancel");
      probe(SIDE_SELL, PRICE, 1, "sell against a cancel-pending buy");
      report(REPORT_REJECT_CANCEL, base);
      probe(SIDE_SELL, PRICE, 1, "sell after the cancel reject");
      cancel = follow_up(base, MSG_CANCEL, 0, 0);
      place(cancel, 0, "second cancel");
      report(REPORT_CANCEL_CONFIRM, base);
      probe(SIDE_SELL, PRICE, 0, "sell after the cancel confirm");

      // Partial fill keeps the order, the closing fill removes it
      base = stp_order(resting_port, SIDE_BUY, PRICE);
      place(base, 0, "buy");
      report(REPORT_FILL, base, 40);
      probe(SIDE_SELL, PRICE, 1, "sell after a partial fill");
      report(REPORT_FILL, base, 60);
      probe(SIDE_SELL, PRICE, 0, "sell after the closing fill");

      // Overfill
      base = stp_order(resting_port, SIDE_SELL, PRICE);
      place(base, 0, "sell");
      probe(SIDE_BUY, PRICE, 1, "buy against a sell");
      report(REPORT_FILL, base, 150);
      probe(SIDE_BUY, PRICE, 0, "buy after the overfill");

      // Sell short as the resting side
      base = stp_order(resting_port, SIDE_SHORT, PRICE);
      place(base, 0, "sell short");
      probe(SIDE_BUY, PRICE, 1, "buy at the sell short price");
      probe(SIDE_BUY, PRICE - 1, 0, "buy one tick below the sell short");
      report(REPORT_CANCEL_CONFIRM, base);
      probe(SIDE_BUY, PRICE, 0, "buy after the sell short is confirmed cancelled");

      // Both versions end with the order: closing fill, overfill, exchange
      // reject and cancel confirm while a replace is pending
      for (int unsigned way = 0; way < 4; way++) begin
        string ending;
        base = stp_order(resting_port, SIDE_BUY, PRICE);
        place(base, 0, "buy");
        change = follow_up(base, MSG_REPLACE, (way == 0) ? 200 : 100, PRICE + 100);
        place(change, 0, "replace up");
        probe(SIDE_SELL, PRICE + 100, 1, "sell at the pending price");
        case (way)
          0: begin
            ending = "closing fill";
            report(REPORT_FILL, base, 100);
          end
          1: begin
            ending = "overfill";
            report(REPORT_FILL, base, 150);
          end
          2: begin
            ending = "exchange reject";
            report(REPORT_REJECT_NEW, base);
          end
          default: begin
            ending = "cancel confirm";
            cancel = follow_up(base, MSG_CANCEL, 0, 0);
            place(cancel, 0, "cancel with a replace pending");
            report(REPORT_CANCEL_CONFIRM, base);
          end
        endcase
        probe(SIDE_SELL, PRICE + 100, 0, {"sell at the pending price after the ", ending});
        probe(SIDE_SELL, PRICE, 0, {"sell at the current price after the ", ending});
      end

      // The fills left a position, which a load brings back to zero
      env.wait_quiet(24);
      env.check_account(1);
      env.load_position(1, key_of(0), 0, 1);
      expect_pair_free(1, key_of(0), "every order ended");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_release: a fill racing a shrinking replace, then its ack or reject
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_release extends pbr_tb_stp_test;
    localparam longint NEW_PRICE = REFERENCE_PRICE + 5000;

    function new(pbr_tb_env env);
      super.new(env, "stp_release");
      min_decisions = 90;
      min_reports = 60;
      min_expectations = 100;
    endfunction

    task scenario();
      set_stp(1, 1);
      env.wait_quiet(40);
      for (int k = 0; k < 18; k++) begin
        int offset = k % 9 - 4;
        bit ack = (k < 9);
        pbr_tb_frame base = stp_order(resting_port, SIDE_BUY, PRICE);
        pbr_tb_frame change = follow_up(base, MSG_REPLACE, 50, NEW_PRICE);
        pbr_tb_frame closing;
        place(base, 0, "buy of 100");

        // The replace to 50 and a fill of 60 meet in the pipeline
        fork
          begin
            if (offset < 0) env.cycles(-offset);
            send(change);
          end
          begin
            env.cycles(7 + ((offset > 0) ? offset : 0));
            env.send_report(REPORT_FILL, base.port, base.client_order_id(), 60);
          end
        join
        env.wait_quiet(30);
        expect_stp(change, 0, $sformatf("shrinking replace, fill offset %0d", offset));

        if (ack) begin
          // The ack leaves nothing open, so both versions end
          report(REPORT_ACK_REPLACE, base);
          probe(SIDE_SELL, PRICE, 0, "sell at the old price after the ack");
          probe(SIDE_SELL, NEW_PRICE, 0, "sell at the new price after the ack");
        end else begin
          // The reject ends the pending version, the old one has 40 open
          report(REPORT_REJECT_REPLACE, base);
          probe(SIDE_SELL, NEW_PRICE, 0, "sell at the rejected price");
          probe(SIDE_SELL, PRICE, 1, "sell at the kept price");
          report(REPORT_FILL, base, 40);
          probe(SIDE_SELL, PRICE, 0, "sell at the old price after the closing fill");
        end

        // A sell filled in full brings the position back to zero
        closing = stp_order(incoming_port, SIDE_SELL, PRICE, ack ? 60 : 100);
        place(closing, 0, "closing sell");
        report(REPORT_FILL, closing, ack ? 60 : 100);
        expect_pair_free(1, key_of(0), $sformatf("position back to zero, fill offset %0d", offset));
      end
      env.check_account(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_reuse: a freed pair slot taken by another pair inside the window
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_reuse extends pbr_tb_stp_test;
    localparam int unsigned OTHER_INDEX = 40;
    logic [63:0] other_key;
    int unsigned distances[longint];

    function new(pbr_tb_env env);
      super.new(env, "stp_reuse");
      min_decisions = 100;
      min_expectations = 100;
    endfunction

    // A key of account 1 whose bank 0 bucket is that of symbol 0
    function logic [63:0] colliding_key();
      logic [PAIR_BKT_W-1:0] bucket = hash_pair(1'b0, ACCOUNT_W'(1), key_of(0));
      for (int unsigned n = 0; n < 64 * PAIR_BUCKETS; n++) begin
        logic [63:0] key = {"T", 56'(n)};
        if (hash_pair(1'b0, ACCOUNT_W'(1), key) == bucket) return key;
      end
      $fatal(1, "stp_reuse: no key shares the bucket of symbol 0");
    endfunction

    task scenario();
      pbr_tb_report freeing;
      other_key = colliding_key();
      $display("stp_reuse: key %016h shares bank 0 bucket %0d", other_key,
               hash_pair(1'b0, ACCOUNT_W'(1), key_of(0)));
      env.insert_symbol(other_key, OTHER_INDEX);
      env.send_reference(OTHER_INDEX, REFERENCE_BPS, REFERENCE_PRICE);
      env.send_quote(OTHER_INDEX, 0, 0);
      set_stp(1, 1);
      env.wait_quiet(40);

      for (int unsigned k = 0; k < 40; k++) begin
        int offset = int'(k % 20) - 12;
        bit buy_first = (k < 20);
        logic [7:0] first_side = buy_first ? SIDE_BUY : SIDE_SELL;
        logic [7:0] other_side = buy_first ? SIDE_SELL : SIDE_BUY;
        pbr_tb_frame base = stp_order(resting_port, first_side, PRICE);
        pbr_tb_frame taker = stp_order(incoming_port, other_side, PRICE, 10, 1, OTHER_INDEX);
        pbr_tb_frame again;
        longint distance;
        taker.beats[1] = other_key;
        place(base, 0, "order that allocates the slot");

        // The confirm frees the slot, and the other pair allocates it. A
        // report issues a few cycles sooner than an order sent with it, so
        // the order is sent first at negative offsets.
        taker.idle_before = 1 + ((offset > 0) ? offset : 0);
        send(taker);
        if (offset < 0) env.cycles(-offset);
        env.send_report(REPORT_CANCEL_CONFIRM, base.port, base.client_order_id());
        freeing = env.report_driver.reports[$];
        env.wait_quiet(30);
        live.delete(pbr_tb_model::order_key(base.port, base.client_order_id()));
        expect_stp(taker, 0, $sformatf("opposite order of the other pair, offset %0d", offset));
        distance = (freeing.seq >= 0) ? tap.distance(freeing.seq, taker.seq) : -1;
        if (distance > 0) distances[distance]++;

        // No level of the freed pair was written into the new one
        retire(taker);
        env.wait_quiet(24);
        again = stp_order(incoming_port, other_side, PRICE, 10, 1, OTHER_INDEX);
        again.beats[1] = other_key;
        place(again, 0, "second order of the other pair");
        retire(again);
        env.wait_quiet(24);
        expect_pair_free(1, other_key, "other pair after its orders ended");
        expect_pair_free(1, key_of(0), "first pair after its order ended");
      end
      begin
        string line = "stp_reuse: issue distances from the freeing report:";
        foreach (distances[d]) line = {line, $sformatf(" %0d", d)};
        $display("%s", line);
      end

      // Without audit records the report's issue cycle is not seen
      if (AUDIT_EN && PAIR_LIMIT_EN)
        for (longint d = 1; d <= 4; d++)
          if (!distances.exists(d))
            env.control_error($sformatf("stp_reuse: no allocation %0d cycles after the free", d));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_burst: orders of one pair from every port within a few cycles
  // ---------------------------------------------------------------------------
  // Two prices a side keep the levels exact at every build, so each decision
  // follows from the ones before it in sequence order.
  class pbr_tb_test_stp_burst extends pbr_tb_stp_test;
    localparam int unsigned ROUNDS = 60;
    localparam int unsigned ORDERS = (N_PORTS < 4) ? 4 : N_PORTS;

    function new(pbr_tb_env env);
      super.new(env, "stp_burst");
      min_decisions = ROUNDS * ORDERS;
      min_expectations = ROUNDS * ORDERS;
    endfunction

    task scenario();
      set_stp(1, 1);
      env.wait_quiet(40);
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        pbr_tb_frame frames[$];
        longint buys[$];
        longint sells[$];
        for (int unsigned n = 0; n < ORDERS; n++) begin
          logic [7:0] side = ($urandom_range(1) == 0) ? SIDE_BUY : SIDE_SELL;
          pbr_tb_frame frame;
          if (side == SIDE_SELL && $urandom_range(3) == 0) side = SIDE_SHORT;
          frame = stp_order(n % N_PORTS, side, PRICE + longint'($urandom_range(1)), 10);
          frame.idle_before = 1 + $urandom_range((round % 3 == 0) ? 0 : 3);
          send(frame);
          frames.push_back(frame);
        end
        env.wait_quiet(24);

        // Replayed in sequence order against the orders approved before each
        frames.sort() with (item.seq);
        foreach (frames[i]) begin
          bit buy = frames[i].side() == SIDE_BUY;
          longint price = longint'(frames[i].price());
          bit crosses = 0;
          if (buy) begin
            foreach (sells[k]) if (sells[k] <= price) crosses = 1;
          end else begin
            foreach (buys[k]) if (buys[k] >= price) crosses = 1;
          end
          expect_stp(frames[i], crosses, $sformatf("round %0d, order %0d of the burst", round, i));
          if (!crosses || !STP_EN) begin
            if (buy) buys.push_back(price);
            else sells.push_back(price);
          end
        end
        foreach (frames[i]) retire(frames[i]);
        env.wait_quiet(24);
      end
      env.check_account(1);
      expect_pair_free(1, key_of(0), "every burst ended");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_load: every port back to back on few prices, with reports
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_load extends pbr_tb_stp_test;
    int unsigned window = 20_000;
    pbr_tb_frame by_port[N_PORTS][$];

    function new(pbr_tb_env env);
      super.new(env, "stp_load");
      void'($value$plusargs("WINDOW=%d", window));
      min_decisions = window / 16;
      min_reports = window / 8;
      min_expectations = 0;
    endfunction

    function pbr_tb_frame next_frame(int unsigned port);
      int unsigned accounts[4] = '{1, 1, 2, 3};
      logic [7:0] side = 8'($urandom_range(2));
      longint price = PRICE + longint'($urandom_range(3)) - 2;
      int unsigned symbol = ($urandom_range(7) == 0) ? 1 : 0;
      if (by_port[port].size() > 0 && $urandom_range(4) == 0) begin
        pbr_tb_frame original = by_port[port][$urandom_range(by_port[port].size() - 1)];
        return follow_up(original, MSG_REPLACE, 10 * longint'($urandom_range(3, 1)), price);
      end
      return stp_order(port, side, price, 10, accounts[$urandom_range(3)], symbol);
    endfunction

    // Ends or fills a random order sent earlier, approved or not
    function void random_report();
      int unsigned port = $urandom_range(N_PORTS - 1);
      int unsigned index;
      pbr_tb_frame frame;
      if (by_port[port].size() == 0) return;
      index = $urandom_range(by_port[port].size() - 1);
      frame = by_port[port][index];
      case ($urandom_range(5))
        0, 1: begin
          env.send_report(REPORT_CANCEL_CONFIRM, port, frame.client_order_id());
          by_port[port].delete(index);
        end
        2: env.send_report(REPORT_FILL, port, frame.client_order_id(), 32'($urandom_range(30, 1)));
        3: env.send_report(REPORT_ACK_REPLACE, port, frame.client_order_id());
        4: env.send_report(REPORT_REJECT_REPLACE, port, frame.client_order_id());
        default: env.send_report(REPORT_REJECT_NEW, port, frame.client_order_id());
      endcase
    endfunction

    task scenario();
      longint start;
      set_stp(1, 1);
      set_stp(2, 1);
      env.wait_quiet(40);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      start = env.sys.cycle;
      while (env.sys.cycle < start + longint'(window)) begin
        foreach (env.ports[p]) begin
          if (env.ports[p].queue.size() < 2) begin
            pbr_tb_frame frame = next_frame(p);
            send(frame);
            if (frame.message_type() == MSG_NEW) by_port[p].push_back(frame);
          end
        end
        if ($urandom_range(2) == 0) random_report();
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(64);
      for (int unsigned a = 1; a <= 3; a++) begin
        env.check_account(a);
        env.check_pair(a, key_of(0));
      end
      $display("stp_load: %0d SELF_TRADE rejects in %0d cycles", tap.self_trades, window);
      if (STP_EN && tap.self_trades == 0) env.control_error("stp_load: SELF_TRADE never failed");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_report_race: a report that ends a version racing a crossing order
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_report_race extends pbr_tb_stp_test;
    localparam int unsigned ENDINGS = 4;
    int unsigned distances[longint];
    int unsigned before_report;

    function new(pbr_tb_env env);
      super.new(env, "stp_report_race");
      min_decisions = 150;
      min_reports = 60;
      min_expectations = 150;
    endfunction

    task scenario();
      set_stp(1, 1);
      env.wait_quiet(40);
      for (int unsigned ending = 0; ending < ENDINGS; ending++) begin
        for (int offset = -10; offset <= 6; offset++) begin
          pbr_tb_frame base, change, taker;
          pbr_tb_report ending_report;
          longint distance;
          bit after;
          string what;

          // A version at the crossing price, and the report that ends it
          case (ending)
            0: begin
              base = stp_order(resting_port, SIDE_BUY, PRICE);
              place(base, 0, "buy");
              what = "cancel confirm";
            end
            1: begin
              base = stp_order(resting_port, SIDE_BUY, PRICE);
              place(base, 0, "buy");
              what = "closing fill";
            end
            2: begin
              base = stp_order(resting_port, SIDE_BUY, PRICE);
              place(base, 0, "buy");
              change = follow_up(base, MSG_REPLACE, 100, PRICE - 100);
              place(change, 0, "replace down");
              what = "replace ack of the old version";
            end
            default: begin
              base = stp_order(resting_port, SIDE_BUY, PRICE - 100);
              place(base, 0, "buy");
              change = follow_up(base, MSG_REPLACE, 100, PRICE);
              place(change, 0, "replace up");
              what = "replace reject of the pending version";
            end
          endcase

          // A report issues a few cycles sooner than an order sent with it,
          // so the order is sent first at negative offsets
          taker = stp_order(incoming_port, SIDE_SELL, PRICE, 10);
          taker.idle_before = 1 + ((offset > 0) ? offset : 0);
          send(taker);
          if (offset < 0) env.cycles(-offset);
          case (ending)
            0: env.send_report(REPORT_CANCEL_CONFIRM, base.port, base.client_order_id());
            1: env.send_report(REPORT_FILL, base.port, base.client_order_id(), 100);
            2: env.send_report(REPORT_ACK_REPLACE, base.port, base.client_order_id());
            default: env.send_report(REPORT_REJECT_REPLACE, base.port, base.client_order_id());
          endcase
          ending_report = env.report_driver.reports[$];
          env.wait_quiet(30);

          // Blocked when decided ahead of the report, free after it
          after = ending_report.seq >= 0 && taker.seq > ending_report.seq;
          if (!after) before_report++;
          expect_stp(taker, !after, $sformatf("sell against the %s, offset %0d", what, offset));
          distance = (ending_report.seq >= 0) ? tap.distance(ending_report.seq, taker.seq) : -1;
          if (distance > 0) distances[distance]++;

          retire(taker);
          if (ending >= 2) retire(base);
          env.wait_quiet(24);
        end
      end
      begin
        string line = "stp_report_race: issue distances from the report:";
        foreach (distances[d]) line = {line, $sformatf(" %0d", d)};
        $display("%s, %0d orders decided ahead of it", line, before_report);
      end
      env.check_account(1);
      env.load_position(1, key_of(0), 0, 1);
      expect_pair_free(1, key_of(0), "every order ended");
      if (before_report == 0) env.control_error("stp_report_race: no order decided ahead of a report");
      if (AUDIT_EN)
        for (longint d = 1; d <= 4; d++)
          if (!distances.exists(d))
            env.control_error($sformatf("stp_report_race: no order %0d cycles after the report", d));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_skip: SELF_TRADE beside other failed checks, and where it is skipped
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_skip extends pbr_tb_stp_test;
    localparam int unsigned TIGHT_ACCOUNT = 5;

    function new(pbr_tb_env env);
      super.new(env, "stp_skip");
      min_decisions = 12;
      min_expectations = 12;
    endfunction

    // The bitmap must be exactly the other failed checks, with SELF_TRADE
    // added where the build has STP and the message is blocked
    function void expect_bits(pbr_tb_frame frame, logic [31:0] others, bit blocked, string what);
      logic [31:0] expected = others | ((blocked && STP_EN) ? (32'h1 << CHK_SELF_TRADE) : 32'h0);
      logic [31:0] seen = bitmap(frame);
      expectations++;
      if (seen !== expected)
        env.control_error($sformatf("%s: %s: bitmap %08h, expected %08h (%s)", name, what, seen,
                                    expected, frame.describe()));
    endfunction

    task scenario();
      pbr_tb_frame resting, other, frame, cancel;
      logic [31:0] bit_of[string];
      bit_of["duplicate"] = 32'h1 << CHK_DUPLICATE_ID;
      bit_of["unknown"]   = 32'h1 << CHK_UNKNOWN_ID;
      bit_of["mismatch"]  = 32'h1 << CHK_MISMATCH;
      bit_of["pending"]   = 32'h1 << CHK_PENDING;
      bit_of["band"]      = 32'h1 << CHK_ABOVE_BAND;
      bit_of["credit"]    = 32'h1 << CHK_CREDIT;
      set_stp(1, 1);
      env.set_account_risk(TIGHT_ACCOUNT, 15 * REFERENCE_PRICE, 64'd1 << 40, 64'd1 << 40, 1);
      env.wait_quiet(40);

      // A resting sell, and a buy below it on the other port
      resting = stp_order(resting_port, SIDE_SELL, PRICE);
      place(resting, 0, "resting sell");
      other = stp_order(incoming_port, SIDE_BUY, PRICE - 100);
      place(other, 0, "buy below the sell");

      // A new order is tested whatever else fails
      frame = order(incoming_port, incoming_port % N_SESSIONS, 1, 0, SIDE_BUY, 10, PRICE,
                    other.client_order_id());
      send_wait(frame);
      expect_bits(frame, bit_of["duplicate"], 1, "crossing buy with a duplicate ID");
      frame = stp_order(incoming_port, SIDE_BUY, PRICE + 60_000, 10);
      send_wait(frame);
      expect_bits(frame, bit_of["band"], 1, "crossing buy above the band");
      frame = stp_order(incoming_port, SIDE_BUY, PRICE + 60_000, 10, 1, 1);
      send_wait(frame);
      expect_bits(frame, bit_of["band"], 0, "buy of another symbol above the band");

      // A replace is tested at its new price unless the book checks fail
      frame = follow_up(other, MSG_REPLACE, 100, PRICE);
      send_wait(frame);
      expect_bits(frame, 0, 1, "replace onto the sell price");
      frame = follow_up(other, MSG_REPLACE, 100, PRICE);
      frame.beats[1] = key_of(1);
      send_wait(frame);

      // Without STP the replace before was approved and is still pending
      expect_bits(frame, bit_of["mismatch"] | (STP_EN ? 32'h0 : bit_of["pending"]), 0,
                  "crossing replace with another symbol key");
      frame = order(incoming_port, incoming_port % N_SESSIONS, 1, 0, SIDE_BUY, 10, PRICE,
                    32'hFFFF_0001, MSG_REPLACE);
      send_wait(frame);
      expect_bits(frame, bit_of["unknown"], 0, "crossing replace of an unknown order");
      cancel = follow_up(other, MSG_CANCEL, 0, 0);
      place(cancel, 0, "cancel of the buy");
      frame = follow_up(other, MSG_REPLACE, 100, PRICE);
      send_wait(frame);
      expect_bits(frame, bit_of["pending"], 0, "crossing replace of a cancel-pending order");
      frame = follow_up(other, MSG_CANCEL, 0, 0);
      send_wait(frame);
      expect_bits(frame, 0, 0, "second cancel, never tested");

      // CREDIT and SELF_TRADE together
      frame = stp_order(resting_port, SIDE_SELL, PRICE, 10, TIGHT_ACCOUNT);
      place(frame, 0, "resting sell of the tight account");
      frame = stp_order(incoming_port, SIDE_BUY, PRICE, 10, TIGHT_ACCOUNT);
      send_wait(frame);
      expect_bits(frame, bit_of["credit"], 1, "crossing buy past the credit limit");
      frame = stp_order(incoming_port, SIDE_BUY, PRICE - 100, 5, TIGHT_ACCOUNT);
      send_wait(frame);
      expect_bits(frame, 0, 0, "buy below the sell within the credit limit");
      env.wait_quiet(24);
      env.check_account(1);
      env.check_account(TIGHT_ACCOUNT);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_reset: levels of live orders are gone after a reset in mid-traffic
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_reset extends pbr_tb_stp_test;
    function new(pbr_tb_env env);
      super.new(env, "stp_reset");
      min_decisions = 8;
      min_expectations = 8;
    endfunction

    task scenario();
      for (int unsigned round = 0; round < 4; round++) begin
        pbr_tb_frame buy;
        set_stp(1, 1);
        env.wait_quiet(40);
        buy = stp_order(resting_port, SIDE_BUY, PRICE);
        place(buy, 0, "buy before the reset");
        probe(SIDE_SELL, PRICE, 1, "sell before the reset");

        // Crossing sells in flight on every port when reset is asserted
        foreach (env.ports[p]) begin
          env.ports[p].back_to_back = 1;
          repeat (3) send(stp_order(p, SIDE_SELL, PRICE, 10));
        end
        env.cycles(8 + 5 * round);
        setup();
        foreach (env.ports[p]) env.ports[p].back_to_back = 0;
        live.delete();

        // The book and the levels were swept, so nothing crosses
        set_stp(1, 1);
        env.wait_quiet(40);
        probe(SIDE_SELL, PRICE, 0, $sformatf("sell after reset %0d", round));
        probe(SIDE_SELL, PRICE - 100, 0, $sformatf("lower sell after reset %0d", round));
        env.check_pair(1, key_of(0));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_ladder: STP_LEVELS + 2 prices per side
  // ---------------------------------------------------------------------------
  // Live versions are counted by the test itself. While a side has never held
  // more than STP_LEVELS prices since it was last empty the check is exact.
  class pbr_tb_stp_side;
    int unsigned versions[longint];
    bit          exact = 1;

    function void add(longint price);
      if (!versions.exists(price)) versions[price] = 0;
      versions[price]++;
      if (versions.size() > STP_LEVELS) exact = 0;
    endfunction

    function void remove(longint price);
      if (!versions.exists(price)) return;
      if (--versions[price] == 0) versions.delete(price);
      if (versions.size() == 0) exact = 1;
    endfunction

    // A buy at P is crossed by a sell at or below P, a sell by a buy at or above
    function bit crossed_by(bit incoming_buy, longint price);
      foreach (versions[level])
        if (incoming_buy ? (level <= price) : (level >= price)) return 1;
      return 0;
    endfunction
  endclass

  class pbr_tb_test_stp_ladder extends pbr_tb_stp_test;
    pbr_tb_stp_side buys;
    pbr_tb_stp_side sells;
    int unsigned    rungs;
    int unsigned    exact_passes;
    longint         pending_price[longint];

    function new(pbr_tb_env env);
      super.new(env, "stp_ladder");
      buys  = new();
      sells = new();
      rungs = ((STP_LEVELS > 2) ? STP_LEVELS : 2) + 2;
      min_decisions = 8 * rungs;
      min_expectations = 8 * rungs;
    endfunction

    function pbr_tb_stp_side side_of(logic [7:0] side);
      return (side == SIDE_BUY) ? buys : sells;
    endfunction

    // A probe from the incoming port against the other side's live versions
    task stp_probe(logic [7:0] side, longint price, string what);
      pbr_tb_stp_side other = (side == SIDE_BUY) ? sells : buys;
      pbr_tb_frame frame = stp_order(incoming_port, side, price, 10);
      bit crosses = other.crossed_by(side == SIDE_BUY, price);
      send_wait(frame);
      if (other.exact) begin
        expect_stp(frame, crosses, {what, ", exact"});
        if (!crosses) exact_passes++;
      end else expect_stp_at_least(frame, crosses, {what, ", merged"});
      retire(frame);
      env.wait_quiet(24);
    endtask

    // Resting orders of account 1 at rung prices
    task rest(logic [7:0] side, longint price, ref pbr_tb_frame ladder[$]);
      pbr_tb_frame frame = stp_order(resting_port, side, price, 10);
      pbr_tb_stp_side own = side_of(side);
      pbr_tb_stp_side other = (side == SIDE_BUY) ? sells : buys;
      bit crosses = other.crossed_by(side == SIDE_BUY, price);
      send_wait(frame);
      if (other.exact || crosses) expect_stp(frame, crosses, "ladder order");
      else expect_stp_at_least(frame, 0, "ladder order");
      if (approved(frame)) begin
        own.add(price);
        ladder.push_back(frame);
      end
    endtask

    task re_quote(pbr_tb_frame frame, longint price);
      pbr_tb_frame change = follow_up(frame, MSG_REPLACE, 10, price);
      pbr_tb_stp_side own = side_of(frame.side());
      pbr_tb_stp_side other = (frame.side() == SIDE_BUY) ? sells : buys;
      bit crosses = other.crossed_by(frame.side() == SIDE_BUY, price);
      send_wait(change);
      if (other.exact || crosses) expect_stp(change, crosses, "re-quote");
      else expect_stp_at_least(change, 0, "re-quote");
      if (approved(change)) begin
        own.add(price);
        pending_price[pbr_tb_model::order_key(frame.port, frame.client_order_id())] = price;
      end
    endtask

    task end_all(ref pbr_tb_frame ladder[$]);
      foreach (ladder[i]) begin
        longint key = pbr_tb_model::order_key(ladder[i].port, ladder[i].client_order_id());
        pbr_tb_stp_side own = side_of(ladder[i].side());
        own.remove(longint'(ladder[i].price()));
        if (pending_price.exists(key)) own.remove(pending_price[key]);
        pending_price.delete(key);
        retire(ladder[i]);
        env.wait_quiet(24);
      end
      ladder.delete();
    endtask

    // Every ladder decision with the enable off must be an approval
    task ladder_off();
      pbr_tb_frame frames[$];
      for (int unsigned r = 1; r <= rungs; r++) begin
        pbr_tb_frame frame = stp_order(resting_port, SIDE_BUY, PRICE - 100 * r, 10, 3);
        place(frame, 0, "buy rung, enable off");
        frames.push_back(frame);
      end
      for (int unsigned r = 1; r <= rungs; r++) begin
        pbr_tb_frame frame = stp_order(resting_port, SIDE_SELL, PRICE + 100 * r, 10, 3);
        place(frame, 0, "sell rung, enable off");
        frames.push_back(frame);
      end
      foreach (frames[i]) begin
        longint step = (frames[i].side() == SIDE_BUY) ? -50 : 50;
        pbr_tb_frame change = follow_up(frames[i], MSG_REPLACE, 10, longint'(frames[i].price()) + step);
        place(change, 0, "re-quote before the ack, enable off");
      end
      for (int unsigned r = 0; r <= rungs; r++) begin
        pbr_tb_frame frame = stp_order(incoming_port, SIDE_SELL, PRICE - 100 * r, 10, 3);
        place(frame, 0, "crossing sell, enable off");
        frames.push_back(frame);
      end
      foreach (frames[i]) retire(frames[i]);
      env.wait_quiet(24);
    endtask

    // A ladder on one side, probed from the other. Direction is -1 for buys
    // below the reference and +1 for sells above it.
    task ladder_on(logic [7:0] side);
      pbr_tb_frame ladder[$];
      logic [7:0] opposite = (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
      longint direction = (side == SIDE_BUY) ? -1 : 1;
      string side_name = (side == SIDE_BUY) ? "buy" : "sell";

      // STP_LEVELS prices are exact: every gap passes, every rung blocks
      for (int unsigned r = 1; r <= rungs - 2; r++)
        rest(side, PRICE + direction * 200 * longint'(r), ladder);
      for (int unsigned r = 0; r <= rungs - 1; r++) begin
        stp_probe(opposite, PRICE + direction * (200 * longint'(r) - 100),
                  $sformatf("probe outside %s rung %0d", side_name, r));
        if (r >= 1)
          stp_probe(opposite, PRICE + direction * 200 * longint'(r),
                    $sformatf("probe at %s rung %0d", side_name, r));
      end

      // Two more prices merge levels, and crosses still block
      rest(side, PRICE + direction * 200 * (longint'(rungs) - 1), ladder);
      rest(side, PRICE + direction * 200 * longint'(rungs), ladder);
      for (int unsigned r = 0; r <= rungs + 1; r++) begin
        stp_probe(opposite, PRICE + direction * (200 * longint'(r) - 100),
                  $sformatf("probe outside %s rung %0d, merged", side_name, r));
        if (r >= 1)
          stp_probe(opposite, PRICE + direction * 200 * longint'(r),
                    $sformatf("probe at %s rung %0d, merged", side_name, r));
      end

      // A price more aggressive than every level moves the most aggressive
      // level to it
      rest(side, PRICE + direction * 100, ladder);
      stp_probe(opposite, PRICE + direction * 100, $sformatf("probe at the moved %s level", side_name));
      stp_probe(opposite, PRICE, $sformatf("probe beyond the moved %s level", side_name));

      // Re-quotes before their acks put two versions of each order on the side
      foreach (ladder[i]) re_quote(ladder[i], longint'(ladder[i].price()) + direction * 100);
      for (int unsigned r = 0; r <= 2 * rungs + 1; r++)
        stp_probe(opposite, PRICE + direction * (100 * longint'(r) - 50),
                  $sformatf("probe between %s versions %0d", side_name, r));
      end_all(ladder);

      // Empty again, so the check is exact
      stp_probe(opposite, PRICE + direction * 100, $sformatf("probe after every %s ended", side_name));
    endtask

    task scenario();
      set_stp(1, 1);
      env.wait_quiet(40);
      ladder_off();
      ladder_on(SIDE_BUY);
      ladder_on(SIDE_SELL);

      env.wait_quiet(24);
      env.check_account(1);
      expect_pair_free(1, key_of(0), "ladders ended");
      if (STP_EN && exact_passes == 0)
        env.control_error("stp_ladder: no probe passed while a side was exact");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_throughput: all ports on one pair, both sides, no cross
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_throughput extends pbr_tb_test_throughput;
    pbr_tb_stp_tap tap;

    function new(pbr_tb_env env);
      super.new(env);
      name = "stp_throughput";
      tap  = new(env);
    endfunction

    task body();
      longint start, count;
      real rate;
      longint unsigned sides[2];
      tap.start();
      env.set_account_risk(1, admitted * 10 * REFERENCE_PRICE, 64'd1 << 40, 64'd1 << 40, 1);
      env.wait_quiet(40);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      start = env.sys.cycle;
      env.scoreboard.window_start = start + 200;
      env.scoreboard.window_end = start + 200 + longint'(window);

      // Even ports buy below the reference and odd ports sell above it, two
      // prices a side, so the levels stay exact at every build
      while (env.sys.cycle < start + longint'(window) + 400) begin
        foreach (env.ports[p]) begin
          if (env.ports[p].queue.size() < 3) begin
            bit buy = (p % 2 == 0);
            longint step = 100 * (longint'(p) / 2 % 2 + 1);
            env.ports[p].send(order(p, p % N_SESSIONS, 1, 0, buy ? SIDE_BUY : SIDE_SELL, 10,
                                    buy ? REFERENCE_PRICE - step : REFERENCE_PRICE + step));
            sides[!buy]++;
          end
        end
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
      $display("stp_throughput: %0d responses in %0d cycles, %0.3f decisions per cycle on %0d ports, %0d buys and %0d sells",
               count, window, rate, N_PORTS, sides[0], sides[1]);
      if (N_PORTS >= 8 && rate < 0.95)
        env.control_error($sformatf("stp_throughput %0.3f below the 0.95 target", rate));
      if (N_PORTS > 1 && (sides[0] == 0 || sides[1] == 0))
        env.control_error("stp_throughput: one side carried no orders");
      if (tap.self_trades != 0)
        env.control_error($sformatf("stp_throughput: %0d SELF_TRADE rejects without a cross",
                                    tap.self_trades));
      live.delete();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // stp_latency: the latency test with STP on and SELF_TRADE rejects timed
  // ---------------------------------------------------------------------------
  class pbr_tb_test_stp_latency extends pbr_tb_test_latency;
    pbr_tb_stp_tap tap;

    function new(pbr_tb_env env);
      super.new(env);
      name = "stp_latency";
      tap  = new(env);
      min_decisions = 21;
    endfunction

    task body();
      int unsigned other = N_PORTS - 1;
      pbr_tb_frame resting, crossing;
      tap.start();
      env.set_account_risk(1, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40, 1);
      env.wait_quiet(40);
      env.scoreboard.measure_latency = 1;

      // A resting sell above the test's buys, and a buy that crosses it
      resting = order(other, other % N_SESSIONS, 1, 0, SIDE_SELL, 10, REFERENCE_PRICE + 100);
      send_wait(resting, 40);
      crossing = order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE + 100);
      send_wait(crossing, 40);
      send_wait(order(0, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE - 100), 40);
      if (!tap.fail_of.exists(crossing.seq) ||
          tap.fail_of[crossing.seq] !== (STP_EN ? (32'h1 << CHK_SELF_TRADE) : 32'h0))
        env.control_error("stp_latency: the crossing buy was not decided as expected");
      super.body();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection of the STP tests by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test stp_test(string name, pbr_tb_env env);
    pbr_tb_test_stp_cross test_stp_cross;
    pbr_tb_test_stp_enable test_stp_enable;
    pbr_tb_test_stp_lifecycle test_stp_lifecycle;
    pbr_tb_test_stp_release test_stp_release;
    pbr_tb_test_stp_reuse test_stp_reuse;
    pbr_tb_test_stp_reset test_stp_reset;
    pbr_tb_test_stp_load test_stp_load;
    pbr_tb_test_stp_skip test_stp_skip;
    pbr_tb_test_stp_burst test_stp_burst;
    pbr_tb_test_stp_report_race test_stp_report_race;
    pbr_tb_test_stp_ladder test_stp_ladder;
    pbr_tb_test_stp_throughput test_stp_throughput;
    pbr_tb_test_stp_latency test_stp_latency;
    case (name)
      "stp_cross": begin
        test_stp_cross = new(env);
        return test_stp_cross;
      end
      "stp_enable": begin
        test_stp_enable = new(env);
        return test_stp_enable;
      end
      "stp_lifecycle": begin
        test_stp_lifecycle = new(env);
        return test_stp_lifecycle;
      end
      "stp_release": begin
        test_stp_release = new(env);
        return test_stp_release;
      end
      "stp_reuse": begin
        test_stp_reuse = new(env);
        return test_stp_reuse;
      end
      "stp_report_race": begin
        test_stp_report_race = new(env);
        return test_stp_report_race;
      end
      "stp_burst": begin
        test_stp_burst = new(env);
        return test_stp_burst;
      end
      "stp_skip": begin
        test_stp_skip = new(env);
        return test_stp_skip;
      end
      "stp_load": begin
        test_stp_load = new(env);
        return test_stp_load;
      end
      "stp_reset": begin
        test_stp_reset = new(env);
        return test_stp_reset;
      end
      "stp_ladder": begin
        test_stp_ladder = new(env);
        return test_stp_ladder;
      end
      "stp_throughput": begin
        test_stp_throughput = new(env);
        return test_stp_throughput;
      end
      "stp_latency": begin
        test_stp_latency = new(env);
        return test_stp_latency;
      end
      default: return null;
    endcase
  endfunction
