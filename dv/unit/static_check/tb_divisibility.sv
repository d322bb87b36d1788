// =============================================================================
// tb_divisibility.sv : tick and lot class tables against modulo
// =============================================================================

module tb_divisibility;

  import pbr_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        start;
  logic        tick_done;
  logic        lot_done;
  int unsigned tick_errors;
  int unsigned lot_errors;
  int unsigned tick_checks;
  int unsigned lot_checks;

  always #5 clk = ~clk;

  tb_divisibility_bench #(
      .W     (PRICE_W),
      .SIZE_W(64),
      .NAME  ("tick")
  ) u_tick (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (tick_done),
      .errors(tick_errors),
      .checks(tick_checks)
  );

  tb_divisibility_bench #(
      .W     (QTY_W),
      .SIZE_W(32),
      .NAME  ("lot")
  ) u_lot (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (lot_done),
      .errors(lot_errors),
      .checks(lot_checks)
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    start <= 1'b1;
    wait (tick_done && lot_done);
    @(posedge clk);
    $display("tick: %0d checks, %0d errors; lot: %0d checks, %0d errors", tick_checks, tick_errors,
             lot_checks, lot_errors);
    if (tick_checks < 10000 || lot_checks < 10000) begin
      $error("too few checks ran");
    end else if (tick_errors == 0 && lot_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
