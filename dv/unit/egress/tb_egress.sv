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
  logic     [N_SESSIONS-1:0]                  gen_credit;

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
      .clk       (clk),
      .rst_n     (rst_n),
      .payload   (payload_c),
      .verdict   (verdict_c),
      .m_tvalid  (m_tvalid),
      .m_tready  (m_tready),
      .m_tdata   (m_tdata),
      .m_tkeep   (m_tkeep),
      .m_tlast   (m_tlast),
      .m_tid     (m_tid),
      .gen_credit(gen_credit)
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

  // Generated cancels and probes among the verdicts
  int unsigned     gen_percent;
  int unsigned     verdict_seq;
  egress_cancel    directed_cancels  [         $];
  int unsigned     probes;
  int unsigned     cancels_refused;
  int unsigned     head_hold_runs;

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

      // Generator credits
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (gen_credit[s]) model.credit_returned(s);
      end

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
            frame           = model.decide(p, cycle + 1, verdict_seq);
            verdict         = '0;
            verdict.seq     = SEQ_W'(verdict_seq);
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

      // Generated cancels, directed first. One that finds no room ends
      // without a commit, as in the hierarchy engine.
      if (!issued && (directed_cancels.size() != 0 || $urandom_range(99) < gen_percent)) begin
        egress_cancel cancel;
        bit           approve;
        if (directed_cancels.size() != 0) begin
          cancel  = directed_cancels.pop_front();
          approve = 1'b1;
        end else begin
          cancel  = new($urandom_range(N_PORTS - 1), $urandom_range(N_SESSIONS - 1));
          approve = $urandom_range(9) != 0;
        end
        approve = approve && model.has_credit(cancel.session);
        verdict_valid <= 1'b1;
        verdict_data  <= cancel.verdict(verdict_seq, approve);
        if (approve) model.cancel_decided(cancel, cycle + 1);
        else cancels_refused++;
        issued = 1'b1;
      end

      // Reports, control ops and probes carry no frame and must be ignored
      if (!issued && $urandom_range(99) < other_percent) begin
        verdict_t verdict;
        verdict      = verdict_t'({$urandom, $urandom, $urandom, $urandom});
        verdict.seq  = SEQ_W'(verdict_seq);
        verdict.port = PORT_W'($urandom_range(N_PORTS - 1));
        case ($urandom_range(
            2
        ))
          0: verdict.kind = OP_REPORT;
          1: verdict.kind = OP_CONTROL;
          default: begin
            verdict.kind = OP_PROBE;
            probes++;
          end
        endcase
        verdict.approve = 1'($urandom);
        verdict_valid <= 1'b1;
        verdict_data  <= verdict;
        issued = 1'b1;
      end
      if (issued) verdict_seq++;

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
  // Generator state after reset
  // ---------------------------------------------------------------------------
  // Checked on the state itself because a hold flag is only read with its
  // entry in the FIFO, which a reset empties
  logic        reset_edge;
  int unsigned gen_resets_checked;
  int unsigned gen_reset_errors;

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_gen_reset
    always @(posedge clk) begin
      if (reset_edge === 1'b1 &&
          (dut.g_generator[s].ahead_q !== '0 || dut.g_generator[s].clear_q !== '1)) begin
        $error("session %0d generated cancels wait behind a port after reset", s);
        gen_reset_errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (reset_edge === 1'b1 && rst_n === 1'b1) gen_resets_checked++;
    reset_edge <= !rst_n;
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

  // One session stops while generated cancels for every session arrive.
  // The stopped session's FIFO fills and the others keep sending.
  task automatic run_cancel_stall(input int unsigned length);
    int unsigned stalled;
    int unsigned moving_before;
    int unsigned moving_after;
    bit          filled;
    stalled         = $urandom_range(N_SESSIONS - 1);
    payload_percent = 90;
    verdict_percent = 60;
    gen_percent     = 40;
    set_ready(90);
    ready_percent[stalled] = 0;
    moving_before = moved_cancels(stalled);
    filled = 1'b0;
    repeat (length) begin
      @(posedge clk);
      if (!model.has_credit(stalled)) filled = 1'b1;
    end
    moving_after = moved_cancels(stalled);
    if (!filled) begin
      $error("the stopped session's generator FIFO never filled");
      model.errors++;
    end
    if (N_SESSIONS > 1 && moving_after == moving_before) begin
      $error("no generated cancel left the running sessions during the stall");
      model.errors++;
    end
    set_ready(100);
    gen_percent = 10;
  endtask

  function automatic int unsigned moved_cancels(input int unsigned stalled);
    int unsigned count;
    count = 0;
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (s != stalled) count += model.cancels_out_session[s];
    end
    return count;
  endfunction

  task automatic drain();
    bit saved;
    saved           = generating;
    generating      = 1'b0;
    gen_percent     = 0;
    payload_percent = 100;
    verdict_percent = 100;
    delay_min       = 1;
    delay_max       = 1;
    set_ready(100);
    while (!model.empty() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    repeat (20) @(posedge clk);
    generating = saved;
  endtask

  // A port's order for a stopped session, then its order for another
  // session, both approved before a generated cancel of the second order.
  // The cancel must wait until both orders have been granted, so it leaves
  // its session after the order it cancels.
  task automatic run_head_hold();
    int unsigned  port;
    int unsigned  other_port;
    int unsigned  stopped;
    int unsigned  target;
    int unsigned  out_before;
    egress_frame  blocker;
    egress_frame  first;
    egress_frame  second;
    egress_cancel cancel;
    drain();
    generating = 1'b0;
    port       = N_PORTS - 1;
    other_port = 0;
    stopped    = 0;
    target     = N_SESSIONS - 1;
    delay_min  = 9;
    delay_max  = 9;
    set_ready(100);
    ready_percent[stopped] = 0;

    // A long message holds the stopped session
    blocker = generator.directed(other_port, stopped, BEATS_LONG, 1'b1);
    blocker.verdict_delay = 9;
    model.queued[other_port].push_back(blocker);
    repeat (30) @(posedge clk);

    first = generator.directed(port, stopped, BEATS_SHORT, 1'b1);
    second = generator.directed(port, target, BEATS_SHORT, 1'b1);
    first.verdict_delay = 9;
    second.verdict_delay = 9;
    model.queued[port].push_back(first);
    model.queued[port].push_back(second);
    while (model.queued[port].size() != 0 || model.undecided[port].size() != 0) @(posedge clk);

    cancel = new(port, target);
    out_before = model.cancels_out;
    directed_cancels.push_back(cancel);
    repeat (60) @(posedge clk);
    if (model.cancels_out != out_before || first.started || second.started) begin
      $error("the generated cancel or the orders behind the stopped session moved");
      model.errors++;
    end

    set_ready(100);
    while (!model.empty() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (model.cancels_out != out_before + 1 || !second.finished) begin
      $error("the held cancel or its order did not leave");
      model.errors++;
    end
    head_hold_runs++;
    generating = 1'b1;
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
    model              = new();
    generator          = new();
    rst_n              = 1'b0;
    generating         = 1'b0;
    payload_percent    = 0;
    verdict_percent    = 0;
    other_percent      = 10;
    gen_percent        = 0;
    verdict_seq        = 0;
    probes             = 0;
    cancels_refused    = 0;
    head_hold_runs     = 0;
    back_to_back       = 0;
    resets_checked     = 0;
    first_after_reset  = 1'b0;
    gen_resets_checked = 0;
    gen_reset_errors   = 0;
    cycle              = 0;
    delay_min          = 9;
    delay_max          = 9;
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

    // Generated cancels among the messages
    gen_percent = 10;
    run_phase(90, 60, 80, 1, 20, 3000);
    run_phase(100, 100, 100, 9, 9, 2000);
    gen_percent = 60;
    run_phase(60, 40, 70, 1, 12, 3000);
    run_cancel_stall(3000);
    run_head_hold();
    gen_percent = 20;
    run_phase(100, 70, 60, 1, 30, 3000);
    reset_mid_traffic();
    run_phase(80, 70, 90, 1, 12, 2000);
    run_head_hold();

    // Drain
    generating = 1'b0;
    drain();

    model.final_check();
    errors = model.errors;
    for (int p = 0; p < N_PORTS; p++) begin
      if (full_cycles[p] == 0) begin
        $error("port %0d buffer never filled", p);
        errors++;
      end
    end
    if (resets_checked != 2) begin
      $error("the reset in traffic was not followed by an access");
      errors++;
    end
    errors += gen_reset_errors;
    if (gen_resets_checked != 3) begin
      $error("generator state checked after %0d resets, expected 3", gen_resets_checked);
      errors++;
    end
    if (model.cancels_in == 0 || cancels_refused == 0 || probes == 0) begin
      $error("generated cancels, refused cancels or probes were not all seen");
      errors++;
    end
    if (head_hold_runs != 2) begin
      $error("the head-hold case did not run");
      errors++;
    end
    if (back_to_back == 0 && N_PORTS > 1) begin
      $error("no back-to-back messages were seen");
      errors++;
    end
    $display(
        "tb_egress: %0d frames, %0d approved, %0d rejected, %0d messages (%0d in the cycle after the verdict), %0d beats, %0d back to back, %0d generated cancels (%0d refused), %0d probes",
        model.frames_in, model.frames_approved, model.frames_rejected, model.messages_out,
        model.prompt_out, model.beats_out, back_to_back, model.cancels_out, cancels_refused,
        probes);
    if (errors == 0) $display("TEST PASSED tb_egress");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

endmodule
