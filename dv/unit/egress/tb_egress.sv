// =============================================================================
// tb_egress.sv : egress switch test with random verdicts and backpressure
// =============================================================================

// The proof's buffer depth is also run here, from its own file list
`ifndef TB_EGRESS_BUFFER_BEATS
`define TB_EGRESS_BUFFER_BEATS PAYLOAD_BEATS
`endif

module tb_egress;

  import pbr_pkg::*;

  `include "egress_model.sv"

  localparam longint WATCHDOG_CYCLES = 400000;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(beat_t)) payload_c[N_PORTS] ();
  pbr_chan_if #(.T(verdict_t)) verdict_c ();

  logic     [N_SESSIONS-1:0]                  m_tvalid;
  logic     [N_SESSIONS-1:0]                  m_tready;
  logic     [N_SESSIONS-1:0][     AXIS_W-1:0] m_tdata;
  logic     [N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_tkeep;
  logic     [N_SESSIONS-1:0]                  m_tlast;
  logic     [N_SESSIONS-1:0][      TID_W-1:0] m_tid;

  logic     [   N_PORTS-1:0]                  payload_valid;
  logic     [   N_PORTS-1:0]                  payload_ready;
  beat_t                                      payload_data  [N_PORTS];
  logic                                       verdict_valid;
  verdict_t                                   verdict_data;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_payload
    assign payload_c[p].valid = payload_valid[p];
    assign payload_c[p].data  = payload_data[p];
    assign payload_ready[p]   = payload_c[p].ready;
  end

  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;
  assign verdict_c.ready = 1'b1;

  pbr_egress #(
      .BUFFER_BEATS(`TB_EGRESS_BUFFER_BEATS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .payload (payload_c),
      .verdict (verdict_c),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata (m_tdata),
      .m_tkeep (m_tkeep),
      .m_tlast (m_tlast),
      .m_tid   (m_tid)
  );

  // ---------------------------------------------------------------------------
  // Phase settings
  // ---------------------------------------------------------------------------
  egress_model     model;
  egress_generator generator;

  int unsigned     payload_percent;
  int unsigned     verdict_percent;
  int unsigned     other_percent;
  int unsigned     ready_percent     [N_SESSIONS];
  int unsigned     delay_min;
  int unsigned     delay_max;
  bit              generating;
  logic            last_was_end      [N_SESSIONS];
  int unsigned     back_to_back;
  bit              first_after_reset;
  int unsigned     resets_checked;
  int unsigned     full_cycles       [   N_PORTS];

  // ---------------------------------------------------------------------------
  // Drivers, monitors and model, in one process so the order is fixed
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit issued;
    cycle <= cycle + 1;
    if (!rst_n) begin
      // Every port offers a first beat through reset, so the first cycle
      // after it carries an access
      for (int p = 0; p < N_PORTS; p++) begin
        if (generating && model.queued[p].size() == 0) begin
          egress_frame frame;
          frame = generator.next(p);
          frame.verdict_delay = $urandom_range(delay_max, delay_min);
          model.queued[p].push_back(frame);
        end
        payload_valid[p] <= generating;
        if (generating) begin
          payload_data[p].data <= model.queued[p][0].beats[0];
          payload_data[p].last <= (model.queued[p][0].beats.size() == 1);
        end
      end
      verdict_valid <= 1'b0;
      verdict_data  <= '0;
      m_tready      <= '0;
      first_after_reset = generating;
      for (int s = 0; s < N_SESSIONS; s++) last_was_end[s] = 1'b0;
    end else begin
      if (first_after_reset) begin
        if (payload_valid != '1 || payload_ready != '1) begin
          $error("payload not taken in the first cycle after reset");
          model.errors++;
        end
        resets_checked++;
      end
      first_after_reset = 1'b0;

      // Session monitors
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (m_tvalid[s] && m_tready[s]) begin
          if (last_was_end[s] && model.current[s] == null) back_to_back++;
          model.session_beat(s, m_tdata[s], m_tlast[s], m_tid[s], m_tkeep[s], cycle);
          last_was_end[s] = m_tlast[s];
        end else begin
          last_was_end[s] = 1'b0;
        end
        if (!m_tvalid[s]) model.check_idle(s, cycle);
      end

      // Payload handshakes
      for (int p = 0; p < N_PORTS; p++) begin
        if (payload_valid[p] && !payload_ready[p]) full_cycles[p]++;
        if (payload_valid[p] && payload_ready[p]) begin
          model.beat_accepted(p, payload_data[p].data, payload_data[p].last, cycle);
        end
      end

      // Next verdict, oldest undecided frame of a random port
      verdict_valid <= 1'b0;
      issued = 1'b0;
      if ($urandom_range(99) < verdict_percent) begin
        int unsigned first;
        first = $urandom_range(N_PORTS - 1);
        for (int i = 0; i < N_PORTS; i++) begin
          int unsigned p;
          p = (first + i) % N_PORTS;
          if (model.can_decide(p, cycle + 1)) begin
            egress_frame frame;
            verdict_t    verdict;
            frame           = model.decide(p, cycle + 1);
            verdict         = '0;
            verdict.seq     = SEQ_W'(frame.serial);
            verdict.kind    = frame.kind;
            verdict.port    = PORT_W'(p);
            verdict.approve = frame.approve;
            verdict.fail    = frame.approve ? '0 : 32'h2;
            verdict_valid <= 1'b1;
            verdict_data  <= verdict;
            issued = 1'b1;
            break;
          end
        end
      end
      // Reports and control ops carry no frame and must be ignored
      if (!issued && $urandom_range(99) < other_percent) begin
        verdict_t verdict;
        verdict         = verdict_t'({$urandom, $urandom, $urandom, $urandom});
        verdict.kind    = ($urandom_range(1) == 0) ? OP_REPORT : OP_CONTROL;
        verdict.port    = PORT_W'($urandom_range(N_PORTS - 1));
        verdict.approve = 1'($urandom);
        verdict_valid <= 1'b1;
        verdict_data  <= verdict;
      end

      // Payload drivers
      for (int p = 0; p < N_PORTS; p++) begin
        if (!payload_valid[p] || payload_ready[p]) begin
          int unsigned next;
          next = model.sent_beats[p];
          if (generating && model.queued[p].size() == 0) begin
            egress_frame frame;
            frame = generator.next(p);
            frame.verdict_delay = $urandom_range(delay_max, delay_min);
            model.queued[p].push_back(frame);
          end
          if (model.queued[p].size() != 0 && $urandom_range(99) < payload_percent) begin
            egress_frame frame;
            frame = model.queued[p][0];
            payload_valid[p]     <= 1'b1;
            payload_data[p].data <= frame.beats[next];
            payload_data[p].last <= (next + 1 == frame.beats.size());
          end else begin
            payload_valid[p] <= 1'b0;
          end
        end
      end

      // Session sinks
      for (int s = 0; s < N_SESSIONS; s++) begin
        m_tready[s] <= ($urandom_range(99) < ready_percent[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic set_ready(input int unsigned percent);
    for (int s = 0; s < N_SESSIONS; s++) ready_percent[s] = percent;
  endtask

  task automatic run_phase(input int unsigned payload_setting, input int unsigned verdict_setting,
                           input int unsigned ready_setting, input int unsigned min_delay,
                           input int unsigned max_delay, input int unsigned length);
    payload_percent = payload_setting;
    verdict_percent = verdict_setting;
    delay_min       = min_delay;
    delay_max       = max_delay;
    set_ready(ready_setting);
    repeat (length) @(posedge clk);
  endtask

  // One session stops for a long time while the rest run
  task automatic run_stall(input int unsigned length);
    int unsigned stalled;
    stalled = $urandom_range(N_SESSIONS - 1);
    payload_percent = 90;
    verdict_percent = 90;
    set_ready(90);
    ready_percent[stalled] = 0;
    repeat (length) @(posedge clk);
    set_ready(100);
  endtask

  // Reset in mid-traffic loses every buffered frame and open message
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned errors;
    model             = new();
    generator         = new();
    rst_n             = 1'b0;
    generating        = 1'b0;
    payload_percent   = 0;
    verdict_percent   = 0;
    other_percent     = 10;
    back_to_back      = 0;
    resets_checked    = 0;
    first_after_reset = 1'b0;
    cycle             = 0;
    delay_min         = 9;
    delay_max         = 9;
    set_ready(0);
    for (int p = 0; p < N_PORTS; p++) begin
      full_cycles[p] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    generating = 1'b1;

    // Pipeline timing, every session ready
    run_phase(100, 100, 100, 9, 9, 2000);
    run_phase(60, 100, 100, 9, 30, 2000);
    // Random verdict spacing and backpressure
    run_phase(90, 50, 70, 1, 20, 3000);
    run_phase(100, 100, 30, 1, 4, 3000);
    run_stall(1500);
    run_phase(100, 20, 100, 1, 60, 3000);
    run_stall(3000);
    reset_mid_traffic();
    run_phase(50, 80, 50, 1, 12, 4000);
    run_phase(100, 100, 100, 9, 9, 2000);

    // Drain
    generating = 1'b0;
    payload_percent = 100;
    verdict_percent = 100;
    delay_min = 1;
    delay_max = 1;
    set_ready(100);
    while (!model.empty() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    repeat (20) @(posedge clk);

    model.final_check();
    errors = model.errors;
    for (int p = 0; p < N_PORTS; p++) begin
      if (full_cycles[p] == 0) begin
        $error("port %0d buffer never filled", p);
        errors++;
      end
    end
    if (resets_checked != 1) begin
      $error("the reset in traffic was not followed by an access");
      errors++;
    end
    if (back_to_back == 0 && N_PORTS > 1) begin
      $error("no back-to-back messages were seen");
      errors++;
    end
    $display(
        "tb_egress: %0d frames, %0d approved, %0d rejected, %0d messages (%0d in the cycle after the verdict), %0d beats, %0d back to back",
        model.frames_in, model.frames_approved, model.frames_rejected, model.messages_out,
        model.prompt_out, model.beats_out, back_to_back);
    if (errors == 0) $display("TEST PASSED tb_egress");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

endmodule
