// =============================================================================
// pbr_tb_reset_tests.svh : port behaviour at the edges of a reset
// =============================================================================

  // ---------------------------------------------------------------------------
  // reset_edge: reset lands with every stream busy and every output held,
  // then every input is offered in the first cycle after it
  // ---------------------------------------------------------------------------
  class pbr_tb_test_reset_edge extends pbr_tb_test;
    localparam reg_addr_t HELD_WRITE_ADDR = REG_SHADOW0 + 16'(4 * 15);
    localparam reg_addr_t FIRST_WRITE_ADDR = REG_SHADOW0 + 16'(4 * 14);
    localparam int unsigned HOLD_WAIT = 64;

    virtual pbr_tb_axil_if axil;
    int unsigned           patterns = 4;
    pbr_tb_frame           recent[$];
    bit                    next_quote;

    // Reference records of one kind alone in the last cycles before a
    // reset, so that each kind is caught by some reset
    bit                    steer;
    bit                    steer_quote;

    // What the resets caught, over every pattern
    int unsigned           orders_offered;
    int unsigned           frames_cut;
    int unsigned           quotes_offered;
    int unsigned           last_sales_offered;
    int unsigned           reports_offered;
    int unsigned           responses_held;
    int unsigned           sessions_held;
    int unsigned           audits_held;
    int unsigned           writes_held;
    int unsigned           reads_held;

    function new(pbr_tb_env env);
      super.new(env, "reset_edge");
      min_decisions = 50;
      axil = env.axil.vif;
      void'($value$plusargs("PATTERNS=%d", patterns));
    endfunction

    // -------------------------------------------------------------------------
    // Configuration and traffic
    // -------------------------------------------------------------------------
    task restore();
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

    static function bit held(virtual pbr_tb_axis_if vif);
      return vif.valid === 1'b1 && vif.ready !== 1'b1;
    endfunction

    function void set_sinks(ready_mode_e mode);
      foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = mode;
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = mode;
      env.audit_monitor.sink.mode = mode;
    endfunction

    // Orders, cancels, fills and both kinds of reference record, with every
    // input kept busy
    function void top_up();
      foreach (env.ports[p])
      if (env.ports[p].queue.size() < 2) begin
        pbr_tb_frame frame;
        if (recent.size() > 0 && $urandom_range(4) == 0)
          frame = follow_up(recent[$urandom_range(recent.size() - 1)], MSG_CANCEL, 0, 0);
        else
          frame = order(p, $urandom_range(N_SESSIONS - 1), 1, $urandom_range(1),
                        ($urandom_range(1) == 1) ? SIDE_BUY : SIDE_SELL, 10, REFERENCE_PRICE);
        send(frame);
        if (frame.message_type() == MSG_NEW) recent.push_back(frame);
        if (recent.size() > 32) void'(recent.pop_front());
      end
      if (env.report_driver.reports.size() < 2 && recent.size() > 0) begin
        pbr_tb_frame target = recent[$urandom_range(recent.size() - 1)];
        env.send_report(REPORT_FILL, target.port, target.client_order_id(), 1);
      end
      if (env.reference_driver.updates.size() < 2) begin
        if (steer) next_quote = steer_quote;
        if (next_quote) env.send_quote(1, 0, 0);
        else env.send_reference(1, REFERENCE_BPS, REFERENCE_PRICE);
        next_quote = !next_quote;
      end
    endfunction

    task traffic(int unsigned cycles);
      repeat (cycles) begin
        top_up();
        env.cycles(1);
      end
    endtask

    // -------------------------------------------------------------------------
    // AXI4-Lite accesses driven here, so that responses can be held
    // -------------------------------------------------------------------------
    // Offers a write, a read or both with bready and rready low, and returns
    // once each response offered is valid or the wait runs out. The slave may
    // take them in any order, or one at a time.
    task hold_access(bit do_write, bit do_read);
      bit aw_done = 0;
      bit w_done = 0;
      bit ar_done = 0;
      bit write_held = 0;
      bit read_held = 0;
      axil.awvalid <= do_write;
      axil.awaddr  <= HELD_WRITE_ADDR;
      axil.wvalid  <= do_write;
      axil.wdata   <= $urandom();
      axil.wstrb   <= 4'hF;
      axil.bready  <= 1'b0;
      axil.arvalid <= do_read;
      axil.araddr  <= REG_VERSION;
      axil.rready  <= 1'b0;
      for (int unsigned wait_cycles = 0; wait_cycles < HOLD_WAIT; wait_cycles++) begin
        @(posedge env.sys.clk);
        if (do_write && !aw_done && axil.awready === 1'b1) begin
          aw_done = 1;
          axil.awvalid <= 1'b0;
        end
        if (do_write && !w_done && axil.wready === 1'b1) begin
          w_done = 1;
          axil.wvalid <= 1'b0;
        end
        if (do_read && !ar_done && axil.arready === 1'b1) begin
          ar_done = 1;
          axil.arvalid <= 1'b0;
        end
        write_held = do_write && axil.bvalid === 1'b1;
        read_held  = do_read && axil.rvalid === 1'b1;
        if (write_held == do_write && read_held == do_read) break;
      end
    endtask

    // The read and the write of the first cycle after reset. Each response
    // comes in a later cycle than the handshakes it answers, and during the
    // init sweep.
    task first_access(logic [31:0] value);
      bit aw_done = 0;
      bit w_done = 0;
      bit ar_done = 0;
      bit b_done = 0;
      bit r_done = 0;
      bit write_accepted = 0;
      bit read_accepted = 0;
      longint start = env.sys.cycle;
      axil.awvalid <= 1'b1;
      axil.awaddr  <= FIRST_WRITE_ADDR;
      axil.wvalid  <= 1'b1;
      axil.wdata   <= value;
      axil.wstrb   <= 4'hF;
      axil.bready  <= 1'b1;
      axil.arvalid <= 1'b1;
      axil.araddr  <= REG_ID;
      axil.rready  <= 1'b1;
      while (!b_done || !r_done) begin
        @(posedge env.sys.clk);
        if (env.sys.init_done === 1'b1) begin
          env.control_error($sformatf("access of cycle %0d not answered before init_done: %s%s",
                                      start, b_done ? "" : " write", r_done ? "" : " read"));
          break;
        end

        // Responses are judged on the handshakes of earlier cycles
        if (!b_done && axil.bvalid === 1'b1) begin
          if (!write_accepted)
            env.control_error("s_axil_bvalid with no write accepted since reset");
          else if (axil.bresp !== AXI_OKAY)
            env.control_error($sformatf("write of the first cycle after reset answered %0d",
                                        axil.bresp));
          b_done = 1;
          axil.bready <= 1'b0;
        end
        if (!r_done && axil.rvalid === 1'b1) begin
          if (!read_accepted)
            env.control_error("s_axil_rvalid with no read accepted since reset");
          else if (axil.rdata !== ID_VALUE || axil.rresp !== AXI_OKAY)
            env.control_error($sformatf(
                              "ID read in the first cycle after reset gave %08h response %0d",
                              axil.rdata, axil.rresp));
          r_done = 1;
          axil.rready <= 1'b0;
        end

        if (!aw_done && axil.awready === 1'b1) begin
          aw_done = 1;
          axil.awvalid <= 1'b0;
        end
        if (!w_done && axil.wready === 1'b1) begin
          w_done = 1;
          axil.wvalid <= 1'b0;
        end
        if (!ar_done && axil.arready === 1'b1) begin
          ar_done = 1;
          axil.arvalid <= 1'b0;
        end
        write_accepted = aw_done && w_done;
        read_accepted  = ar_done;
      end
      env.axil.idle();
      if (b_done && r_done)
        $display("[%0d] reset_edge: first-cycle write and read answered in %0d cycles",
                 env.sys.cycle, env.sys.cycle - start);
    endtask

    // -------------------------------------------------------------------------
    // One reset
    // -------------------------------------------------------------------------
    // Even patterns hold the outputs for two or three cycles before reset,
    // so that the inputs still flow and a frame is cut. Odd patterns hold
    // them longer.
    task pattern(int unsigned index);
      int unsigned lead = (index % 2 == 0) ? $urandom_range(3, 2) : $urandom_range(16, 4);
      int unsigned hold = $urandom_range(8, 3);
      bit do_write = (index % 3) != 2;
      bit do_read = (index % 3) != 1;
      bit hold_done;
      longint unsigned beats_before[N_PORTS];
      longint unsigned references_before;
      longint unsigned reports_before;
      longint reset_cycle;
      longint init_cycle;
      logic [31:0] value = $urandom();
      pbr_tb_frame first[$];
      pbr_tb_report report;
      pbr_tb_ref_update update;
      string caught;

      // Traffic, then accesses held open and outputs held off
      set_sinks(READY_RANDOM);
      traffic($urandom_range(400, 100));
      env.axil.lock.get();
      hold_done = 0;
      fork
        begin
          hold_access(do_write, do_read);
          hold_done = 1;
        end
      join_none
      while (!hold_done) traffic(1);
      set_sinks(READY_NEVER);
      steer = 1;
      steer_quote = index % 4 >= 2;
      traffic(lead);
      top_up();
      steer = 0;

      // Cycle N starts here. What the outputs hold is sampled from the cycle
      // before it.
      reset_cycle = env.sys.cycle + 1;
      caught = "";
      foreach (env.response_monitors[p])
      if (held(env.response_monitors[p].vif)) begin
        responses_held++;
        caught = {caught, $sformatf(" m_resp[%0d]", p)};
      end
      foreach (env.session_monitors[s])
      if (held(env.session_monitors[s].vif)) begin
        sessions_held++;
        caught = {caught, $sformatf(" m_sess[%0d]", s)};
      end
      if (env.audit_monitor.vif.valid === 1'b1 && env.audit_monitor.vif.ready !== 1'b1) begin
        audits_held++;
        caught = {caught, " m_audit"};
      end
      if (axil.bvalid === 1'b1) begin
        writes_held++;
        caught = {caught, " bvalid"};
      end
      if (axil.rvalid === 1'b1) begin
        reads_held++;
        caught = {caught, " rvalid"};
      end
      env.in_reset = 1;
      env.sys.rst_n <= 1'b0;

      // Inputs and driver counts in the middle of cycle N, after the
      // transfers of the edge that started it
      @(negedge env.sys.clk);
      foreach (env.ports[p]) begin
        beats_before[p] = env.ports[p].beats_taken;
        if (env.ports[p].beats_accepted > 0) frames_cut++;
      end
      references_before = env.reference_driver.records_taken;
      reports_before = env.report_driver.records_taken;
      caught = {caught, " | offered:"};
      foreach (env.ports[p])
      if (env.ports[p].vif.valid === 1'b1) begin
        orders_offered++;
        caught = {caught, $sformatf(" s_order[%0d]", p)};
      end
      if (env.reference_driver.vif.valid === 1'b1) begin
        if (env.reference_driver.vif.data[REF_KIND_LSB+:REF_KIND_W] == REF_KIND_QUOTE) begin
          quotes_offered++;
          caught = {caught, " s_ref(quote)"};
        end else begin
          last_sales_offered++;
          caught = {caught, " s_ref(last sale)"};
        end
      end
      if (env.report_driver.vif.valid === 1'b1) begin
        reports_offered++;
        caught = {caught, " s_rpt"};
      end
      $display("[%0d] reset_edge pattern %0d: reset for %0d cycles from cycle %0d, held:%s",
               env.sys.cycle, index, hold, reset_cycle, caught);

      // The master drops its address and data valids from cycle N + 1, and
      // keeps bready and rready low
      @(posedge env.sys.clk);
      axil.awvalid <= 1'b0;
      axil.wvalid  <= 1'b0;
      axil.arvalid <= 1'b0;

      // The drivers offer until two cycles before reset ends, and are empty
      // by the last reset cycle
      env.cycles(hold - 3);
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.reference_driver.abort = 1;
      env.reference_driver.flush();
      env.report_driver.abort = 1;
      env.report_driver.flush();
      env.cycles(1);

      // Messages inside the block are lost with their responses
      @(negedge env.sys.clk);
      env.scoreboard.reset();
      live.delete();
      recent.delete();
      next_client_order_id.delete();

      // Shadow words read 0 after reset
      foreach (env.axil.shadow[w]) env.axil.shadow[w] = '0;

      // Offered in the first cycle after reset
      foreach (env.ports[p]) begin
        first.push_back(order(p, 0, 1, 0, SIDE_BUY, 10, REFERENCE_PRICE));
        send(first[$]);
      end
      report = new();
      report.kind = REPORT_ACK_NEW;
      report.port = 0;
      report.client_order_id = 1;
      env.report_driver.reports.push_back(report);
      update = new();
      update.index = 0;
      update.bps = REFERENCE_BPS;
      update.price = REFERENCE_PRICE;
      env.reference_driver.updates.push_back(update);
      set_sinks(READY_ALWAYS);

      // First cycle after reset. By its middle every edge sampled in reset
      // has passed, and nothing offered in it can have been taken.
      @(posedge env.sys.clk);
      env.sys.rst_n <= 1'b1;
      env.in_reset = 0;
      init_cycle = -1;
      fork
        first_access(value);
        begin
          @(negedge env.sys.clk);
          foreach (env.ports[p])
          if (env.ports[p].beats_taken != beats_before[p])
            env.control_error($sformatf("port %0d: %0d beats counted as taken in reset", p,
                                        env.ports[p].beats_taken - beats_before[p]));
          if (env.reference_driver.records_taken != references_before)
            env.control_error("reference record counted as taken in reset");
          if (env.report_driver.records_taken != reports_before)
            env.control_error("report counted as taken in reset");
          foreach (env.ports[p])
          if (env.ports[p].vif.valid !== 1'b1)
            env.control_error($sformatf("port %0d idle in the first cycle after reset", p));
          if (env.reference_driver.vif.valid !== 1'b1 || env.report_driver.vif.valid !== 1'b1)
            env.control_error("s_ref or s_rpt idle in the first cycle after reset");
          while (env.sys.init_done !== 1'b1) begin
            env.cycles(1);
            if (env.sys.cycle > reset_cycle + 2 * SWEEP_DEPTH + 1000)
              $fatal(1, "init_done never rose after the reset of cycle %0d", reset_cycle);
          end
          init_cycle = env.sys.cycle;
        end
      join
      env.axil.lock.put();

      // Inputs of the first cycle are taken only once the sweep is done
      env.wait_quiet(40);
      foreach (first[i])
      if (first[i].first_cycle < init_cycle)
        env.control_error($sformatf("port %0d: order taken in cycle %0d, init_done high from %0d",
                                    first[i].port, first[i].first_cycle, init_cycle));
      if (report.accept_cycle < init_cycle)
        env.control_error($sformatf("report taken in cycle %0d, init_done high from %0d",
                                    report.accept_cycle, init_cycle));
      if (update.accept_cycle < init_cycle)
        env.control_error($sformatf("reference record taken in cycle %0d, init_done high from %0d",
                                    update.accept_cycle, init_cycle));

      // The write held before reset is cleared with the register
      env.expect_read(FIRST_WRITE_ADDR, value, "SHADOW14 written in the first cycle after reset");
      env.expect_read(HELD_WRITE_ADDR, 32'h0, "SHADOW15 written before reset");
      restore();
    endtask

    function void expect_caught(int unsigned count, string what);
      if (count == 0) env.control_error($sformatf("no reset caught %s", what));
    endfunction

    task body();
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      env.report_driver.gap_percent = 0;
      env.reference_driver.gap_percent = 0;
      env.wait_quiet(40);
      for (int unsigned index = 0; index < patterns; index++) pattern(index);

      // Traffic after the last reset, decided against the model
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      env.report_driver.gap_percent = 50;
      env.reference_driver.gap_percent = 50;
      set_sinks(READY_RANDOM);
      traffic(300);
      set_sinks(READY_ALWAYS);

      $display("reset_edge: %0d resets, offered %0d orders (%0d in mid-frame), %0d quotes,",
               patterns, orders_offered, frames_cut, quotes_offered);
      $display("reset_edge: %0d last sales and %0d reports, held %0d responses, %0d session beats,",
               last_sales_offered, reports_offered, responses_held, sessions_held);
      $display("reset_edge: %0d audit records, %0d write and %0d read responses", audits_held,
               writes_held, reads_held);
      expect_caught(orders_offered, "an order offered");
      expect_caught(frames_cut, "an order in mid-frame");
      expect_caught(quotes_offered, "a quote offered");
      expect_caught(last_sales_offered, "a last sale offered");
      expect_caught(reports_offered, "a report offered");
      expect_caught(responses_held, "a response held");
      expect_caught(sessions_held, "a session beat held");
      if (AUDIT_EN) expect_caught(audits_held, "an audit record held");
      expect_caught(writes_held, "a write response held");
      expect_caught(reads_held, "a read response held");
    endtask
  endclass

  function automatic pbr_tb_test reset_test(string name, pbr_tb_env env);
    pbr_tb_test_reset_edge test_reset_edge;
    if (name != "reset_edge") return null;
    test_reset_edge = new(env);
    return test_reset_edge;
  endfunction
