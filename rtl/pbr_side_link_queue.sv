// =============================================================================
// pbr_side_link_queue.sv : frame queue that empties at a new epoch
// =============================================================================

module pbr_side_link_queue #(
    parameter type         T       = logic,
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [COUNT_W-1:0] count
);

  logic running;
  logic fifo_in_ready;
  logic fifo_out_valid;

  // Nothing moves in reset or in the cycle that empties the queue
  assign running   = rst_n && !clear;
  assign in_ready  = running && fifo_in_ready;
  assign out_valid = running && fifo_out_valid;

  pbr_fifo #(
      .T      (T),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (running),
      .in_valid (in_valid && running),
      .in_ready (fifo_in_ready),
      .in_data  (in_data),
      .out_valid(fifo_out_valid),
      .out_ready(out_ready && running),
      .out_data (out_data),
      .count    (count)
  );

endmodule
