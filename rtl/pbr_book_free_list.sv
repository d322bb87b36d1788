// =============================================================================
// pbr_book_free_list.sv : free order slots with a prefetch queue
// =============================================================================

module pbr_book_free_list
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Init sweep loads every slot
    input logic               sweep,
    input logic [SWEEP_W-1:0] sweep_addr,

    // Head slot, taken by an inserted order
    output logic                   head_valid,
    output logic [ORDER_IDX_W-1:0] head_slot,
    input  logic                   pop,

    // Slot of a removed order
    input logic                   push,
    input logic [ORDER_IDX_W-1:0] push_slot,

    output logic [LIVE_W-1:0] free_count
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [ORDER_IDX_W-1:0] queue_slot   [QUEUE_DEPTH];
  logic [    QUEUE_W-1:0] queue_count;
  logic                   read_pending;
  logic [ORDER_IDX_W-1:0] ring_head;
  logic [ORDER_IDX_W-1:0] ring_tail;
  logic [     LIVE_W-1:0] ring_count;
  logic                   spill_valid;
  logic [ORDER_IDX_W-1:0] spill_slot;

  logic [ORDER_IDX_W-1:0] ring_rdata;
  logic                   ring_we;
  logic [ORDER_IDX_W-1:0] ring_waddr;
  logic [ORDER_IDX_W-1:0] ring_wdata;
  logic                   read_issue;
  logic                   direct;
  logic [    QUEUE_W-1:0] occupancy;
  logic [    QUEUE_W-1:0] after_pop;

  function automatic logic [ORDER_IDX_W-1:0] next_pointer(input logic [ORDER_IDX_W-1:0] pointer);
    return (pointer == ORDER_IDX_W'(N_ORDERS - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign head_valid = (queue_count != '0);
  assign head_slot = queue_slot[0];
  assign free_count = ring_count + LIVE_W'(queue_count) + LIVE_W'(read_pending) +
      LIVE_W'(spill_valid);

  // ---------------------------------------------------------------------------
  // Queue space
  // ---------------------------------------------------------------------------
  // A ring read reserves its queue place when it is issued, so read data
  // always finds room. The read does not wait for the pop of this cycle,
  // because the pop follows the commit and arrives late. A freed slot goes
  // straight into the queue when there is room, so it can be handed out in
  // the next cycle.
  assign occupancy = queue_count + QUEUE_W'(read_pending);
  assign read_issue = (ring_count != '0) && (occupancy < QUEUE_W'(QUEUE_DEPTH));
  assign after_pop = occupancy + QUEUE_W'(read_issue) - QUEUE_W'(pop);
  assign direct = push && (after_pop < QUEUE_W'(QUEUE_DEPTH));

  // ---------------------------------------------------------------------------
  // Ring of free slots
  // ---------------------------------------------------------------------------
  always_comb begin
    ring_we    = 1'b0;
    ring_waddr = ring_tail;
    ring_wdata = spill_slot;
    if (sweep) begin
      ring_we    = (32'(sweep_addr) < N_ORDERS);
      ring_waddr = ORDER_IDX_W'(sweep_addr);
      ring_wdata = ORDER_IDX_W'(sweep_addr);
    end else if (spill_valid) begin
      ring_we = 1'b1;
    end
  end

  // Four slots share one word and a write changes its own slot through the
  // write mask, so the ring fills 56 of 64 macro bits at the default build.
  // The sweep still loads one slot a cycle.
  localparam int unsigned RING_LANES = 4;
  localparam int unsigned RING_LANE_W = $clog2(RING_LANES);
  localparam int unsigned RING_WORDS = (N_ORDERS + RING_LANES - 1) / RING_LANES;
  localparam int unsigned RING_WORD_W = RING_LANES * ORDER_IDX_W;
  localparam int unsigned RING_ADDR_W = idx_w(RING_WORDS);

  logic [RING_WORD_W-1:0] ring_word_wmask;
  logic [RING_WORD_W-1:0] ring_word_rdata;
  logic [RING_LANE_W-1:0] ring_lane_q;

  always_comb begin
    for (int lane = 0; lane < RING_LANES; lane++) begin
      ring_word_wmask[lane*ORDER_IDX_W+:ORDER_IDX_W] =
          {ORDER_IDX_W{ring_waddr[RING_LANE_W-1:0] == RING_LANE_W'(lane)}};
    end
  end

  pbr_ram_1r1w #(
      .DEPTH (RING_WORDS),
      .MASKED(1'b1),
      .WIDTH (RING_WORD_W)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(RING_ADDR_W'(ring_waddr >> RING_LANE_W)),
      .wdata({RING_LANES{ring_wdata}}),
      .wmask(ring_word_wmask),
      .re   (read_issue),
      .raddr(RING_ADDR_W'(ring_head >> RING_LANE_W)),
      .rdata(ring_word_rdata)
  );

  always_ff @(posedge clk) begin
    if (read_issue) ring_lane_q <= ring_head[RING_LANE_W-1:0];
  end

  assign ring_rdata = ring_word_rdata[ring_lane_q*ORDER_IDX_W+:ORDER_IDX_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head    <= '0;
      ring_tail    <= '0;
      ring_count   <= '0;
      read_pending <= 1'b0;
      spill_valid  <= 1'b0;
    end else begin
      if (read_issue) ring_head <= next_pointer(ring_head);
      if (ring_we) ring_tail <= next_pointer(ring_waddr);
      ring_count   <= ring_count + LIVE_W'(ring_we) - LIVE_W'(read_issue);
      read_pending <= read_issue;
      spill_valid  <= push && !direct;
    end
  end

  always_ff @(posedge clk) begin
    if (push && !direct) spill_slot <= push_slot;
  end

  // ---------------------------------------------------------------------------
  // Prefetch queue
  // ---------------------------------------------------------------------------
  logic [ORDER_IDX_W-1:0] queue_next [QUEUE_DEPTH];
  logic [    QUEUE_W-1:0] count_next;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_next[i] = queue_slot[i];
    end
    count_next = queue_count;

    // Shift out the taken head
    if (pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        queue_next[i] = queue_slot[i+1];
      end
      count_next = count_next - 1'b1;
    end

    // Ring data, then the freed slot
    if (read_pending) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (count_next == QUEUE_W'(i)) queue_next[i] = ring_rdata;
      end
      count_next = count_next + 1'b1;
    end
    if (direct) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (count_next == QUEUE_W'(i)) queue_next[i] = push_slot;
      end
      count_next = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_slot[i] <= queue_next[i];
    end
  end

endmodule
