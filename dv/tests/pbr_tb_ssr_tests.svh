// =============================================================================
// pbr_tb_ssr_tests.svh : short-sale price test tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Tap of short-sale parts, reference transfers and register writes
  // ---------------------------------------------------------------------------
  // Adds to the STP tap the failed short-sale parts of every decision record,
  // the cycle and time of day of the last quote accepted per index, the
  // reference stream's stalls after init, and the cycle of each COMMIT and
  // SYM_CMD write.
  class pbr_tb_ssr_tap extends pbr_tb_stp_tap;
    logic    [ 2:0] parts_of        [longint];
    longint         quote_cycle     [int unsigned];
    logic    [63:0] quote_tod       [int unsigned];
    longint         commit_cycle                   = -1;
    longint         symbol_cmd_cycle               = -1;
    longint unsigned records_accepted;
    longint unsigned ref_stalls;
    longint unsigned ref_stall_run;
    longint unsigned ref_stall_run_max;

    function new(pbr_tb_env env);
      super.new(env);
    endfunction

    function void start();
      bit first = !running;
      super.start();
      if (!first) return;
      fork
        watch_reference();
        watch_writes();
      join_none
      if (AUDIT_EN) begin
        fork
          watch_parts();
        join_none
      end
    endfunction

    // Sequence numbers start again at 0 after a reset
    function void clear();
      fail_of.delete();
      cycle_of.delete();
      tod_of.delete();
      parts_of.delete();
      quote_cycle.delete();
      quote_tod.delete();
    endfunction

    task watch_parts();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1 &&
            vif.data[7:0] == AUD_DECISION)
          parts_of[longint'(vif.data[63:32])] = vif.data[448+52+:3];
      end
    endtask

    task watch_reference();
      virtual pbr_tb_record_if vif = env.reference_driver.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n !== 1'b1 || vif.valid !== 1'b1) ref_stall_run = 0;
        else if (vif.ready === 1'b1) begin
          records_accepted++;
          ref_stall_run = 0;
          if (vif.data[REF_KIND_LSB+:REF_KIND_W] == REF_KIND_QUOTE &&
              vif.data[31:0] < N_SYMBOLS) begin
            quote_cycle[32'(vif.data[31:0])] = env.sys.cycle;
            quote_tod[32'(vif.data[31:0])]   = env.sys.tod;
          end
        end else if (env.sys.init_done === 1'b1) begin
          ref_stalls++;
          ref_stall_run++;
          if (ref_stall_run > ref_stall_run_max) ref_stall_run_max = ref_stall_run;
        end
      end
    endtask

    task watch_writes();
      virtual pbr_tb_axil_if vif = env.axil.vif;
      forever begin
        @(posedge vif.clk);
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
          if (vif.awaddr[15:2] == REG_COMMIT[15:2]) commit_cycle = env.sys.cycle;
          if (vif.awaddr[15:2] == REG_SYM_CMD[15:2]) symbol_cmd_cycle = env.sys.cycle;
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Base of the directed tests
  // ---------------------------------------------------------------------------
  // Each test states for its own messages the bitmap and, where the build has
  // audit, the failed short-sale parts. Expectations come from the rule of
  // the price test applied here, never from the model.
  class pbr_tb_ssr_test extends pbr_tb_test;
    pbr_tb_ssr_tap tap;
    int unsigned   expectations;
    int unsigned   parts_checked;
    int unsigned   min_expectations = 1;

    localparam longint BID = REFERENCE_PRICE;
    localparam logic [2:0] LOCATE = 3'(1 << SHORT_LOCATE);
    localparam logic [2:0] AT_BID = 3'(1 << SHORT_AT_BID);
    localparam logic [2:0] NO_BID = 3'(1 << SHORT_NO_BID);
    localparam logic [31:0] SHORT_BIT = 32'h1 << CHK_SHORT_SALE;
    localparam logic [31:0] NO_REF_BIT = 32'h1 << CHK_NO_REFERENCE;
    localparam logic [31:0] UNKNOWN_BIT = 32'h1 << CHK_UNKNOWN_SYMBOL;
    localparam longint MAX_PRICE = (PRICE_W == 64) ? 64'h7FFF_FFFF_FFFF_FFFF :
        ((longint'(1) << (PRICE_W - 1)) - 1);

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
      env.reference_driver.gap_percent = 0;
      scenario();
      env.wait_quiet(64);
      final_checks();
    endtask

    function void final_checks();
      $display("%s: %0d own expectations checked, %0d of them with short-sale parts", name,
               expectations, parts_checked);
      if (expectations < min_expectations)
        env.control_error($sformatf("%s: only %0d own expectations checked, at least %0d needed",
                                    name, expectations, min_expectations));
    endfunction

    // Quote, settled past the 16-cycle rule
    task quote(int unsigned index, bit restricted, logic [63:0] bid);
      env.send_quote(index, restricted, bid);
      env.wait_quiet(40);
    endtask

    task last_sale(int unsigned index, longint price = REFERENCE_PRICE);
      env.send_reference(index, REFERENCE_BPS, price);
      env.wait_quiet(40);
    endtask

    function void set_flags(pbr_tb_frame frame, bit locate, bit exempt);
      frame.beats[0][24+FLAG_LOCATE] = locate;
      frame.beats[0][24+FLAG_SHORT_EXEMPT] = exempt;
    endfunction

    function pbr_tb_frame short_sale(longint price, int unsigned account = 1,
                                     int unsigned symbol = 0, bit locate = 0, bit exempt = 0,
                                     int unsigned port = 0, logic [7:0] side = SIDE_SHORT);
      pbr_tb_frame frame = order(port, port % N_SESSIONS, account, symbol, side, 100, price);
      set_flags(frame, locate, exempt);
      return frame;
    endfunction

    function pbr_tb_frame replace_of(pbr_tb_frame original, longint price, bit locate = 0,
                                     bit exempt = 0);
      pbr_tb_frame frame = follow_up(original, MSG_REPLACE, 100, price);
      set_flags(frame, locate, exempt);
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

    // Bitmap of exactly the given other bits, with SHORT_SALE where any part
    // fails, and the parts themselves in the audit record
    function void expect_short(pbr_tb_frame frame, logic [2:0] parts, string what,
                               logic [31:0] others = 0);
      logic [31:0] expected = others | ((parts != 0) ? SHORT_BIT : 32'h0);
      logic [31:0] seen = bitmap(frame);
      expectations++;
      if (seen !== expected) begin
        env.control_error($sformatf("%s: %s: bitmap %08h, expected %08h (%s)", name, what, seen,
                                    expected, frame.describe()));
        return;
      end
      if (!AUDIT_EN) return;
      parts_checked++;
      if (!tap.parts_of.exists(frame.seq))
        env.control_error($sformatf("%s: %s: no audit record for seq %0d", name, what, frame.seq));
      else if (tap.parts_of[frame.seq] !== parts)
        env.control_error($sformatf("%s: %s: short-sale parts %03b, expected %03b", name, what,
                                    tap.parts_of[frame.seq], parts));
    endfunction

    task place(pbr_tb_frame frame, logic [2:0] parts, string what, logic [31:0] others = 0);
      send_wait(frame);
      expect_short(frame, parts, what, others);
    endtask

    // Removes an approved new order with a cancel confirm
    task retire(pbr_tb_frame frame);
      if (frame == null || frame.message_type() != MSG_NEW || !approved(frame)) return;
      env.send_report(REPORT_CANCEL_CONFIRM, frame.port, frame.client_order_id());
      live.delete(pbr_tb_model::order_key(frame.port, frame.client_order_id()));
    endtask

    task probe(longint price, logic [2:0] parts, string what, int unsigned account = 1,
               int unsigned symbol = 0, bit locate = 0, bit exempt = 0,
               logic [7:0] side = SIDE_SHORT, logic [31:0] others = 0);
      pbr_tb_frame frame = short_sale(price, account, symbol, locate, exempt, 0, side);
      place(frame, parts, what, others);
      retire(frame);
      env.wait_quiet(24);
    endtask

    // Waits for a decision without waiting for the drivers to go idle
    task decided(pbr_tb_frame frame, int unsigned limit = 400);
      int unsigned waited = 0;
      while (!responded(frame)) begin
        env.cycles(1);
        if (++waited > limit) begin
          env.control_error($sformatf("%s: no response within %0d cycles for %s", name, limit,
                                      frame.describe()));
          return;
        end
      end
    endtask

    // Parts that the rule gives for a non-exempt sell short at a price
    static function logic [2:0] price_part(bit restricted, bit usable, logic [63:0] bid,
                                           longint price);
      if (!restricted) return 3'b000;
      if (!usable) return NO_BID;
      return (price <= longint'(bid)) ? AT_BID : 3'b000;
    endfunction

    // Stored bid of a quote: no bid at 0 or below, the largest price above it
    static function bit bid_usable(logic [63:0] bid);
      return $signed(bid) > 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ssr_price: the price part at the bid, one tick below and above
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_price extends pbr_tb_ssr_test;
    function new(pbr_tb_env env);
      super.new(env, "ssr_price");
      min_decisions = 60;
      min_expectations = 60;
    endfunction

    // Replaces of a resting sell short to each price. The resting order is
    // placed without restriction, then the quote under test is sent.
    task replaces(longint tick, int unsigned symbol, bit restricted, logic [63:0] stored_bid,
                  longint bid, string what);
      longint prices[3] = '{bid, bid - tick, bid + tick};
      string names[3] = '{"at the bid", "one tick below", "one tick above"};
      foreach (prices[k]) begin
        pbr_tb_frame resting = short_sale(bid + 40 * tick, 1, symbol, 1, 0);
        pbr_tb_frame change;
        logic [2:0] parts = price_part(restricted, bid_usable(stored_bid), stored_bid, prices[k]);
        quote(symbol, 0, stored_bid);
        place(resting, 3'b000, {what, ", resting sell short"});
        quote(symbol, restricted, stored_bid);
        change = replace_of(resting, prices[k], 1, 0);
        place(change, parts, $sformatf("%s, replace %s", what, names[k]));
        if (parts == 0) report(REPORT_ACK_REPLACE, resting);
        cancel_and_confirm(resting, what);
      end
    endtask

    task report(int unsigned kind, pbr_tb_frame frame);
      env.send_report(kind, frame.port, frame.client_order_id());
      env.wait_quiet(24);
    endtask

    task cancel_and_confirm(pbr_tb_frame resting, string what);
      pbr_tb_frame cancel = follow_up(resting, MSG_CANCEL, 0, 0);
      place(cancel, 3'b000, {what, ", cancel of a sell short"});
      report(REPORT_CANCEL_CONFIRM, resting);
      live.delete(pbr_tb_model::order_key(resting.port, resting.client_order_id()));
    endtask

    // Sell short at the bid, one tick below and above, and the sides that
    // are never tested
    task prices(longint tick, int unsigned symbol, bit restricted, logic [63:0] stored_bid,
                longint bid, string what);
      bit usable = bid_usable(stored_bid);
      probe(bid, price_part(restricted, usable, bid, bid), {what, ", sell short at the bid"}, 1,
            symbol);
      probe(bid - tick, price_part(restricted, usable, bid, bid - tick),
            {what, ", sell short one tick below"}, 1, symbol);
      probe(bid + tick, price_part(restricted, usable, bid, bid + tick),
            {what, ", sell short one tick above"}, 1, symbol);
      probe(bid - 400 * tick, price_part(restricted, usable, bid, bid - 400 * tick),
            {what, ", sell short far below"}, 1, symbol);
      probe(bid - tick, 3'b000, {what, ", buy one tick below"}, 1, symbol, 0, 0, SIDE_BUY);
      probe(bid - tick, 3'b000, {what, ", sell one tick below"}, 1, symbol, 0, 0, SIDE_SELL);
      probe(bid, 3'b000, {what, ", sell at the bid"}, 1, symbol, 0, 0, SIDE_SELL);
    endtask

    task scenario();
      pbr_tb_frame resting, buy, sell;

      // Symbol 0 (tick 1) and symbol 2 (tick 100, lot 10) under restriction
      quote(0, 1, BID);
      quote(2, 1, BID);
      prices(1, 0, 1, BID, BID, "restricted");
      prices(100, 2, 1, BID, BID, "restricted, tick 100");
      replaces(1, 0, 1, BID, BID, "restricted");
      replaces(100, 2, 1, BID, BID, "restricted, tick 100");

      // Buys and sells replaced below the bid are never tested
      buy = short_sale(BID + 10, 1, 0, 0, 0, 0, SIDE_BUY);
      place(buy, 3'b000, "buy");
      place(replace_of(buy, BID - 10), 3'b000, "buy replaced below the bid");
      sell = short_sale(BID + 10, 1, 0, 0, 0, 0, SIDE_SELL);
      place(sell, 3'b000, "sell");
      place(replace_of(sell, BID - 10), 3'b000, "sell replaced below the bid");
      env.send_report(REPORT_REJECT_REPLACE, buy.port, buy.client_order_id());
      env.send_report(REPORT_REJECT_REPLACE, sell.port, sell.client_order_id());
      env.wait_quiet(24);
      cancel_and_confirm(buy, "buy");
      cancel_and_confirm(sell, "sell");

      // A sell short resting below the bid since before the restriction
      quote(0, 0, BID);
      resting = short_sale(BID - 50, 1, 0, 1, 0);
      place(resting, 3'b000, "sell short below the bid without restriction");
      quote(0, 1, BID);
      place(replace_of(resting, BID - 60, 1, 0), AT_BID, "replace lower under restriction");
      place(replace_of(resting, BID - 50, 1, 0), AT_BID, "replace at its own price");
      cancel_and_confirm(resting, "restricted");

      // Restriction off: nothing is tested
      quote(0, 0, BID);
      prices(1, 0, 0, BID, BID, "not restricted");
      replaces(1, 0, 0, BID, BID, "not restricted");

      // Restricted with no bid
      quote(0, 1, 0);
      prices(1, 0, 1, 0, BID, "restricted without a bid");
      replaces(1, 0, 1, 0, BID, "restricted without a bid");
      replaces(1, 0, 1, -64'sd1, BID, "restricted with a negative bid");
      env.check_account(1);
      env.check_pair(1, key_of(0));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_exempt: the exempt flag and permission, locate and price parts
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_exempt extends pbr_tb_ssr_test;
    localparam int unsigned PERMITTED = 1;
    localparam int unsigned REFUSED = 2;
    localparam int unsigned LOCATE_SYMBOL = 1;

    function new(pbr_tb_env env);
      super.new(env, "ssr_exempt");
      min_decisions = 50;
      min_expectations = 50;
    endfunction

    task permission(int unsigned account, bit granted);
      env.set_account_order(account, 100_000, wide_t'(1) << 80, granted);
      env.wait_quiet(40);
    endtask

    // Every locate and exempt combination on both accounts
    task combinations(bit restricted, bit usable, longint bid, longint price, string what);
      for (int unsigned k = 0; k < 8; k++) begin
        bit locate = k[0];
        bit exempt = k[1];
        int unsigned account = k[2] ? REFUSED : PERMITTED;
        bit honoured = exempt && account == PERMITTED;
        logic [2:0] parts = (locate ? 3'b000 : LOCATE) |
            (honoured ? 3'b000 : price_part(restricted, usable, bid, price));
        probe(price, parts, $sformatf("%s, locate %0d, exempt flag %0d, account %0d", what, locate,
                                      exempt, account), account, LOCATE_SYMBOL, locate, exempt);
      end
    endtask

    task scenario();
      pbr_tb_frame resting;
      permission(PERMITTED, 1);
      permission(REFUSED, 0);
      env.set_symbol_attr(LOCATE_SYMBOL, 0, 1, 0);

      // Price part alone, on symbol 0
      quote(0, 1, BID);
      probe(BID, AT_BID, "flag without the permission", REFUSED, 0, 0, 1);
      probe(BID, 3'b000, "flag with the permission", PERMITTED, 0, 0, 1);
      probe(BID, AT_BID, "permission without the flag", PERMITTED, 0, 0, 0);
      probe(BID - 1, 3'b000, "flag with the permission below the bid", PERMITTED, 0, 0, 1);
      probe(BID + 1, 3'b000, "flag without the permission above the bid", REFUSED, 0, 0, 1);
      probe(BID - 1, 3'b000, "buy with the flag", REFUSED, 0, 0, 1, SIDE_BUY);
      quote(0, 1, 0);
      probe(BID, 3'b000, "no bid, flag with the permission", PERMITTED, 0, 0, 1);
      probe(BID, NO_BID, "no bid, flag without the permission", REFUSED, 0, 0, 1);
      probe(BID, NO_BID, "no bid, permission without the flag", PERMITTED, 0, 0, 0);

      // Locate and price parts together and apart
      quote(LOCATE_SYMBOL, 1, BID);
      combinations(1, 1, BID, BID, "restricted, at the bid");
      combinations(1, 1, BID, BID + 1, "restricted, above the bid");
      quote(LOCATE_SYMBOL, 1, -64'sd5);
      combinations(1, 0, BID, BID + 1, "restricted, negative bid");
      quote(LOCATE_SYMBOL, 0, BID);
      combinations(0, 1, BID, BID, "not restricted");

      // A replace carries its own flags
      quote(0, 1, BID);
      resting = short_sale(BID + 100, PERMITTED, 0, 0, 0);
      place(resting, 3'b000, "resting sell short above the bid");
      place(replace_of(resting, BID, 0, 0), AT_BID, "replace to the bid without the flag");
      place(replace_of(resting, BID, 0, 1), 3'b000, "replace to the bid with the flag");
      env.send_report(REPORT_ACK_REPLACE, resting.port, resting.client_order_id());
      env.wait_quiet(24);

      // The permission withdrawn and granted again
      permission(PERMITTED, 0);
      probe(BID, AT_BID, "flag after the permission was withdrawn", PERMITTED, 0, 0, 1);
      permission(PERMITTED, 1);
      probe(BID, 3'b000, "flag after the permission was granted again", PERMITTED, 0, 0, 1);

      // UNKNOWN_SYMBOL skips the test, NO_REFERENCE does not. Symbol 3 has
      // no last sale.
      begin
        pbr_tb_frame unknown = short_sale(BID, PERMITTED);
        unknown.beats[1] = {"NOSUCH", 16'h3030};
        place(unknown, 3'b000, "sell short of an unknown key", UNKNOWN_BIT);
      end
      quote(3, 1, BID);
      probe(BID, AT_BID, "sell short without a reference", REFUSED, 3, 0, 1, SIDE_SHORT,
            NO_REF_BIT);
      probe(BID, 3'b000, "exempt sell short without a reference", PERMITTED, 3, 0, 1, SIDE_SHORT,
            NO_REF_BIT);
      env.set_symbol_attr(3, 0, 1, 0);
      env.wait_quiet(40);
      probe(BID + 1, LOCATE, "locate without a reference", PERMITTED, 3, 0, 1, SIDE_SHORT,
            NO_REF_BIT);

      // A field error reports alone, HALTED and RESTRICTED skip nothing
      begin
        pbr_tb_frame bad = short_sale(BID, REFUSED);
        bad.beats[0][15:8] = 8'(N_SESSIONS);
        place(bad, 3'b000, "sell short to a session out of range", 32'h1 << CHK_BAD_SESSION);
      end
      quote(0, 1, BID);
      env.set_symbol_attr(0, 1, 0, 1);
      env.wait_quiet(40);
      probe(BID, AT_BID, "halted and restricted symbol at the bid", REFUSED, 0, 0, 0, SIDE_SHORT,
            (32'h1 << CHK_HALTED) | (32'h1 << CHK_RESTRICTED));
      probe(BID + 1, 3'b000, "halted and restricted symbol above the bid", REFUSED, 0, 0, 0,
            SIDE_SHORT, (32'h1 << CHK_HALTED) | (32'h1 << CHK_RESTRICTED));
      env.set_symbol_attr(0, 0, 0, 0);
      env.wait_quiet(40);
      env.check_account(PERMITTED);
      env.check_account(REFUSED);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_no_bid: no usable bid, and the bid time at the stale limit
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_no_bid extends pbr_tb_ssr_test;
    localparam int unsigned FRESH = 5;
    int unsigned margins[longint];

    function new(pbr_tb_env env);
      super.new(env, "ssr_no_bid");
      min_decisions = 45;
      min_expectations = 45;
    endfunction

    // A quote, then one sell short whose bid age lands near the stale limit.
    // The age is measured from the decision's issue time, so the expectation
    // is exact at every distance.
    task stale_trial(logic [63:0] limit, int unsigned delay, bit restricted, bit exempt);
      pbr_tb_frame frame;
      longint issue_first, issue_last;
      logic [63:0] now, age;
      bit usable;
      logic [2:0] parts;
      env.send_quote(0, restricted, BID - 1000);
      env.wait_quiet(1);
      env.cycles(40);
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.cycles(delay - 40);
      frame = short_sale(BID, 1, 0, 0, exempt);
      send_wait(frame, 30);
      if (!responded(frame)) return;

      // Issue cycle from c1 to the response's fixed latency
      issue_first = frame.last_cycle + 1;
      issue_last  = tap.cycle_of[frame.seq] - longint'(STAGE_OUTPUT) + 1;
      if (AUDIT_EN) now = tap.tod_of[frame.seq];
      else if (issue_first == issue_last) now = frame.last_tod + 64'(TOD_STEP);
      else begin
        env.control_error($sformatf("%s: sell short was not uncontended", name));
        return;
      end
      age = now - tap.quote_tod[0];
      usable = age <= limit;
      parts = exempt ? 3'b000 : price_part(restricted, usable, BID - 1000, BID);
      if (restricted && !exempt) margins[longint'(age) - longint'(limit)]++;
      expect_short(frame, parts, $sformatf("bid age %0d ns against a stale limit of %0d ns", age,
                                           limit));
      retire(frame);
      env.wait_quiet(24);
    endtask

    task scenario();
      logic [63:0] negatives[3] = '{0, -64'sd1, 64'h8000_0000_0000_0000};

      // A symbol inserted and given a last sale but never quoted
      env.insert_symbol(key_of(FRESH), FRESH);
      last_sale(FRESH);
      probe(BID, NO_BID, "never quoted", 1, FRESH);
      probe(MAX_PRICE - 1, NO_BID, "never quoted, far above", 1, FRESH, 0, 0, SIDE_SHORT,
            32'h1 << CHK_ABOVE_BAND);
      probe(BID, 3'b000, "never quoted, buy", 1, FRESH, 0, 0, SIDE_BUY);
      probe(BID, 3'b000, "never quoted, sell", 1, FRESH, 0, 0, SIDE_SELL);
      env.set_account_order(1, 100_000, wide_t'(1) << 80, 1);
      env.wait_quiet(40);
      probe(BID, 3'b000, "never quoted, exempt", 1, FRESH, 0, 1);

      // Bids of 0 and below are no bid, restricted or not
      foreach (negatives[k]) begin
        quote(0, 1, negatives[k]);
        probe(BID, NO_BID, $sformatf("restricted, bid %0d", $signed(negatives[k])));
        probe(BID, 3'b000, $sformatf("restricted, bid %0d, exempt", $signed(negatives[k])), 1, 0,
              0, 1);
        quote(0, 0, negatives[k]);
        probe(BID, 3'b000, $sformatf("not restricted, bid %0d", $signed(negatives[k])));
      end
      quote(0, 1, 1);
      probe(2, 3'b000, "bid of 1, sell short at 2", 1, 0, 0, 0, SIDE_SHORT,
            32'h1 << CHK_BELOW_BAND);
      probe(1, AT_BID, "bid of 1, sell short at 1", 1, 0, 0, 0, SIDE_SHORT,
            32'h1 << CHK_BELOW_BAND);

      // Bid age one step either side of the limit, and 1 ns either side
      // through limits of 299, 300 and 301 ns (the time of day moves 3 ns a
      // cycle)
      for (int unsigned l = 0; l < 3; l++) begin
        logic [63:0] limit = 64'(299 + l);
        env.set_stale_limit(limit);
        env.wait_quiet(40);
        for (int unsigned d = 0; d < 9; d++) stale_trial(limit, 86 + d, 1, 0);
        stale_trial(limit, 110, 0, 0);
        stale_trial(limit, 110, 1, 1);
      end

      // A fresh quote leaves an old last sale stale
      begin
        pbr_tb_frame frame;
        env.set_stale_limit(300);
        env.wait_quiet(40);
        last_sale(0);
        env.cycles(70);
        env.send_quote(0, 1, BID - 1000);
        env.wait_quiet(20);
        frame = short_sale(BID);
        place(frame, 3'b000, "fresh quote, stale last sale", 32'h1 << CHK_STALE);
      end
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.wait_quiet(40);
      begin
        string line = "ssr_no_bid: bid age minus stale limit (ns):";
        foreach (margins[m]) line = {line, $sformatf(" %0d", m)};
        $display("%s", line);
      end
      for (longint m = -3; m <= 3; m++)
        if (m != 2 && m != -2 && !margins.exists(m))
          env.control_error($sformatf("ssr_no_bid: no bid aged %0d ns from the stale limit", m));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_wide_bid: bids past the price range
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_wide_bid extends pbr_tb_ssr_test;
    function new(pbr_tb_env env);
      super.new(env, "ssr_wide_bid");
      min_decisions = 7;
      min_expectations = 8;
    endfunction

    task scenario();
      logic [31:0] dropped_before, dropped_after;
      logic [63:0] wide[$];
      wide.push_back(64'(MAX_PRICE));
      if (PRICE_W < 64) begin
        wide.push_back(64'(MAX_PRICE) + 1);
        wide.push_back(64'd1 << 40);
        wide.push_back(64'h7FFF_FFFF_FFFF_FFFF);
      end
      env.read(REG_REF_DROPPED, dropped_before);
      env.set_account_order(1, 100_000, wide_t'(1) << 80, 1);
      last_sale(0, MAX_PRICE);

      // A bid at or above the largest price holds every price at or below it
      foreach (wide[k]) begin
        quote(0, 1, wide[k]);
        probe(MAX_PRICE, AT_BID, $sformatf("largest price under a bid of %016h", wide[k]));
        probe(MAX_PRICE - 1, AT_BID, $sformatf("one below the largest under %016h", wide[k]));
        probe(MAX_PRICE, 3'b000, $sformatf("largest price, exempt, under %016h", wide[k]), 1, 0,
              0, 1);
        quote(0, 0, wide[k]);
        probe(MAX_PRICE, 3'b000, $sformatf("largest price, not restricted, %016h", wide[k]));
      end

      // Just below the largest price
      quote(0, 1, MAX_PRICE - 1);
      probe(MAX_PRICE, 3'b000, "largest price above a bid one below it");
      probe(MAX_PRICE - 1, AT_BID, "one below the largest at the bid");

      // Bit 63 set is a negative bid
      quote(0, 1, 64'h8000_0000_0000_0001);
      probe(MAX_PRICE, NO_BID, "negative bid with bit 63 set");
      env.read(REG_REF_DROPPED, dropped_after);
      expectations++;
      if (dropped_after !== dropped_before)
        env.control_error($sformatf("ssr_wide_bid: REF_DROPPED went from %0d to %0d",
                                    dropped_before, dropped_after));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_race: quotes around the 16-cycle rule against short sales
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_race extends pbr_tb_ssr_test;
    localparam int unsigned VARIANTS = 5;
    int unsigned offsets[int];
    int unsigned exact_old;
    int unsigned exact_new;
    int unsigned either;

    function new(pbr_tb_env env);
      super.new(env, "ssr_race");
      min_decisions = 200;
      min_expectations = 200;
    endfunction

    // Old and new quote of each variant, for a sell short at the bid
    function void build(int unsigned variant, output bit old_restricted,
                        output logic [63:0] old_bid, output bit new_restricted,
                        output logic [63:0] new_bid, output string what);
      old_restricted = 1;
      new_restricted = 1;
      case (variant)
        0: begin
          old_restricted = 0;
          old_bid = BID - 1000;
          new_bid = BID;
          what = "restriction set";
        end
        1: begin
          old_bid = BID;
          new_restricted = 0;
          new_bid = BID;
          what = "restriction cleared";
        end
        2: begin
          old_bid = BID - 1000;
          new_bid = BID + 1000;
          what = "bid moved up";
        end
        3: begin
          old_bid = BID + 1000;
          new_bid = BID - 1000;
          what = "bid moved down";
        end
        default: begin
          old_bid = BID - 1000;
          new_bid = 0;
          what = "bid withdrawn";
        end
      endcase
    endfunction

    function bit same_outcome(logic [31:0] seen, logic [2:0] seen_parts, logic [2:0] parts);
      if (seen !== ((parts != 0) ? SHORT_BIT : 32'h0)) return 0;
      return !AUDIT_EN || seen_parts === parts;
    endfunction

    task trial(int unsigned variant, int shift, int unsigned port);
      bit old_restricted, new_restricted;
      logic [63:0] old_bid, new_bid;
      logic [2:0] old_parts, new_parts, seen_parts;
      logic [31:0] seen;
      string what;
      pbr_tb_frame frame;
      int offset;
      longint quoted;
      build(variant, old_restricted, old_bid, new_restricted, new_bid, what);
      quote(0, old_restricted, old_bid);
      old_parts = price_part(old_restricted, bid_usable(old_bid), old_bid, BID);
      new_parts = price_part(new_restricted, bid_usable(new_bid), new_bid, BID);
      frame = short_sale(BID, 1, 0, 0, 0, port);

      // The quote and the first beat meet at the given offset
      fork
        begin
          if (shift < 0) env.cycles(-shift);
          env.send_quote(0, new_restricted, new_bid);
        end
        begin
          if (shift > 0) env.cycles(shift);
          send(frame);
        end
      join
      env.wait_quiet(30);
      if (!responded(frame) || !tap.quote_cycle.exists(0)) begin
        env.control_error($sformatf("%s: %s: trial %0d not decided", name, what, shift));
        return;
      end
      quoted = tap.quote_cycle[0];
      offset = int'(frame.first_cycle - quoted);
      offsets[offset]++;
      if (offset >= 16) begin
        expect_short(frame, new_parts, $sformatf("%s, first beat %0d cycles after", what, offset));
        exact_new++;
      end else if (tap.cycle_of[frame.seq] < quoted) begin
        expect_short(frame, old_parts, $sformatf("%s, answered before the quote", what));
        exact_old++;
      end else begin
        seen = bitmap(frame);
        seen_parts = 3'b000;
        if (AUDIT_EN && tap.parts_of.exists(frame.seq)) seen_parts = tap.parts_of[frame.seq];
        expectations++;
        either++;
        if (!same_outcome(seen, seen_parts, old_parts) &&
            !same_outcome(seen, seen_parts, new_parts))
          env.control_error($sformatf(
                            "%s: %s, first beat %0d cycles after: bitmap %08h parts %03b, neither quote's outcome",
                            name, what, offset, seen, seen_parts));
      end
      retire(frame);
      env.wait_quiet(24);
    endtask

    // Quotes of one index back to back, with last sales between them. The
    // last quote governs.
    task burst(int unsigned length, bit last_restricted);
      for (int unsigned k = 0; k < length; k++) begin
        bit restricted = (k == length - 1) ? last_restricted : !last_restricted;
        env.send_quote(0, restricted, BID);
        if (k % 2 == 1) env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      end
      env.wait_quiet(40);
      probe(BID, last_restricted ? AT_BID : 3'b000,
            $sformatf("after %0d quotes back to back, the last restricted %0d", length,
                      last_restricted));
    endtask

    task scenario();
      int unsigned port = N_PORTS - 1;
      for (int unsigned length = 1; length <= 6; length++) begin
        burst(length, 1);
        burst(length, 0);
      end
      for (int shift = -40; shift <= 26; shift++) begin
        if (shift < -12 && shift % 7 != 0) continue;
        for (int unsigned variant = 0; variant < VARIANTS; variant++) trial(variant, shift, port);
      end
      begin
        string line = "ssr_race: first-beat offsets from the quote:";
        foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
        $display("%s", line);
        $display("ssr_race: %0d exact on the old quote, %0d on the new, %0d either", exact_old,
                 exact_new, either);
      end
      for (int o = 12; o <= 20; o++)
        if (!offsets.exists(o))
          env.control_error($sformatf("ssr_race: no short sale at offset %0d from the quote", o));
      if (exact_old == 0 || exact_new == 0)
        env.control_error("ssr_race: both sides of the boundary must be checked exactly");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_permission: the exempt permission written around an exempt sell short
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_permission extends pbr_tb_ssr_test;
    int unsigned offsets[int];
    int unsigned late_checked[2];

    function new(pbr_tb_env env);
      super.new(env, "ssr_permission");
      min_decisions = 80;
      min_expectations = 80;
    endfunction

    task scenario();
      quote(0, 1, BID);
      for (int unsigned k = 0; k < 80; k++) begin
        bit granted = (k % 2 == 0);
        int unsigned delay = k / 2;
        logic [511:0] data = '0;
        pbr_tb_frame frame = short_sale(BID, 1, 0, 0, 1, N_PORTS - 1);
        logic [2:0] old_parts = granted ? AT_BID : 3'b000;
        logic [2:0] new_parts = granted ? 3'b000 : AT_BID;
        longint commit_start;
        int offset;
        data[0+:32]  = 100_000;
        data[32+:96] = 96'(wide_t'(1) << 80);
        data[128]    = granted;
        frame.idle_before = 1;
        env.write_shadow(data, 5);

        // The COMMIT write and the first beat meet at the given delay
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
            commit_start = env.sys.cycle;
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
        offset = int'(frame.first_cycle - env.axil.last_resp_cycle);
        offsets[offset]++;
        if (!responded(frame)) continue;
        if (offset >= 16) begin
          expect_short(frame, new_parts, $sformatf(
                       "exempt sell short %0d cycles after the permission write of %0d", offset,
                       granted));
          late_checked[granted]++;
        end else if (tap.cycle_of[frame.seq] < commit_start) begin
          expect_short(frame, old_parts, "exempt sell short answered before the permission write");
        end else begin
          logic [31:0] seen = bitmap(frame);
          expectations++;
          if (seen !== 32'h0 && seen !== SHORT_BIT)
            env.control_error($sformatf(
                              "%s: exempt sell short %0d cycles after the permission write: bitmap %08h",
                              name, offset, seen));
        end
        retire(frame);
        env.wait_quiet(24);
      end
      begin
        string line = "ssr_permission: first-beat offsets from the write response:";
        foreach (offsets[o]) line = {line, $sformatf(" %0d", o)};
        $display("%s", line);
      end
      for (int o = 14; o <= 18; o++)
        if (!offsets.exists(o))
          env.control_error($sformatf("ssr_permission: no sell short at offset %0d from the write",
                                      o));
      if (late_checked[0] == 0 || late_checked[1] == 0)
        env.control_error("ssr_permission: both permission values must govern a late sell short");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_invalidate: a restricting quote next to a REF_INVALIDATE commit
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_invalidate extends pbr_tb_ssr_test;
    int unsigned distances[int];

    function new(pbr_tb_env env);
      super.new(env, "ssr_invalidate");
      min_decisions = 100;
      min_expectations = 100;
    endfunction

    task scenario();
      for (int shift = 0; shift < 24; shift++) begin
        int distance;

        // Permissive quote and a valid reference before the race
        quote(0, 0, BID - 1000);
        last_sale(0);
        probe(BID - 1, 3'b000, "sell short below the bid before the race");

        // The COMMIT write starts with one shadow write. The quote is sent
        // at each cycle across it.
        fork
          env.invalidate_reference(0);
          begin
            env.cycles(shift);
            env.send_quote(0, 1, BID);
          end
        join
        env.wait_quiet(40);
        distance = int'(tap.quote_cycle[0] - tap.commit_cycle);
        distances[distance]++;

        // No reference yet, and the quote still stands
        probe(BID - 1, AT_BID, $sformatf("invalidated, quote %0d cycles from the commit", distance),
              1, 0, 0, 0, SIDE_SHORT, NO_REF_BIT);
        last_sale(0);
        probe(BID - 1, AT_BID,
              $sformatf("sell short below the bid, quote %0d cycles from the commit", distance));
        probe(BID, AT_BID, $sformatf("sell short at the bid, quote %0d cycles from the commit",
                                     distance));
        probe(BID + 1, 3'b000,
              $sformatf("sell short above the bid, quote %0d cycles from the commit", distance));
        probe(BID - 1, 3'b000, "buy below the bid", 1, 0, 0, 0, SIDE_BUY);
      end
      begin
        string line = "ssr_invalidate: quote transfer minus commit write cycle:";
        foreach (distances[d]) line = {line, $sformatf(" %0d", d)};
        $display("%s", line);
      end
      for (int d = -2; d <= 2; d++)
        if (!distances.exists(d))
          env.control_error($sformatf("ssr_invalidate: no quote %0d cycles from the commit", d));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_reset: a restricted symbol across a reset in mid-traffic
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_reset extends pbr_tb_ssr_test;
    function new(pbr_tb_env env);
      super.new(env, "ssr_reset");
      min_decisions = 30;
      min_expectations = 32;
    endfunction

    // The common setup without quotes, so every symbol is as the sweep and
    // its insert left it
    task configure_unquoted();
      env.set_stale_limit(64'h4000_0000_0000_0000);
      env.set_tick_class(1, 100);
      env.set_lot_class(1, 10);
      for (int s = 0; s < symbols_used; s++)
        env.insert_symbol(key_of(s), s, (s == 2) ? 1 : 0, (s == 2) ? 1 : 0);
      for (int s = 0; s < symbols_used; s++)
        if (s != 3) env.send_reference(s, REFERENCE_BPS, REFERENCE_PRICE);
      for (int a = 0; a < accounts_used; a++) begin
        env.set_account_order(a, 100_000, wide_t'(1) << 80);
        env.set_account_risk(a, wide_t'(1) << 80, 64'd1 << 40, 64'd1 << 40);
      end
      env.wait_quiet(40);
    endtask

    // Reset under traffic, with a sell short on every port and a quote
    // waiting for the first cycle after it
    task restart(int unsigned hold, ref pbr_tb_frame first[$]);
      foreach (env.ports[p]) begin
        env.ports[p].back_to_back = 1;
        repeat (3) send(short_sale(BID - 1, 1, 0, 0, 0, p));
      end
      repeat (4) begin
        env.send_quote(0, 1, BID);
        env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      end
      env.cycles(hold);
      env.in_reset = 1;
      env.sys.rst_n <= 1'b0;
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.reference_driver.abort = 1;
      env.reference_driver.flush();
      env.report_driver.abort = 1;
      env.report_driver.flush();
      env.cycles(4);
      env.scoreboard.reset();
      tap.clear();
      live.delete();
      next_client_order_id.delete();
      env.cycles(4);
      foreach (env.ports[p]) begin
        env.ports[p].back_to_back = 0;
        first.push_back(short_sale(BID + 1, 1, 0, 1, 0, p));
        send(first[$]);
      end
      env.send_quote(0, 0, BID - 1000);
      env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
      env.sys.rst_n <= 1'b1;
      env.in_reset = 0;
      env.wait_init();
      env.wait_quiet(40);
    endtask

    task scenario();
      for (int unsigned round = 0; round < 4; round++) begin
        pbr_tb_frame first[$];
        quote(0, 1, BID);
        probe(BID + 1, 3'b000, "above the bid before the reset");
        probe(BID - 1, AT_BID, "below the bid before the reset");
        restart(6 + 7 * round, first);

        // Empty symbol table: UNKNOWN_SYMBOL skips the test
        foreach (first[k]) begin
          logic [31:0] seen = bitmap(first[k]);
          expectations++;
          if (seen[CHK_UNKNOWN_SYMBOL] !== 1'b1 || seen[CHK_SHORT_SALE] !== 1'b0)
            env.control_error($sformatf(
                              "%s: sell short in the first cycle after reset: bitmap %08h", name,
                              seen));
        end

        // The insert clears the quote accepted after the sweep
        configure_unquoted();
        probe(BID + 1, NO_BID, $sformatf("above the old bid after reset %0d", round));
        probe(BID - 1, NO_BID, $sformatf("below the old bid after reset %0d", round));
        probe(BID - 1, 3'b000, $sformatf("buy after reset %0d", round), 1, 0, 0, 0, SIDE_BUY);
        quote(0, 0, BID);
        probe(BID + 1, 3'b000, $sformatf("above the bid, quoted after reset %0d", round));
        probe(BID - 1, 3'b000, $sformatf("below the bid, quoted after reset %0d", round));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_reinsert: delete and insert of a restricted symbol
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_reinsert extends pbr_tb_ssr_test;
    function new(pbr_tb_env env);
      super.new(env, "ssr_reinsert");
      min_decisions = 21;
      min_expectations = 21;
    endfunction

    task reinsert(int unsigned index, logic [63:0] old_key, logic [63:0] new_key);
      env.expect_symbol(SYM_DELETE, old_key, index, SYM_DONE);
      env.insert_symbol(new_key, index);
      env.wait_quiet(40);
    endtask

    task scenario();
      pbr_tb_frame frame;
      logic [63:0] other_key = {"NEWKEY", 16'h3031};

      // Restricted with a bid, then the same key deleted and inserted
      for (int unsigned round = 0; round < 2; round++) begin
        bit restricted = round == 1;
        quote(0, restricted, BID);
        probe(BID + 1, 3'b000, "above the bid before the delete");
        probe(BID - 1, restricted ? AT_BID : 3'b000, "below the bid before the delete");
        reinsert(0, key_of(0), key_of(0));
        probe(BID + 1, NO_BID, "above the old bid, no last sale", 1, 0, 0, 0, SIDE_SHORT,
              NO_REF_BIT);
        last_sale(0);
        probe(BID + 1, NO_BID, "above the old bid after the insert");
        probe(BID - 1, NO_BID, "below the old bid after the insert");
        probe(BID - 1, 3'b000, "sell after the insert", 1, 0, 0, 0, SIDE_SELL);
        quote(0, 0, BID);
        probe(BID + 1, 3'b000, "above the bid, quoted again");
        probe(BID - 1, 3'b000, "below the bid, quoted again");
      end

      // The index taken by another key
      quote(1, 0, BID);
      probe(BID - 1, 3'b000, "symbol 1 before its delete", 1, 1);
      reinsert(1, key_of(1), other_key);
      env.send_reference(1, REFERENCE_BPS, REFERENCE_PRICE);
      env.wait_quiet(40);
      frame = short_sale(BID - 1);
      frame.beats[1] = other_key;
      place(frame, NO_BID, "new key at the index of symbol 1");
      frame = short_sale(BID - 1, 1, 1);
      place(frame, 3'b000, "deleted key of symbol 1", UNKNOWN_BIT);

      // A failed insert changes nothing
      quote(0, 1, BID);
      env.expect_symbol(SYM_INSERT, key_of(0), 7, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, {"NEWKEY", 16'h3032}, 0, SYM_DUPLICATE);
      env.expect_symbol(SYM_INSERT, {"NEWKEY", 16'h3033}, N_SYMBOLS, SYM_BAD_INDEX);
      env.wait_quiet(40);
      probe(BID + 1, 3'b000, "above the bid after failed inserts");
      probe(BID - 1, AT_BID, "below the bid after failed inserts");
      retire(frame);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_insert_stream: inserts during a full-rate mixed reference stream
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_insert_stream extends pbr_tb_ssr_test;
    localparam int unsigned INSERTS = 10;
    localparam int unsigned STREAM_SYMBOLS = 4;
    bit feeding;
    bit feed_new;
    bit quotes_only;
    bit running;
    bit inserting;
    bit race_orders;
    int unsigned new_index;
    longint unsigned steps;
    bit last_restricted[int unsigned];
    int unsigned inserts_done;

    function new(pbr_tb_env env);
      super.new(env, "ssr_insert_stream");
      race_orders = $test$plusargs("RACE_ORDERS");
      min_decisions = 56;
      min_expectations = 60;
    endfunction

    // One record a cycle: quotes that alternate between a rejecting and a
    // passing state for a sell short at the bid, and last sales unless
    // quotes_only is set
    task feeder();
      while (feeding) begin
        while (env.reference_driver.pending_count() < 3) begin
          int unsigned slots = STREAM_SYMBOLS + (feed_new ? 1 : 0);
          int unsigned index = int'(steps / 2 % 64'(slots));
          bit restricted = steps / 2 / 64'(slots) % 2 == 0;
          if (index == STREAM_SYMBOLS) index = new_index;
          if (steps % 2 == 0 || quotes_only) begin
            env.send_quote(index, restricted, restricted ? 64'(BID + 1000) : 64'(BID - 1000));
            last_restricted[index] = restricted;
          end else env.send_reference(index, REFERENCE_BPS, REFERENCE_PRICE);
          steps++;
        end
        env.cycles(1);
      end
    endtask

    // With +RACE_ORDERS, sells short at the bid on the stream's symbols,
    // decided by the model. They stop after 100, so the book of the minimum
    // build never fills.
    task orders();
      int unsigned sent = 0;
      while (running) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 2 && sent < 100) begin
            send(short_sale(BID, 1, $urandom_range(STREAM_SYMBOLS - 1), 1, 0, p));
            sent++;
          end
        env.cycles(1);
      end
    endtask

    task scenario();
      longint unsigned stalls_before;
      foreach (env.ports[p]) env.ports[p].gap_percent = 30;
      for (int unsigned n = 0; n < INSERTS; n++) begin
        pbr_tb_frame frame;
        bit through = n >= 6;
        new_index = 8 + n;
        quotes_only = n >= 8;

        // Quotes and last sales of the new index before its insert
        feeding = 1;
        feed_new = 1;
        running = 1;
        fork
          feeder();
        join_none
        if (race_orders) begin
          fork
            orders();
          join_none
        end
        env.cycles(60);
        if (!through) begin
          feed_new = 0;
          env.cycles(6);
        end

        // The stream stops at a different distance from the clear each
        // time. It runs through the last two inserts, the new index
        // included, until well after they are done.
        stalls_before = tap.ref_stalls;
        inserting = 1;
        fork
          begin
            env.insert_symbol(key_of(new_index), new_index);
            inserts_done++;
            inserting = 0;
          end
          begin
            longint started = tap.symbol_cmd_cycle;
            while (tap.symbol_cmd_cycle == started) env.cycles(1);
            if (!through) env.cycles(2 * n);
            else begin
              while (inserting) env.cycles(1);
              env.cycles(24);
            end
            feeding = 0;
            running = 0;
          end
        join
        $display("ssr_insert_stream: insert %0d, %0s stream stopped %0s, s_ref_tready low %0d cycles",
                 n, quotes_only ? "quote" : "mixed",
                 through ? "after the insert" : $sformatf("%0d cycles after SYM_CMD", 2 * n),
                 tap.ref_stalls - stalls_before);
        expectations++;
        if (tap.ref_stalls - stalls_before > 1)
          env.control_error($sformatf("%s: s_ref_tready low %0d cycles over insert %0d", name,
                                      tap.ref_stalls - stalls_before, n));
        env.wait_quiet(40);

        // The new symbol starts unquoted and without a reference, or takes
        // the records that followed its insert
        if (through) begin
          frame = short_sale(BID, 1, new_index, 1, 0);
          place(frame, last_restricted[new_index] ? AT_BID : 3'b000,
                $sformatf("new symbol %0d, last quote restricted %0d", new_index,
                          last_restricted[new_index]), quotes_only ? NO_REF_BIT : 32'h0);
        end else begin
          frame = short_sale(BID + 5000, 1, new_index, 1, 0);
          place(frame, NO_BID, $sformatf("new symbol %0d", new_index), NO_REF_BIT);
        end
        retire(frame);

        // The last quote of every other index stands
        for (int unsigned s = 0; s < STREAM_SYMBOLS; s++)
          probe(BID, last_restricted[s] ? AT_BID : 3'b000,
                $sformatf("symbol %0d after insert %0d, last quote restricted %0d", s, n,
                          last_restricted[s]), 1, s, 1, 0);
        quote(new_index, 1, BID);
        last_sale(new_index);
        probe(BID, AT_BID, $sformatf("new symbol %0d at the bid once quoted", new_index), 1,
              new_index, 1, 0);
        probe(BID + 1, 3'b000, $sformatf("new symbol %0d above the bid once quoted", new_index), 1,
              new_index, 1, 0);
      end
      $display("ssr_insert_stream: %0d records, %0d inserts, s_ref_tready low %0d cycles after init, longest run %0d",
               tap.records_accepted, inserts_done, tap.ref_stalls, tap.ref_stall_run_max);
      if (tap.ref_stall_run_max > 1)
        env.control_error($sformatf("%s: s_ref_tready low %0d cycles in a row", name,
                                    tap.ref_stall_run_max));
      if (tap.ref_stalls > 64'(inserts_done))
        env.control_error($sformatf("%s: s_ref_tready low %0d cycles for %0d inserts", name,
                                    tap.ref_stalls, inserts_done));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_dropped: records of unknown kind and quotes out of range
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_dropped extends pbr_tb_ssr_test;
    int unsigned sent_dropped;

    function new(pbr_tb_env env);
      super.new(env, "ssr_dropped");
      min_decisions = 4;
      min_expectations = 6;
    endfunction

    static function logic [127:0] record(logic [3:0] kind, logic [31:0] index, bit restricted,
                                         logic [15:0] bps, logic [63:0] value);
      logic [127:0] data = '0;
      data[31:0] = index;
      data[47:32] = bps;
      data[REF_KIND_LSB+:REF_KIND_W] = kind;
      data[REF_RESTRICT_BIT] = restricted;
      data[127:64] = value;
      return data;
    endfunction

    task drop(logic [127:0] data);
      env.send_reference_record(data);
      sent_dropped++;
    endtask

    task scenario();
      logic [31:0] count_before, count_after;
      logic [127:0] data;
      quote(0, 0, BID - 1000);
      env.read(REG_REF_DROPPED, count_before);

      // Unknown kinds that look like a restricting quote or a last sale
      for (int kind = 2; kind < 16; kind++) begin
        drop(record(4'(kind), 0, 1, 16'd500, 64'(BID + 1000)));
        drop(record(4'(kind), 0, 0, 16'd10000, 64'(2 * REFERENCE_PRICE)));
      end

      // Quotes and last sales past the last index
      drop(record(4'(REF_KIND_QUOTE), N_SYMBOLS, 1, 0, 64'(BID)));
      drop(record(4'(REF_KIND_QUOTE), 32'hFFFF_FFFF, 1, 0, 64'(BID)));
      drop(record(4'(REF_KIND_QUOTE), 32'h8000_0000, 0, 0, 64'(BID)));
      drop(record(4'(REF_KIND_LAST_SALE), N_SYMBOLS, 0, 16'd500, 64'(REFERENCE_PRICE)));

      // Last sales of no price
      drop(record(4'(REF_KIND_LAST_SALE), 0, 0, 16'd500, 0));
      drop(record(4'(REF_KIND_LAST_SALE), 0, 0, 16'd500, -64'sd7));
      if (PRICE_W < 64) drop(record(4'(REF_KIND_LAST_SALE), 0, 0, 16'd500, 64'(MAX_PRICE) + 1));
      env.wait_quiet(40);

      // Neither the quote nor the band moved
      probe(BID, 3'b000, "sell short at the bid after dropped records");
      probe(3 * REFERENCE_PRICE / 2, 3'b000, "buy far above after dropped records", 1, 0, 0, 0,
            SIDE_BUY, 32'h1 << CHK_ABOVE_BAND);

      // The last index takes quotes
      env.insert_symbol(key_of(N_SYMBOLS - 1), N_SYMBOLS - 1);
      env.send_reference(N_SYMBOLS - 1, REFERENCE_BPS, REFERENCE_PRICE);
      quote(N_SYMBOLS - 1, 1, BID);
      probe(BID, AT_BID, "last index at the bid", 1, N_SYMBOLS - 1);
      probe(BID + 1, 3'b000, "last index above the bid", 1, N_SYMBOLS - 1);

      // The ignored bits of a quote do not drop it
      data = record(4'(REF_KIND_QUOTE), 0, 1, 16'hFFFF, 64'(BID));
      data[55:52] = 4'hF;
      data[63:57] = 7'h7F;
      env.send_reference_record(data);
      env.wait_quiet(40);
      probe(BID, AT_BID, "quote with every ignored bit set");
      probe(BID + 1, 3'b000, "above the bid of that quote");

      env.read(REG_REF_DROPPED, count_after);
      expectations++;
      $display("ssr_dropped: %0d records sent to be dropped, REF_DROPPED moved by %0d",
               sent_dropped, count_after - count_before);
      if (count_after - count_before !== sent_dropped)
        env.control_error($sformatf("%s: REF_DROPPED moved by %0d, %0d records were dropped", name,
                                    count_after - count_before, sent_dropped));
      expectations++;
      if (count_after !== 32'(env.model.references_dropped))
        env.control_error($sformatf("%s: REF_DROPPED %0d, the model counts %0d", name, count_after,
                                    env.model.references_dropped));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_throughput: full order load with both reference kinds every cycle
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_throughput extends pbr_tb_test_throughput;
    pbr_tb_ssr_tap tap;
    localparam longint BID = REFERENCE_PRICE - 100;

    function new(pbr_tb_env env);
      super.new(env);
      name = "ssr_throughput";
      tap  = new(env);
    endfunction

    task body();
      longint start, count;
      longint unsigned stalls_start, stalls_end, records_start, records_end;
      longint unsigned shorts[2];
      longint unsigned short_rejects, short_approvals;
      bit quote_next;
      real rate;
      pbr_tb_frame sent[$];
      tap.start();
      env.reference_driver.gap_percent = 0;
      env.set_account_risk(1, admitted * 10 * REFERENCE_PRICE, 64'd1 << 40, 64'd1 << 40);
      env.send_quote(0, 1, BID);
      env.wait_quiet(40);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      start = env.sys.cycle;
      env.scoreboard.window_start = start + 200;
      env.scoreboard.window_end = start + 200 + longint'(window);

      // Even ports buy, odd ports sell short above the bid and at it
      while (env.sys.cycle < start + longint'(window) + 400) begin
        if (env.sys.cycle == start + 200) begin
          stalls_start  = tap.ref_stalls;
          records_start = tap.records_accepted;
        end
        if (env.sys.cycle == start + 200 + longint'(window)) begin
          stalls_end  = tap.ref_stalls;
          records_end = tap.records_accepted;
        end
        foreach (env.ports[p]) begin
          if (env.ports[p].queue.size() < 3) begin
            pbr_tb_frame frame;
            bit buy = (p % 2 == 0) && N_PORTS > 1;
            bit at_bid = shorts[0] % 2 == 1;
            frame = order(p, p % N_SESSIONS, 1, 0, buy ? SIDE_BUY : SIDE_SHORT, 10,
                          (!buy && at_bid) ? BID : REFERENCE_PRICE);
            env.ports[p].send(frame);
            if (!buy) begin
              shorts[0]++;
              if (sent.size() < 2000) sent.push_back(frame);
            end
          end
        end

        // A quote and a last sale of the symbol in turn, one per cycle
        while (env.reference_driver.pending_count() < 2) begin
          if (quote_next) env.send_quote(0, 1, BID);
          else env.send_reference(0, REFERENCE_BPS, REFERENCE_PRICE);
          quote_next = !quote_next;
        end
        if ((env.sys.cycle - start) % 997 == 0)
          env.send_report(REPORT_ACK_NEW, $urandom_range(N_PORTS - 1), $urandom_range(50, 1));
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.wait_quiet(64);
      count = env.scoreboard.window_count;
      rate  = real'(count) / real'(window);
      foreach (sent[k])
        if (sent[k].seq >= 0 && tap.fail_of.exists(sent[k].seq)) begin
          if (tap.fail_of[sent[k].seq][CHK_SHORT_SALE]) short_rejects++;
          else if (tap.fail_of[sent[k].seq] == 0) short_approvals++;
        end
      $display("ssr_throughput: %0d responses in %0d cycles, %0.3f decisions per cycle on %0d ports, %0d sells short",
               count, window, rate, N_PORTS, shorts[0]);
      $display("ssr_throughput: %0d reference records accepted in the window, s_ref_tready low %0d cycles",
               records_end - records_start, stalls_end - stalls_start);
      $display("ssr_throughput: of the first %0d sells short, %0d approved and %0d rejected for SHORT_SALE",
               sent.size(), short_approvals, short_rejects);
      if (N_PORTS >= 8 && rate < 0.95)
        env.control_error($sformatf("ssr_throughput %0.3f below the 0.95 target", rate));
      if (stalls_end != stalls_start)
        env.control_error($sformatf("ssr_throughput: s_ref_tready low %0d cycles in the window",
                                    stalls_end - stalls_start));
      if (short_rejects == 0 || short_approvals == 0)
        env.control_error("ssr_throughput: sells short must be both approved and rejected");
      live.delete();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ssr_latency: the latency test with the restriction on
  // ---------------------------------------------------------------------------
  class pbr_tb_test_ssr_latency extends pbr_tb_test_latency;
    pbr_tb_ssr_tap tap;
    localparam longint BID = REFERENCE_PRICE - 100;

    function new(pbr_tb_env env);
      super.new(env);
      name = "ssr_latency";
      tap  = new(env);
      min_decisions = 24;
    endfunction

    task expect_bitmap(pbr_tb_frame frame, logic [31:0] expected, string what);
      if (frame.seq < 0 || !tap.fail_of.exists(frame.seq) || tap.fail_of[frame.seq] !== expected)
        env.control_error($sformatf("ssr_latency: %s was not decided as expected", what));
    endtask

    task body();
      logic [31:0] short_bit = 32'h1 << CHK_SHORT_SALE;
      pbr_tb_frame above, at_bid, lower, higher, cancel, no_bid_sale;
      tap.start();
      env.send_quote(0, 1, BID);
      env.send_quote(1, 1, 0);
      env.wait_quiet(40);
      env.scoreboard.measure_latency = 1;

      // Sells short approved and rejected, and their replaces and cancel
      above = order(0, 0, 1, 0, SIDE_SHORT, 10, REFERENCE_PRICE);
      send_wait(above, 40);
      at_bid = order(0, 0, 1, 0, SIDE_SHORT, 10, BID);
      send_wait(at_bid, 40);
      lower = follow_up(above, MSG_REPLACE, 20, BID - 100);
      send_wait(lower, 40);
      higher = follow_up(above, MSG_REPLACE, 20, REFERENCE_PRICE + 100);
      send_wait(higher, 40);
      cancel = follow_up(above, MSG_CANCEL, 0, 0);
      send_wait(cancel, 40);
      no_bid_sale = order(0, 0, 1, 1, SIDE_SHORT, 10, REFERENCE_PRICE);
      send_wait(no_bid_sale, 40);
      expect_bitmap(above, 0, "sell short above the bid");
      expect_bitmap(at_bid, short_bit, "sell short at the bid");
      expect_bitmap(lower, short_bit, "replace below the bid");
      expect_bitmap(higher, 0, "replace above the bid");
      expect_bitmap(cancel, 0, "cancel of a sell short");
      expect_bitmap(no_bid_sale, short_bit, "sell short without a bid");
      super.body();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection of the short-sale tests by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test ssr_test(string name, pbr_tb_env env);
    pbr_tb_test_ssr_price test_ssr_price;
    pbr_tb_test_ssr_exempt test_ssr_exempt;
    pbr_tb_test_ssr_no_bid test_ssr_no_bid;
    pbr_tb_test_ssr_wide_bid test_ssr_wide_bid;
    pbr_tb_test_ssr_race test_ssr_race;
    pbr_tb_test_ssr_invalidate test_ssr_invalidate;
    pbr_tb_test_ssr_permission test_ssr_permission;
    pbr_tb_test_ssr_reset test_ssr_reset;
    pbr_tb_test_ssr_reinsert test_ssr_reinsert;
    pbr_tb_test_ssr_insert_stream test_ssr_insert_stream;
    pbr_tb_test_ssr_dropped test_ssr_dropped;
    pbr_tb_test_ssr_throughput test_ssr_throughput;
    pbr_tb_test_ssr_latency test_ssr_latency;
    case (name)
      "ssr_price": begin
        test_ssr_price = new(env);
        return test_ssr_price;
      end
      "ssr_exempt": begin
        test_ssr_exempt = new(env);
        return test_ssr_exempt;
      end
      "ssr_no_bid": begin
        test_ssr_no_bid = new(env);
        return test_ssr_no_bid;
      end
      "ssr_wide_bid": begin
        test_ssr_wide_bid = new(env);
        return test_ssr_wide_bid;
      end
      "ssr_race": begin
        test_ssr_race = new(env);
        return test_ssr_race;
      end
      "ssr_permission": begin
        test_ssr_permission = new(env);
        return test_ssr_permission;
      end
      "ssr_invalidate": begin
        test_ssr_invalidate = new(env);
        return test_ssr_invalidate;
      end
      "ssr_reset": begin
        test_ssr_reset = new(env);
        return test_ssr_reset;
      end
      "ssr_reinsert": begin
        test_ssr_reinsert = new(env);
        return test_ssr_reinsert;
      end
      "ssr_insert_stream": begin
        test_ssr_insert_stream = new(env);
        return test_ssr_insert_stream;
      end
      "ssr_dropped": begin
        test_ssr_dropped = new(env);
        return test_ssr_dropped;
      end
      "ssr_throughput": begin
        test_ssr_throughput = new(env);
        return test_ssr_throughput;
      end
      "ssr_latency": begin
        test_ssr_latency = new(env);
        return test_ssr_latency;
      end
      default: return null;
    endcase
  endfunction
