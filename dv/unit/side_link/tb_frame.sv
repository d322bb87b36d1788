// =============================================================================
// tb_frame.sv : frame CRC, flit packing and alignment over a faulty channel
// =============================================================================

module tb_frame;

  import pbr_link_pkg::*;

  localparam int unsigned CRC_VECTORS = 4000;
  localparam int unsigned FRAMES = 20000;
  localparam longint WATCHDOG = 2000000;

  typedef enum {
    FAULT_NONE,
    FAULT_CORRUPT,
    FAULT_LOSE_HEAD,
    FAULT_LOSE_TAIL,
    FAULT_START_HEAD,
    FAULT_START_TAIL
  } fault_e;

  // ---------------------------------------------------------------------------
  // Bit-serial reference CRC
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] reference_crc(logic [CRC_DATA_W-1:0] data, int unsigned length);
    logic [15:0] state;
    state = 16'hFFFF;
    for (int position = int'(length) - 1; position >= 0; position--) begin
      logic feedback;
      feedback = state[15] ^ data[position];
      state    = {state[14:0], 1'b0};
      if (feedback) state = state ^ 16'h1021;
    end
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and DUTs
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n;
  logic        [CRC_DATA_W-1:0] crc_data;
  logic        [     CRC_W-1:0] crc;
  logic                         tx_valid;
  logic                         tx_ready;
  link_frame_t                  tx_frame;
  logic                         flit_valid;
  logic                         flit_ready;
  logic        [    FLIT_W-1:0] flit;
  logic                         rx_flit_valid;
  logic        [    FLIT_W-1:0] rx_flit;
  logic                         rx_valid;
  link_frame_t                  rx_frame;
  logic                         crc_error;
  logic                         flit_dropped;

  always #5 clk = ~clk;

  pbr_side_link_crc u_crc (
      .data(crc_data),
      .crc (crc)
  );

  pbr_side_link_tx_frame u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (1'b0),
      .frame_valid(tx_valid),
      .frame_ready(tx_ready),
      .frame      (tx_frame),
      .flit_valid (flit_valid),
      .flit_ready (flit_ready),
      .flit       (flit)
  );

  pbr_side_link_rx_frame u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .flit_valid  (rx_flit_valid),
      .flit        (rx_flit),
      .frame_valid (rx_valid),
      .frame       (rx_frame),
      .crc_error   (crc_error),
      .flit_dropped(flit_dropped)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int                       errors;
  link_frame_t              sent                [      $];
  fault_e                   faults              [      $];
  link_frame_t              expected            [      $];
  logic        [FLIT_W-1:0] channel             [      $];
  logic        [FLIT_W-1:0] pending_head;
  bit                       head_seen;
  int                       frames_sent;
  int                       frames_received;
  int                       expected_crc_errors;
  int                       expected_dropped;
  int                       crc_errors;
  int                       dropped;
  int                       corrupt_percent;
  int                       ready_percent;
  int                       fault_counts        [fault_e];
  bit                       isolated;
  bit                       last_faulty;

  function automatic link_frame_t random_frame();
    link_frame_t frame;
    frame = FRAME_W'({$urandom, $urandom, $urandom, $urandom});
    return frame;
  endfunction

  function automatic logic [FLIT_W-1:0] flip_bits(logic [FLIT_W-1:0] word, int unsigned count,
                                                  bit keep_start);
    int unsigned top;
    top = keep_start ? FLIT_W - 2 : FLIT_W - 1;
    for (int unsigned flip = 0; flip < count; flip++) begin
      word[$urandom_range(top)] ^= 1'b1;
    end
    return word;
  endfunction

  // Source
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_valid    <= 1'b0;
      frames_sent <= 0;
    end else begin
      if (tx_valid && tx_ready) begin
        sent.push_back(tx_frame);
        frames_sent <= frames_sent + 1;
      end
      if (!tx_valid || tx_ready) begin
        tx_valid <= (frames_sent + (tx_valid && tx_ready) < FRAMES) && $urandom_range(3) != 0;
        tx_frame <= random_frame();
      end
    end
  end

  // Flits out of the framer are checked against the frame and the reference
  // CRC, then pass through the faulty channel
  always @(posedge clk) begin
    if (!rst_n) begin
      flit_ready  <= 1'b0;
      head_seen   <= 1'b0;
      last_faulty <= 1'b0;
    end else begin
      flit_ready <= $urandom_range(99) < ready_percent;
      if (flit_valid && flit_ready) begin
        if (!head_seen) begin
          pending_head <= flit;
          head_seen    <= 1'b1;
        end else begin
          link_frame_t frame;
          logic [CRC_DATA_W-1:0] covered;
          logic [FLIT_W-1:0] head;
          logic [FLIT_W-1:0] tail;
          fault_e fault;
          head_seen <= 1'b0;
          frame = sent.pop_front();
          covered = {1'b1, frame[FRAME_W-1-:FLIT_W-1], 1'b0, frame[FLIT_W-CRC_W-2:0]};
          head = covered[CRC_DATA_W-1-:FLIT_W];
          tail = {covered[CRC_DATA_W-FLIT_W-1:0], reference_crc(covered, CRC_DATA_W)};
          if (pending_head != head || flit != tail) begin
            $error("frame %h sent as %h %h, expected %h %h", frame, pending_head, flit, head, tail);
            errors++;
          end

          // Faults stay away from the last frame so that the receiver ends aligned
          // Isolated faults leave a clean frame after each, so that every
          // fault has its own count of CRC errors and dropped flits
          fault = FAULT_NONE;
          if ((sent.size() > 0 || frames_sent < FRAMES) && !(isolated && last_faulty)) begin
            if ($urandom_range(99) < corrupt_percent) fault = fault_e'($urandom_range(1, 5));
          end
          fault_counts[fault]++;
          last_faulty <= fault != FAULT_NONE;
          unique case (fault)
            FAULT_NONE: begin
              channel.push_back(head);
              channel.push_back(tail);
              expected.push_back(frame);
            end
            FAULT_CORRUPT: begin
              int unsigned in_head;
              in_head = $urandom_range(3);
              channel.push_back(flip_bits(head, in_head, 1));
              channel.push_back(flip_bits(tail, 3 - in_head, 1));
              if (head == channel[$-1] && tail == channel[$]) expected.push_back(frame);
              else expected_crc_errors++;
            end
            FAULT_LOSE_HEAD: begin
              channel.push_back(tail);
              expected_dropped++;
            end
            FAULT_LOSE_TAIL: begin
              channel.push_back(head);
              expected_dropped++;
            end
            FAULT_START_HEAD: begin
              channel.push_back(head ^ (64'd1 << FLIT_START));
              channel.push_back(tail);
              expected_dropped += 2;
            end
            FAULT_START_TAIL: begin
              channel.push_back(head);
              channel.push_back(tail ^ (64'd1 << FLIT_START));
              expected_dropped += 2;
            end
          endcase
        end
      end
    end
  end

  // Channel delivers in order with gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_flit_valid <= 1'b0;
    end else begin
      rx_flit_valid <= 1'b0;
      if (channel.size() > 0 && $urandom_range(3) != 0) begin
        rx_flit_valid <= 1'b1;
        rx_flit       <= channel.pop_front();
      end
    end
  end

  // Receiver delivers exactly the intact frames, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      frames_received <= 0;
      crc_errors      <= 0;
      dropped         <= 0;
    end else begin
      if (rx_valid) begin
        frames_received <= frames_received + 1;
        if (expected.size() == 0) begin
          $error("frame %h received, none expected", rx_frame);
          errors++;
        end else begin
          if (rx_frame != expected[0]) begin
            $error("frame %h received, expected %h", rx_frame, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
      end
      crc_errors <= crc_errors + int'(crc_error);
      dropped    <= dropped + int'(flit_dropped);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [CRC_DATA_W-1:0] check_string;
    errors             = 0;
    isolated           = 1;
    corrupt_percent    = 0;
    ready_percent      = 100;
    rst_n              = 1'b0;

    // The reference itself against the catalog check value of "123456789"
    check_string       = '0;
    check_string[71:0] = "123456789";
    if (reference_crc(check_string, 72) != 16'h29B1) begin
      $error("reference CRC of the check string is %h", reference_crc(check_string, 72));
      errors++;
    end

    // The one-cycle CRC against the bit-serial reference
    for (int unsigned vector = 0; vector < CRC_VECTORS + CRC_DATA_W + 2; vector++) begin
      if (vector < CRC_DATA_W) crc_data = CRC_DATA_W'(1) << vector;
      else if (vector == CRC_DATA_W) crc_data = '0;
      else if (vector == CRC_DATA_W + 1) crc_data = '1;
      else crc_data = CRC_DATA_W'({$urandom, $urandom, $urandom, $urandom});
      #1;
      if (crc != reference_crc(crc_data, CRC_DATA_W)) begin
        $error("CRC of %h is %h, reference %h", crc_data, crc, reference_crc(crc_data, CRC_DATA_W));
        errors++;
      end
    end

    // Frames over a clean channel, then a faulty one with backpressure
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2000) @(posedge clk);
    isolated        = 1;
    corrupt_percent = 30;
    ready_percent   = 60;
    wait (frames_sent == FRAMES / 2);
    corrupt_percent = 0;
    repeat (200) @(posedge clk);
    if (crc_errors != expected_crc_errors) begin
      $error("%0d CRC errors flagged, %0d frames corrupted", crc_errors, expected_crc_errors);
      errors++;
    end
    if (dropped != expected_dropped) begin
      $error("%0d flits dropped, %0d expected", dropped, expected_dropped);
      errors++;
    end

    // Faults in adjacent frames, where only the delivered frames are checked
    isolated        = 0;
    corrupt_percent = 40;
    wait (frames_sent == FRAMES);
    corrupt_percent = 0;
    ready_percent   = 100;
    repeat (200) @(posedge clk);

    if (expected.size() != 0 || sent.size() != 0 || channel.size() != 0) begin
      $error("%0d frames never received, %0d never sent, %0d flits left in the channel",
             expected.size(), sent.size(), channel.size());
      errors++;
    end
    foreach (fault_counts[fault]) begin
      if (fault_counts[fault] < 100) begin
        $error("fault %s ran only %0d times", fault.name(), fault_counts[fault]);
        errors++;
      end
    end
    $display("frames %0d sent, %0d received, %0d CRC errors, %0d flits dropped", frames_sent,
             frames_received, crc_errors, dropped);
    if (errors == 0) $display("TEST PASSED tb_frame");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $error("watchdog");
    $finish;
  end

endmodule
