// =============================================================================
// tb_eb2.sv : elastic buffer test under random backpressure
// =============================================================================

module tb_eb2;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned BEATS = 20000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  pbr_eb2 #(
      .T(logic [WIDTH-1:0])
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  always #5 clk = ~clk;

  // Stimulus state
  logic        [WIDTH-1:0] expected         [$];
  int unsigned             sent;
  int unsigned             received;
  int unsigned             errors;
  int unsigned             order_errors;
  int unsigned             hold_errors;
  int unsigned             cycles;
  int unsigned             in_percent;
  int unsigned             out_percent;
  int unsigned             full_rate_cycles;
  int unsigned             full_rate_beats;

  // Source, sink and scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid     <= 1'b0;
      in_data      <= '0;
      out_ready    <= 1'b0;
      sent         <= 0;
      received     <= 0;
      order_errors <= 0;
    end else begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("beat out of an empty buffer: %h", out_data);
          order_errors <= order_errors + 1;
        end else begin
          if (out_data != expected[0]) begin
            $error("beat %0d: got %h expected %h", received, out_data, expected[0]);
            order_errors <= order_errors + 1;
          end
          void'(expected.pop_front());
        end
        received <= received + 1;
      end

      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        sent <= sent + 1;
      end
      if (!in_valid || in_ready) begin
        in_valid <= (sent + (in_valid && in_ready) < BEATS) && ($urandom_range(99) < in_percent);
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= ($urandom_range(99) < out_percent);
    end
  end

  // Valid must hold with stable data until taken
  logic             held_valid;
  logic [WIDTH-1:0] held_data;
  always_ff @(posedge clk) begin
    held_valid <= rst_n && out_valid && !out_ready;
    held_data  <= out_data;
    if (!rst_n) begin
      hold_errors <= 0;
    end else if (held_valid && (!out_valid || out_data != held_data)) begin
      $error("output changed before it was taken");
      hold_errors <= hold_errors + 1;
    end
  end

  // Full throughput with both sides always willing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_rate_cycles <= 0;
      full_rate_beats  <= 0;
    end else if (in_percent == 100 && out_percent == 100) begin
      full_rate_cycles <= full_rate_cycles + 1;
      if (out_valid && out_ready) full_rate_beats <= full_rate_beats + 1;
    end
  end

  task automatic run_phase(input int unsigned in_rate, input int unsigned out_rate,
                           input int unsigned length);
    in_percent  = in_rate;
    out_percent = out_rate;
    repeat (length) @(posedge clk);
  endtask

  initial begin
    rst_n       = 1'b0;
    errors      = 0;
    in_percent  = 0;
    out_percent = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    run_phase(100, 100, 2000);
    run_phase(90, 30, 4000);
    run_phase(30, 90, 4000);
    run_phase(50, 50, 8000);
    run_phase(100, 0, 50);
    run_phase(0, 100, 50);
    run_phase(100, 100, 2000);
    run_phase(70, 70, 100000);
    run_phase(0, 100, 100);

    if (received != sent || expected.size() != 0) begin
      $error("sent %0d received %0d left %0d", sent, received, expected.size());
      errors++;
    end
    // Steady state at full rate must move one beat per cycle
    if (full_rate_beats + 8 < full_rate_cycles) begin
      $error("full-rate phases moved %0d beats in %0d cycles", full_rate_beats, full_rate_cycles);
      errors++;
    end
    if (sent < BEATS) begin
      $error("only %0d of %0d beats were sent", sent, BEATS);
      errors++;
    end
    errors += order_errors + hold_errors;
    if (errors == 0) $display("TEST PASSED tb_eb2: %0d beats", received);
    $finish;
  end

endmodule
