// =============================================================================
// tb_ingress.sv : strategy port adapter framing, field and hash test
// =============================================================================

module tb_ingress;

  import pbr_pkg::*;

  `include "ingress_model.sv"

  localparam int unsigned PORT_INDEX = N_PORTS - 1;
  localparam longint WATCHDOG_CYCLES = 200000;

  logic   clk = 1'b0;
  logic   rst_n;
  logic   enable;
  longint cycle;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                   s_tvalid;
  logic                   s_tready;
  logic [     AXIS_W-1:0] s_tdata;
  logic [AXIS_KEEP_W-1:0] s_tkeep;
  logic                   s_tlast;

  pbr_chan_if #(.T(beat_t)) payload_c ();
  pbr_chan_if #(.T(req_t)) req_c ();

  logic payload_ready;
  logic req_ready;

  assign payload_c.ready = payload_ready;
  assign req_c.ready     = req_ready;

  pbr_ingress #(
      .PORT_INDEX(PORT_INDEX)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (enable),
      .s_tvalid(s_tvalid),
      .s_tready(s_tready),
      .s_tdata (s_tdata),
      .s_tkeep (s_tkeep),
      .s_tlast (s_tlast),
      .payload (payload_c),
      .req     (req_c)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and scoreboard state
  // ---------------------------------------------------------------------------
  ingress_generator generator;
  ingress_frame     frame;
  int unsigned      beat_index;
  beat_t            expected_payload  [$];
  req_t             expected_req      [$];
  int unsigned      errors;
  int unsigned      frames_done;
  int unsigned      requests_seen;
  int unsigned      payload_seen;
  int unsigned      prompt_requests;
  int unsigned      drive_percent;
  int unsigned      payload_percent;
  int unsigned      req_percent;
  bit               request_due;
  bit               first_after_reset;
  int unsigned      resets_checked;

  function automatic string describe(req_t req);
    return $sformatf(
        "kind %0d port %0d session %0d account %0d trader %0d side %0d locate %0d exempt %0d key %h coid %h qty %h price %h fail %h hash %h",
        req.kind,
        req.port,
        req.session,
        req.account,
        req.trader,
        req.side,
        req.locate,
        req.short_exempt,
        req.sym_key,
        req.coid,
        req.qty,
        req.price,
        req.fail,
        req.hash
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Driver, sinks and checks in one process
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      // The source offers a beat through reset, so the first cycle after it
      // carries an access
      if (frame == null) begin
        frame      = generator.next();
        beat_index = 0;
      end
      s_tvalid      <= enable;
      s_tdata       <= frame.data[0];
      s_tkeep       <= frame.keep[0];
      s_tlast       <= frame.last[0];
      payload_ready <= 1'b1;
      req_ready     <= 1'b1;
      first_after_reset = enable;
      if (s_tready) begin
        $error("s_tready high in reset");
        errors++;
      end
    end else begin
      cycle <= cycle + 1;

      if (first_after_reset && !(s_tvalid && s_tready)) begin
        $error("beat not taken in the first cycle after reset");
        errors++;
      end
      if (first_after_reset) resets_checked++;
      first_after_reset = 1'b0;

      if (!enable && s_tready) begin
        $error("s_tready high before enable");
        errors++;
      end

      // A request is due one cycle after the last beat when the buffer was empty
      if (request_due && !req_c.valid) begin
        $error("request not valid in the cycle after its last beat");
        errors++;
      end
      request_due = 1'b0;

      // Payload monitor, a beat is passed on in the cycle it is taken
      if (s_tvalid && s_tready && beat_index < BEATS_LONG) begin
        expected_payload.push_back(frame.payload[beat_index]);
      end
      if (payload_c.valid && payload_ready) begin
        payload_seen++;
        if (expected_payload.size() == 0) begin
          $error("payload beat %h with none expected", payload_c.data.data);
          errors++;
        end else begin
          beat_t want;
          want = expected_payload.pop_front();
          if (payload_c.data != want) begin
            $error("payload beat: got %h last %b, expected %h last %b", payload_c.data.data,
                   payload_c.data.last, want.data, want.last);
            errors++;
          end
        end
      end

      // Request monitor
      if (req_c.valid && req_ready) begin
        requests_seen++;
        if (expected_req.size() == 0) begin
          $error("request with none expected: %s", describe(req_c.data));
          errors++;
        end else begin
          req_t want;
          want = expected_req.pop_front();
          if (req_c.data != want) begin
            $error("request mismatch\n  got      %s\n  expected %s", describe(req_c.data),
                   describe(want));
            errors++;
          end
        end
      end

      // Input handshake
      if (s_tvalid && s_tready) begin
        beat_index++;
        if (s_tlast) begin
          if (!req_c.valid || (req_ready && expected_req.size() == 0)) begin
            request_due = 1'b1;
            prompt_requests++;
          end
          expected_req.push_back(frame.expected);
          frames_done++;
          frame = null;
        end
      end

      // Driver holds a beat until it is taken
      if (!s_tvalid || s_tready) begin
        if (frame == null) begin
          frame      = generator.next();
          beat_index = 0;
        end
        if ($urandom_range(99) < drive_percent) begin
          s_tvalid <= 1'b1;
          s_tdata  <= frame.data[beat_index];
          s_tkeep  <= frame.keep[beat_index];
          s_tlast  <= frame.last[beat_index];
        end else begin
          s_tvalid <= 1'b0;
          s_tdata  <= {$urandom, $urandom};
          s_tkeep  <= 8'($urandom);
          s_tlast  <= 1'($urandom);
        end
      end

      payload_ready <= ($urandom_range(99) < payload_percent);
      req_ready     <= ($urandom_range(99) < req_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic run_phase(input int unsigned drive_pct, input int unsigned payload_pct,
                           input int unsigned request_share, input int unsigned length);
    drive_percent   = drive_pct;
    payload_percent = payload_pct;
    req_percent     = request_share;
    repeat (length) @(posedge clk);
  endtask

  // Reset in the middle of a frame drops the frame and the buffered request
  task automatic reset_mid_frame();
    wait (frame != null && beat_index > 0 && beat_index < 3);
    @(negedge clk);
    rst_n = 1'b0;
    frame = null;
    expected_payload.delete();
    expected_req.delete();
    request_due = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    generator         = new(PORT_INDEX);
    frame             = null;
    errors            = 0;
    frames_done       = 0;
    requests_seen     = 0;
    payload_seen      = 0;
    prompt_requests   = 0;
    request_due       = 1'b0;
    first_after_reset = 1'b0;
    resets_checked    = 0;
    cycle             = 0;
    drive_percent     = 100;
    payload_percent   = 100;
    req_percent       = 100;
    rst_n             = 1'b0;
    enable            = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Closed while enable is low
    repeat (20) @(posedge clk);
    @(negedge clk);
    enable = 1'b1;

    run_phase(100, 100, 100, 3000);
    run_phase(70, 80, 60, 4000);
    run_phase(100, 30, 100, 3000);
    run_phase(100, 100, 20, 3000);
    reset_mid_frame();
    run_phase(90, 90, 90, 3000);
    reset_mid_frame();
    run_phase(50, 50, 50, 4000);
    run_phase(100, 100, 100, 3000);

    // Drain
    drive_percent   = 0;
    payload_percent = 100;
    req_percent     = 100;
    repeat (50) @(posedge clk);

    if (expected_req.size() != 0 || expected_payload.size() != 0) begin
      $error("%0d requests and %0d payload beats never came", expected_req.size(),
             expected_payload.size());
      errors++;
    end
    for (int k = CASE_GOOD; k <= CASE_UNKNOWN_TYPE; k++) begin
      frame_case_e kind;
      kind = frame_case_e'(k);
      if (generator.count[kind] < 20) begin
        $error("frame case %s ran only %0d times", kind.name(), generator.count[kind]);
        errors++;
      end
    end
    if (resets_checked != 2) begin
      $error("%0d of 2 resets were followed by an access", resets_checked);
      errors++;
    end
    if (prompt_requests < 100) begin
      $error("only %0d requests were timed", prompt_requests);
      errors++;
    end
    $display("tb_ingress: %0d frames, %0d requests, %0d payload beats, %0d timed", frames_done,
             requests_seen, payload_seen, prompt_requests);
    if (errors == 0) $display("TEST PASSED tb_ingress");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

endmodule
