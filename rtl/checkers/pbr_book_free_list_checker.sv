// =============================================================================
// pbr_book_free_list_checker.sv : free slot queue and ring assertions
// =============================================================================

module pbr_book_free_list_checker
  import pbr_pkg::*;
  import pbr_book_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned QUEUE_W     = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sweep,
    input logic               pop,
    input logic [QUEUE_W-1:0] queue_count,
    input logic [QUEUE_W-1:0] occupancy,
    input logic [ LIVE_W-1:0] ring_count
);

  // Queue bounds, reserved reads included
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= QUEUE_DEPTH);

  // Ring bound
  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_count) <= N_ORDERS);

  // No slot leaves while the sweep loads the ring
  a_no_pop_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !pop);

endmodule

bind pbr_book_free_list pbr_book_free_list_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_W    (QUEUE_W)
) u_pbr_book_free_list_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweep      (sweep),
    .pop        (pop),
    .queue_count(queue_count),
    .occupancy  (occupancy),
    .ring_count (ring_count)
);
