// =============================================================================
// pbr_tb_report_tests.svh : malformed execution report tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // rpt_malformed: malformed reports among live orders and their reports
  // ---------------------------------------------------------------------------
  class pbr_tb_test_rpt_malformed extends pbr_tb_test;
    localparam int unsigned ROLE_PLAIN = 0;
    localparam int unsigned ROLE_REPLACING = 1;
    localparam int unsigned ROLE_CANCELLING = 2;
    localparam int unsigned ROLES = 3;
    localparam longint ORDER_QUANTITY = 100;
    localparam longint GROWN_QUANTITY = 150;
    localparam longint PARTIAL_FILL = 10;

    pbr_tb_frame     resting          [N_PORTS][ROLES];
    pbr_tb_frame     extras           [$];
    pbr_tb_report    batch            [$];
    int unsigned     malformed_sent;
    int unsigned     reports_sent;
    longint unsigned malformed_records;
    longint unsigned report_records;
    longint unsigned stray_beats;
    bit              watching;

    function new(pbr_tb_env env);
      super.new(env, "rpt_malformed");
      min_decisions = 6 * N_PORTS;
      min_reports   = 90;
    endfunction

    // Live orders
    function int unsigned account_of(int unsigned port);
      return 1 + port % 3;
    endfunction

    function pbr_tb_frame target(int unsigned port, int unsigned role);
      return resting[port % N_PORTS][role];
    endfunction

    // Role whose state a report of this type would change, judged on the
    // low three bits in case the type is cut short
    static function int unsigned role_for(int unsigned kind);
      case (kind % 8)
        REPORT_ACK_REPLACE, REPORT_REJECT_REPLACE: return ROLE_REPLACING;
        REPORT_REJECT_CANCEL:                      return ROLE_CANCELLING;
        default:                                   return ROLE_PLAIN;
      endcase
    endfunction

    // Report builders
    function pbr_tb_report build(int unsigned kind, int unsigned port, logic [31:0] client_order_id,
                                 logic [31:0] quantity, bit malformed, bit ignored = 0);
      pbr_tb_report report = new();
      report.kind = kind;
      report.port = port;
      report.client_order_id = client_order_id;
      report.quantity = quantity;
      if (ignored) begin
        report.ignored_middle = 16'hA55A;
        report.ignored_top    = 32'hC3C3_3C3C;
      end
      if (report.malformed() != malformed)
        env.control_error($sformatf("rpt_malformed: %s built as malformed %0d, model says %0d",
                                    report.describe(), malformed, report.malformed()));
      return report;
    endfunction

    function void add(int unsigned kind, int unsigned port, logic [31:0] client_order_id,
                      logic [31:0] quantity, bit malformed, bit ignored = 0);
      batch.push_back(build(kind, port, client_order_id, quantity, malformed, ignored));
      if (malformed) malformed_sent++;
    endfunction

    // One report of each malformed kind, each naming a live order that the
    // port or type would alias to if either field were cut to its width
    function void add_malformed();
      int unsigned undefined[] = '{0, 8, 9, 10, 11, 12, 13, 14, 15, 16, 'h7F, 'h80, 'h83, 'hFE,
                                   'hFF};
      int unsigned wide_ports[] = '{N_PORTS, N_PORTS + 1, 255};

      // Undefined types
      foreach (undefined[i]) begin
        int unsigned port = i % N_PORTS;
        pbr_tb_frame order = target(port, role_for(undefined[i]));
        add(undefined[i], port, order.client_order_id(), 7, 1, i % 2 == 0);
      end

      // Defined types on a port the build does not have
      foreach (wide_ports[i])
        for (int unsigned kind = 1; kind <= 7; kind++) begin
          pbr_tb_frame order = target(wide_ports[i], role_for(kind));
          add(kind, wide_ports[i], order.client_order_id(), 5, 1, kind % 2 == 0);
        end

      // Fill quantities outside 1 to 2^QTY_W - 1
      for (int unsigned port = 0; port < N_PORTS; port++)
        add(REPORT_FILL, port, target(port, ROLE_PLAIN).client_order_id(), 0, 1, port % 2 == 1);
      if (QTY_W < 32) begin
        pbr_tb_frame order = target(0, ROLE_PLAIN);
        add(REPORT_FILL, 0, order.client_order_id(), 32'(64'd1 << QTY_W), 1);
        add(REPORT_FILL, 0, order.client_order_id(), 32'(64'd1 << QTY_W) + 5, 1, 1);
        add(REPORT_FILL, 0, order.client_order_id(), '1, 1);
      end

      // Several causes at once
      add(0, 255, target(255, ROLE_PLAIN).client_order_id(), 0, 1);
      add(REPORT_FILL, N_PORTS, target(N_PORTS, ROLE_PLAIN).client_order_id(), 0, 1, 1);
      add('hFF, 255, target(255, ROLE_CANCELLING).client_order_id(), '1, 1);
    endfunction

    // Reports that are not malformed although a field looks like it
    function void add_near_misses();
      pbr_tb_frame order = target(0, ROLE_PLAIN);
      add(REPORT_ACK_NEW, 0, order.client_order_id(), 0, 0, 1);
      add(REPORT_ACK_NEW, 0, order.client_order_id(), '1, 0);
      add(REPORT_REJECT_CANCEL, 0, order.client_order_id(), 0, 0);
      add(REPORT_CANCEL_CONFIRM, N_PORTS - 1, 32'hFFFF_FF00, 0, 0, 1);
      add(REPORT_FILL, 0, 32'hFFFF_FF01, 32'((64'd1 << QTY_W) - 1), 0);
      add(REPORT_FILL, N_PORTS - 1, 32'hFFFF_FF02, 1, 0, 1);
    endfunction

    // Shuffles the batch and queues it back to back
    function void send_batch();
      for (int i = batch.size() - 1; i > 0; i--) begin
        int unsigned j = $urandom_range(i);
        pbr_tb_report swap = batch[i];
        batch[i] = batch[j];
        batch[j] = swap;
      end
      foreach (batch[i]) env.report_driver.reports.push_back(batch[i]);
      reports_sent += batch.size();
      batch.delete();
    endfunction

    // ---------------------------------------------------------------------------
    // Output taps
    // ---------------------------------------------------------------------------
    task watch_outputs();
      forever begin
        @(posedge env.sys.clk);
        if (!watching || env.sys.rst_n !== 1'b1) continue;
        foreach (env.response_monitors[p])
          if (env.response_monitors[p].vif.valid === 1'b1) stray_beats++;
        foreach (env.session_monitors[s])
          if (env.session_monitors[s].vif.valid === 1'b1) stray_beats++;
      end
    endtask

    task watch_audit();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1 &&
            vif.data[7:0] == AUD_REPORT) begin
          report_records++;
          if (vif.data[488+:2] == 2'(REPORT_OUTCOME_MALFORMED)) malformed_records++;
        end
      end
    endtask

    // ---------------------------------------------------------------------------
    // Checks against the test's own tally
    // ---------------------------------------------------------------------------
    task check_tally(string phase);
      logic [31:0] count;
      env.wait_quiet(64);
      env.read(REG_RPT_MALFORMED, count);
      if (count !== 32'(malformed_sent))
        env.control_error($sformatf(
                          "rpt_malformed %s: RPT_MALFORMED %0d, %0d malformed sent", phase, count,
                          malformed_sent));
      if (env.model.reports_malformed != longint'(malformed_sent))
        env.control_error($sformatf("rpt_malformed %s: model counts %0d malformed, %0d sent", phase,
                                    env.model.reports_malformed, malformed_sent));
      if (AUDIT_EN && (malformed_records != longint'(malformed_sent) ||
                       report_records != longint'(reports_sent)))
        env.control_error($sformatf(
                          "rpt_malformed %s: %0d report records, %0d malformed, for %0d reports, %0d malformed",
                          phase,
                          report_records,
                          malformed_records,
                          reports_sent,
                          malformed_sent
                          ));
      env.check_counters();
    endtask

    task check_book();
      foreach (resting[p, r]) env.check_order(p, resting[p][r].client_order_id());
      for (int unsigned a = 1; a <= 3 && a < N_ACCOUNTS; a++) begin
        env.check_account(a);
        env.check_pair(a, key_of(0));
        env.check_pair(a, key_of(1));
      end
    endtask

    // ---------------------------------------------------------------------------
    // Body
    // ---------------------------------------------------------------------------
    task body();
      fork
        watch_outputs();
      join_none
      if (AUDIT_EN) begin
        fork
          watch_audit();
        join_none
      end

      // Three live orders per port: plain, replace pending and cancel pending
      for (int unsigned p = 0; p < N_PORTS; p++)
        for (int unsigned r = 0; r < ROLES; r++) begin
          resting[p][r] = order(p, p % N_SESSIONS, account_of(p), r % 2,
                                (r == ROLE_CANCELLING) ? SIDE_SELL : SIDE_BUY, ORDER_QUANTITY,
                                REFERENCE_PRICE);
          send(resting[p][r]);
        end
      env.wait_quiet(32);
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        send(follow_up(resting[p][ROLE_REPLACING], MSG_REPLACE, GROWN_QUANTITY,
                       REFERENCE_PRICE + 1000));
        send(follow_up(resting[p][ROLE_CANCELLING], MSG_CANCEL, 0, 0));
      end
      env.wait_quiet(32);
      check_book();

      // Malformed reports alone: no response or session beat may appear
      env.report_driver.gap_percent = 0;
      add_malformed();
      send_batch();
      watching = 1;
      env.wait_quiet(64);
      watching = 0;
      if (stray_beats != 0)
        env.control_error($sformatf(
                          "rpt_malformed: %0d response or session beats from malformed reports",
                          stray_beats));
      check_tally("alone");
      check_book();

      // Malformed reports among well-formed reports and new orders
      add_malformed();
      add_near_misses();
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        add(REPORT_ACK_NEW, p, target(p, ROLE_PLAIN).client_order_id(), 0, 0);
        add(REPORT_FILL, p, target(p, ROLE_PLAIN).client_order_id(), 32'(PARTIAL_FILL), 0, 1);
        add(REPORT_FILL, p, target(p, ROLE_REPLACING).client_order_id(), 32'(PARTIAL_FILL), 0);
      end
      send_batch();
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        pbr_tb_frame extra = order(p, p % N_SESSIONS, account_of(p), 1, SIDE_BUY, 20,
                                   REFERENCE_PRICE);
        send(extra);
        send(follow_up(extra, MSG_CANCEL, 0, 0));
        extras.push_back(extra);
      end
      env.wait_quiet(64);
      foreach (extras[i]) begin
        env.send_report(REPORT_CANCEL_CONFIRM, extras[i].port, extras[i].client_order_id());
        reports_sent++;
      end
      check_tally("mixed");
      check_book();

      // The same while the audit stream stalls
      if (AUDIT_EN) begin
        env.audit_monitor.sink.mode = READY_RANDOM;
        env.audit_monitor.sink.ready_percent = 30;
        add_malformed();
        for (int unsigned p = 0; p < N_PORTS; p++)
          add(REPORT_ACK_NEW, p, target(p, ROLE_CANCELLING).client_order_id(), 0, 0);
        send_batch();
        env.wait_quiet(64);
        env.audit_monitor.sink.mode = READY_ALWAYS;
        check_tally("stalled");
      end

      // Every order still answers as the model says
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        send(follow_up(resting[p][ROLE_PLAIN], MSG_CANCEL, 0, 0));
        env.send_report(REPORT_ACK_REPLACE, p, resting[p][ROLE_REPLACING].client_order_id());
        env.send_report(REPORT_REJECT_CANCEL, p, resting[p][ROLE_CANCELLING].client_order_id());
        reports_sent += 2;
      end
      env.wait_quiet(32);
      check_book();
      for (int unsigned p = 0; p < N_PORTS; p++) begin
        env.send_report(REPORT_CANCEL_CONFIRM, p, resting[p][ROLE_PLAIN].client_order_id());
        env.send_report(REPORT_FILL, p, resting[p][ROLE_REPLACING].client_order_id(),
                        32'(GROWN_QUANTITY - PARTIAL_FILL));
        env.send_report(REPORT_FILL, p, resting[p][ROLE_CANCELLING].client_order_id(),
                        32'(ORDER_QUANTITY));
        reports_sent += 3;
      end
      env.wait_quiet(32);
      check_book();
      foreach (resting[p, r])
        if (env.model.orders.exists(pbr_tb_model::order_key(p, resting[p][r].client_order_id())))
          env.control_error($sformatf("rpt_malformed: order %0d/%0d still live after its last report",
                                      p, resting[p][r].client_order_id()));
      for (int unsigned p = 0; p < N_PORTS; p++)
        send(follow_up(resting[p][ROLE_CANCELLING], MSG_CANCEL, 0, 0));
      check_tally("end");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test report_test(string name, pbr_tb_env env);
    pbr_tb_test_rpt_malformed test_rpt_malformed;
    case (name)
      "rpt_malformed": begin
        test_rpt_malformed = new(env);
        return test_rpt_malformed;
      end
      default: return null;
    endcase
  endfunction
