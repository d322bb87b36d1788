// =============================================================================
// tb_async_fifo.sv : two-clock flit FIFO under traffic and resets
// =============================================================================

module tb_async_fifo;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WIDTH = 64;
  localparam int unsigned RESETS = 40;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam longint WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [WIDTH-1:0] data;
    longint           time_pushed;
  } pushed_t;

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT
  // ---------------------------------------------------------------------------
  int unsigned             write_period;
  int unsigned             read_period;
  logic                    wr_clk = 1'b0;
  logic                    rd_clk = 1'b0;
  logic                    wr_rst_n;
  logic                    rd_rst_n;
  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    wr_running;
  logic                    wr_peer_reset;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;
  logic                    rd_running;

  pbr_async_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .wr_running   (wr_running),
      .wr_peer_reset(wr_peer_reset),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .rd_running   (rd_running)
  );

  initial begin
    if (!$value$plusargs("write_period=%d", write_period)) write_period = 2778;
    if (!$value$plusargs("read_period=%d", read_period)) read_period = 2778;
    #(write_period / 3);
    forever #(write_period / 2) wr_clk = ~wr_clk;
  end

  initial begin
    if (!$value$plusargs("read_period=%d", read_period)) read_period = 2778;
    #(read_period / 7);
    forever #(read_period / 2) rd_clk = ~rd_clk;
  end

  // ---------------------------------------------------------------------------
  // Source and sink
  // ---------------------------------------------------------------------------
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned next_tag;
  bit          sending;
  pushed_t     pushed         [$];
  longint      last_reset_end;
  bit          in_reset;
  int          errors;
  longint      delivered;
  longint      lost;
  longint      write_cycles;
  longint      write_pushes;
  bit          measuring;

  // Data holds while offered, including through a write-side reset
  always @(posedge wr_clk) begin
    if (in_valid && in_ready) begin
      if (!wr_rst_n) begin
        $error("word accepted in write-side reset");
        errors++;
      end
      pushed.push_back('{data: in_data, time_pushed: $time});
      write_pushes += measuring;
    end
    write_cycles += measuring;
    if (!in_valid || in_ready) begin
      in_valid <= sending && ($urandom_range(99) < in_percent);
      in_data  <= {next_tag, $urandom};
      next_tag <= next_tag + 1;
    end
  end

  // A word may go missing only if it was pushed before the FIFO ran again
  // after a reset. The write side takes words until it sees a read-side
  // reset, so the window ends when both sides run, not when the reset ends.
  always @(posedge rd_clk) begin
    if (out_valid && out_ready) begin
      int match;
      if (!rd_rst_n) begin
        $error("word delivered in read-side reset");
        errors++;
      end
      match = -1;
      foreach (pushed[position]) begin
        if (pushed[position].data == out_data) begin
          match = position;
          break;
        end
      end
      if (match < 0) begin
        $error("word %h was never pushed or came out twice", out_data);
        errors++;
      end else begin
        for (int position = 0; position < match; position++) begin
          if (!in_reset && pushed[0].time_pushed > last_reset_end) begin
            $error("word %h pushed at %0t lost without a reset", pushed[0].data,
                   pushed[0].time_pushed);
            errors++;
          end
          void'(pushed.pop_front());
          lost++;
        end
        void'(pushed.pop_front());
        delivered++;
      end
    end
    out_ready <= $urandom_range(99) < out_percent;
  end

  // ---------------------------------------------------------------------------
  // Resets of one domain alone
  // ---------------------------------------------------------------------------
  task automatic reset_write(int unsigned cycles);
    in_reset = 1;
    @(negedge wr_clk) wr_rst_n = 1'b0;
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n = 1'b1;
  endtask

  task automatic reset_read(int unsigned cycles);
    in_reset = 1;
    @(negedge rd_clk) rd_rst_n = 1'b0;
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n = 1'b1;
  endtask

  // Both sides run again within a bound after a reset
  task automatic wait_running(string after);
    int unsigned waited;
    waited = 0;
    while (!(wr_running && rd_running) && waited < SETTLE_CYCLES) begin
      @(posedge wr_clk);
      @(posedge rd_clk);
      waited++;
    end
    if (!(wr_running && rd_running)) begin
      $error("FIFO not running %0d cycles after %s", SETTLE_CYCLES, after);
      errors++;
    end
    last_reset_end = $time;
    in_reset = 0;
  endtask

  // Write side's step in a read-side handshake: read side not yet seen done,
  // read side seen done but not yet echoing, or running again
  function automatic int unsigned flush_step();
    if (dut.wr_running) return 2;
    return (dut.write_sees_phase == 2'b00) ? 1 : 0;
  endfunction

  task automatic run_traffic(int unsigned in_rate, int unsigned out_rate, int unsigned cycles);
    in_percent  = in_rate;
    out_percent = out_rate;
    repeat (cycles) @(posedge wr_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    in_valid       = 1'b0;
    in_data        = '0;
    out_ready      = 1'b0;
    in_percent     = 0;
    out_percent    = 0;
    next_tag       = 0;
    sending        = 1'b1;
    errors         = 0;
    delivered      = 0;
    lost           = 0;
    measuring      = 0;
    write_cycles   = 0;
    write_pushes   = 0;
    in_reset       = 1;
    wr_rst_n       = 1'b0;
    rd_rst_n       = 1'b0;
    last_reset_end = 0;
    #(20 * (write_period + read_period));
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wait_running("the first reset");

    // Full rate with an always-ready sink
    run_traffic(100, 100, 100);
    measuring = 1;
    run_traffic(100, 100, 2000);
    measuring = 0;
    run_traffic(70, 40, 2000);
    run_traffic(30, 90, 2000);

    // Each domain reset alone in mid-traffic, with the source offering a
    // word in the first cycle after the reset ends
    for (int unsigned round = 0; round < RESETS; round++) begin
      in_percent  = $urandom_range(40, 100);
      out_percent = $urandom_range(40, 100);
      repeat ($urandom_range(1, 200)) @(posedge wr_clk);
      in_percent = 100;
      if ($urandom_range(1) != 0) begin
        reset_write($urandom_range(1, 12));
      end else begin
        reset_read($urandom_range(1, 12));
      end
      wait_running($sformatf("reset %0d", round));
    end

    // A second reset while the flush of the first is under way
    for (int unsigned round = 0; round < RESETS; round++) begin
      int unsigned first;
      int unsigned second;
      first  = $urandom_range(1);
      second = $urandom_range(1);
      repeat ($urandom_range(1, 50)) @(posedge wr_clk);
      if (first != 0) reset_write($urandom_range(1, 3));
      else reset_read($urandom_range(1, 3));
      if (second != 0) begin
        repeat ($urandom_range(0, 12)) @(posedge wr_clk);
        reset_write($urandom_range(1, 3));
      end else begin
        repeat ($urandom_range(0, 12)) @(posedge rd_clk);
        reset_read($urandom_range(1, 3));
      end
      wait_running($sformatf("reset pair %0d", round));
    end

    // A write-side reset at each step of the flush that a read-side reset
    // starts. The DUT's own state only times the stimulus.
    for (int unsigned round = 0; round < RESETS; round++) begin
      int unsigned step;
      step = $urandom_range(2);
      repeat ($urandom_range(20, 80)) @(posedge wr_clk);
      fork
        reset_read($urandom_range(1, 3));
      join_none
      for (int unsigned waited = 0; waited < 200 && flush_step() != step; waited++) begin
        @(posedge wr_clk);
      end
      repeat ($urandom_range(0, 3)) @(posedge wr_clk);
      reset_write($urandom_range(1, 3));
      wait fork;
      wait_running($sformatf("write reset in flush step %0d", step));
    end

    // Resets back to back in both domains
    fork
      reset_write(3);
      reset_read(5);
    join
    wait_running("overlapping resets");
    run_traffic(90, 90, 500);

    // Drain
    sending = 1'b0;
    run_traffic(0, 100, 200);
    foreach (pushed[position]) begin
      if (pushed[position].time_pushed > last_reset_end) begin
        $error("word %h pushed at %0t never delivered", pushed[position].data,
               pushed[position].time_pushed);
        errors++;
      end
    end

    // Equal clocks must sustain one word per cycle
    if (write_period == read_period && write_pushes * 100 < write_cycles * 95) begin
      $error("full rate moved %0d words in %0d cycles", write_pushes, write_cycles);
      errors++;
    end
    if (delivered < 2000) begin
      $error("only %0d words delivered", delivered);
      errors++;
    end
    $display("delivered %0d, lost in resets %0d, full rate %0d of %0d cycles", delivered, lost,
             write_pushes, write_cycles);
    if (errors == 0) $display("TEST PASSED tb_async_fifo");
    $finish;
  end

  // Cycle watchdog on the slower clock
  initial begin
    longint slow_cycles;
    slow_cycles = 0;
    while (slow_cycles < WATCHDOG_CYCLES) begin
      if (write_period > read_period) @(posedge wr_clk);
      else @(posedge rd_clk);
      slow_cycles++;
    end
    $error("watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
