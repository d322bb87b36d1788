// =============================================================================
// pbr_side_link_queue_checker.sv : frame queue occupancy assertions
// =============================================================================

module pbr_side_link_queue_checker #(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  // Count follows the handshakes, and a clear empties the queue
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count
  ) + COUNT_W'($past(
      in_valid && in_ready
  )) - COUNT_W'($past(
      out_valid && out_ready
  )));

  a_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n || clear |-> !in_ready && !out_valid);

  // Output held until taken, unless cleared
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready ##1 !clear |-> out_valid);

endmodule

bind pbr_side_link_queue pbr_side_link_queue_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_pbr_side_link_queue_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
