// =============================================================================
// tb_audit.sv : audit generator test with credits and generated cancels
// =============================================================================

module tb_audit;

  import pbr_pkg::*;

  localparam int unsigned PIPE_CYCLES = 8;
  localparam longint WATCHDOG_CYCLES = 200000;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(verdict_t)) verdict_c ();
  pbr_chan_if #(.T(audit_evt_t)) evt_c ();

  logic                     verdict_valid;
  verdict_t                 verdict_data;
  logic                     evt_valid;
  audit_evt_t               evt_data;
  logic                     m_tvalid;
  logic                     m_tready;
  logic       [AUDIT_W-1:0] m_tdata;
  logic                     audit_credit;

  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;
  assign verdict_c.ready = 1'b1;
  assign evt_c.valid     = evt_valid;
  assign evt_c.data      = evt_data;

  pbr_audit dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .verdict     (verdict_c),
      .evt         (evt_c),
      .m_tvalid    (m_tvalid),
      .m_tready    (m_tready),
      .m_tdata     (m_tdata),
      .audit_credit(audit_credit)
  );

  // ---------------------------------------------------------------------------
  // Expected records
  // ---------------------------------------------------------------------------
  // A decision or report record is checked on its header lane, and a
  // generated-cancel record on every bit, from the interface tables
  typedef struct {
    bit                 full;
    logic [AUDIT_W-1:0] record;
  } expect_t;

  expect_t                 expected       [          $];
  logic        [SEQ_W-1:0] expected_events[          $];
  verdict_t                pipe           [PIPE_CYCLES];
  logic                    pipe_valid     [PIPE_CYCLES];

  int unsigned             credits;
  int unsigned             seq;
  int unsigned             errors;
  int unsigned             records_in;
  int unsigned             records_out;
  int unsigned             gen_recorded;
  int unsigned             gen_dropped;
  int unsigned             probes;
  int unsigned             events_out;
  int unsigned             owed_seen;
  int unsigned             issue_percent;
  int unsigned             ready_percent;
  int unsigned             event_percent;
  bit                      issuing;

  function automatic logic [AUDIT_W-1:0] gen_record(input verdict_t v);
    logic [AUDIT_W-1:0] r;
    r             = '0;
    r[7:0]        = 8'h06;
    r[15:8]       = 8'h02;
    r[23:16]      = 8'(v.port);
    r[31:24]      = 8'(v.session);
    r[63:32]      = v.seq;
    r[127:64]     = v.now;
    r[128+:5]     = v.cancel_scope;
    r[128+32+:16] = 16'(v.account);
    r[128+48+:8]  = 8'(v.side);
    r[128+63]     = 1'b1;
    r[192+:64]    = v.sym_key;
    r[256+:32]    = v.coid;
    r[448+32+:12] = 12'(v.trader);
    r[448+58+:6]  = 6'(v.firm);
    return r;
  endfunction

  function automatic logic [63:0] header(input verdict_t v);
    logic [63:0] h;
    logic        report;
    report   = (v.kind == OP_REPORT);
    h        = '0;
    h[7:0]   = report ? 8'h02 : 8'h01;
    h[15:8]  = report ? 8'(v.rpt) : 8'(v.kind);
    h[23:16] = 8'(v.port);
    h[31:24] = 8'(v.session);
    h[63:32] = v.seq;
    return h;
  endfunction

  // Random op as the sequencer would issue it, with its credit taken
  function automatic verdict_t next_op(output bit credited);
    verdict_t v;
    int unsigned pick;
    v           = verdict_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    v.seq       = SEQ_W'(seq);
    v.now       = {$urandom, $urandom};
    v.port      = PORT_W'($urandom_range(N_PORTS - 1));
    v.session   = SESSION_W'($urandom_range(N_SESSIONS - 1));
    v.account   = ACCOUNT_W'($urandom_range(N_ACCOUNTS - 1));
    v.trader    = TRADER_W'($urandom_range(N_TRADERS - 1));
    v.firm      = FIRM_W'($urandom_range(N_FIRMS - 1));
    v.side      = side_e'($urandom_range(2));
    v.generated = 1'b0;
    pick        = $urandom_range(99);
    credited    = 1'b1;
    if (pick < 30) begin
      v.kind = op_kind_e'($urandom_range(4, 1));
    end else if (pick < 45) begin
      v.kind = OP_REPORT;
      v.rpt  = rpt_kind_e'($urandom_range(7, 1));
    end else if (pick < 80) begin
      v.kind         = OP_CANCEL;
      v.generated    = 1'b1;
      v.approve      = 1'($urandom_range(1));
      v.gen_outcome  = v.approve ? GEN_SENT : gen_outcome_e'($urandom_range(4, 1));
      v.cancel_scope = kill_kind_map_t'($urandom_range(31, 1));
    end else if (pick < 92) begin
      v.kind   = OP_PROBE;
      credited = 1'b0;
    end else begin
      v.kind   = OP_CONTROL;
      credited = 1'b0;
    end
    return v;
  endfunction

  function automatic void fail(input string text);
    $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer, pipeline and stream monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      verdict_valid <= 1'b0;
      evt_valid     <= 1'b0;
      m_tready      <= 1'b0;
      for (int i = 0; i < PIPE_CYCLES; i++) pipe_valid[i] = 1'b0;
    end else begin
      // Credits back
      if (audit_credit) begin
        credits++;
        if (credits > AUDIT_DEPTH) fail("more audit credits returned than taken");
      end
      if (dut.owed != '0) owed_seen++;

      // Stream
      if (m_tvalid && m_tready) begin
        if (m_tdata[7:0] == AUD_KILL) begin
          if (expected_events.size() == 0 || m_tdata[63:32] != expected_events[0]) begin
            fail($sformatf("unexpected event record %h", m_tdata[63:0]));
          end else begin
            void'(expected_events.pop_front());
          end
          events_out++;
        end else if (expected.size() == 0) begin
          fail($sformatf("record with none expected: %h", m_tdata[63:0]));
        end else begin
          expect_t e;
          e = expected.pop_front();
          if (e.full ? (m_tdata != e.record) : (m_tdata[63:0] != e.record[63:0])) begin
            fail($sformatf("record %h, expected %h", m_tdata[63:0], e.record[63:0]));
            if (e.full) begin
              for (int lane = 0; lane < AUDIT_W / 64; lane++) begin
                if (m_tdata[64*lane+:64] != e.record[64*lane+:64]) begin
                  $display("  lane %0d: %h expected %h", lane, m_tdata[64*lane+:64],
                           e.record[64*lane+:64]);
                end
              end
            end
          end
          records_out++;
        end
      end

      // Verdicts leave the pipeline
      verdict_valid <= pipe_valid[PIPE_CYCLES-1];
      verdict_data  <= pipe[PIPE_CYCLES-1];
      if (pipe_valid[PIPE_CYCLES-1]) begin
        verdict_t v;
        v = pipe[PIPE_CYCLES-1];
        if (v.generated && v.kind == OP_CANCEL) begin
          if (v.approve) begin
            expected.push_back('{full: 1'b1, record: gen_record(v)});
            gen_recorded++;
          end else begin
            gen_dropped++;
          end
        end else if (v.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED, OP_REPORT}) begin
          expected.push_back('{full: 1'b0, record: AUDIT_W'(header(v))});
          records_in++;
        end
      end
      for (int i = PIPE_CYCLES - 1; i > 0; i--) begin
        pipe[i]       = pipe[i-1];
        pipe_valid[i] = pipe_valid[i-1];
      end

      // Issue
      pipe_valid[0] = 1'b0;
      if (issuing && $urandom_range(99) < issue_percent) begin
        verdict_t v;
        bit       credited;
        v = next_op(credited);
        if (!credited || credits != 0) begin
          if (credited) credits--;
          if (v.kind == OP_PROBE) probes++;
          pipe[0]       = v;
          pipe_valid[0] = 1'b1;
          seq++;
        end
      end

      // Kill events, which take no credit
      if (!evt_valid || evt_c.ready) begin
        evt_valid <= 1'b0;
        if (issuing && $urandom_range(999) < event_percent) begin
          audit_evt_t e;
          e           = '0;
          e.kind      = AUD_KILL;
          e.seq_first = SEQ_W'($urandom);
          e.now       = {$urandom, $urandom};
          evt_valid <= 1'b1;
          evt_data  <= e;
          expected_events.push_back(e.seq_first);
        end
      end

      m_tready <= ($urandom_range(99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    expected_events.delete();
    credits = AUDIT_DEPTH;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_phase(input int unsigned issue_setting, input int unsigned ready_setting,
                           input int unsigned length);
    issue_percent = issue_setting;
    ready_percent = ready_setting;
    repeat (length) @(posedge clk);
  endtask

  initial begin
    rst_n         = 1'b0;
    cycle         = 0;
    credits       = AUDIT_DEPTH;
    seq           = 0;
    errors        = 0;
    records_in    = 0;
    records_out   = 0;
    gen_recorded  = 0;
    gen_dropped   = 0;
    probes        = 0;
    events_out    = 0;
    owed_seen     = 0;
    issue_percent = 0;
    ready_percent = 0;
    event_percent = 5;
    issuing       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    issuing = 1'b1;

    run_phase(100, 100, 3000);
    run_phase(100, 60, 3000);
    run_phase(50, 100, 3000);
    run_phase(100, 20, 3000);
    reset_mid_traffic();
    run_phase(100, 90, 3000);
    run_phase(70, 50, 3000);

    // Drain
    issuing = 1'b0;
    ready_percent = 100;
    repeat (200) @(posedge clk);

    if (credits != AUDIT_DEPTH)
      fail($sformatf("%0d audit credits not returned", AUDIT_DEPTH - credits));
    if (expected.size() != 0 || expected_events.size() != 0) begin
      fail($sformatf(
           "%0d records and %0d events never left", expected.size(), expected_events.size()));
    end
    if (gen_recorded == 0 || gen_dropped == 0 || probes == 0 || owed_seen == 0 || events_out == 0)
    begin
      fail("generated cancels, dropped cancels, probes, owed credits or events were not all seen");
    end
    $display(
        "tb_audit: %0d records, %0d generated-cancel records, %0d generated cancels without one, %0d probes, %0d events, %0d cycles with credits owed",
        records_out, gen_recorded, gen_dropped, probes, events_out, owed_seen);
    if (errors == 0) $display("TEST PASSED tb_audit");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

endmodule
