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
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sweep,
    input logic                   pop,
    input logic                   head_valid,
    input logic [ORDER_IDX_W-1:0] head_slot,
    input logic                   push,
    input logic [ORDER_IDX_W-1:0] push_slot,
    input logic [     LIVE_W-1:0] free_count,
    input logic [    QUEUE_W-1:0] queue_count,
    input logic [    QUEUE_W-1:0] occupancy,
    input logic [     LIVE_W-1:0] ring_count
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

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  // Slots taken by pops and not yet pushed back
  logic [N_ORDERS-1:0] owned;
  logic [  LIVE_W-1:0] owned_count;
  logic                swept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned       <= '0;
      owned_count <= '0;
    end else begin
      if (pop) owned[head_slot] <= 1'b1;
      if (push) owned[push_slot] <= 1'b0;
      owned_count <= owned_count + LIVE_W'(pop) - LIVE_W'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) swept <= 1'b0;
    else if (sweep) swept <= 1'b1;
  end

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // The bits at the popped and pushed slots are registered and checked a
  // cycle later, because Verilator copies every vector that an assertion
  // reads at each clock edge
  logic popped;
  logic pushed;
  logic head_owned;
  logic push_owned;

  always_ff @(posedge clk) begin
    popped     <= rst_n && pop;
    pushed     <= rst_n && push;
    head_owned <= owned[head_slot];
    push_owned <= owned[push_slot];
  end

  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> !head_owned);

  a_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pushed |-> push_owned);

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && !sweep |-> free_count + owned_count == LIVE_W'(N_ORDERS));

  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && !sweep && free_count != '0 |-> head_valid);

endmodule

bind pbr_book_free_list pbr_book_free_list_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_W    (QUEUE_W)
) u_pbr_book_free_list_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweep      (sweep),
    .pop        (pop),
    .head_valid (head_valid),
    .head_slot  (head_slot),
    .push       (push),
    .push_slot  (push_slot),
    .free_count (free_count),
    .queue_count(queue_count),
    .occupancy  (occupancy),
    .ring_count (ring_count)
);
