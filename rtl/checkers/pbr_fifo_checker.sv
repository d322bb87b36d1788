// =============================================================================
// pbr_fifo_checker.sv : FIFO occupancy assertions
// =============================================================================

module pbr_fifo_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // Occupancy bound
  property p_count_bound;
    @(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH);
  endproperty
  a_count_bound :
  assert property (p_count_bound);

  // Count follows the handshakes
  property p_count_step;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
        count
    ) + COUNT_W'($past(
        in_valid && in_ready
    )) - COUNT_W'($past(
        out_valid && out_ready
    ));
  endproperty
  a_count_step :
  assert property (p_count_step);

  // Output held until taken
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid;
  endproperty
  a_out_stable :
  assert property (p_out_stable);

endmodule

bind pbr_fifo pbr_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_pbr_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
