// =============================================================================
// pbr_book_free_list_formal.sv : free slot ownership proof harness
// =============================================================================

module pbr_book_free_list_formal
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pop,
    input logic                   push,
    input logic [ORDER_IDX_W-1:0] push_slot
);

  localparam int unsigned SWEEP_END = N_ORDERS + 2;

  logic                   sweep;
  logic [    SWEEP_W-1:0] sweep_addr;
  logic                   head_valid;
  logic [ORDER_IDX_W-1:0] head_slot;
  logic [     LIVE_W-1:0] free_count;

  pbr_book_free_list dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep     (sweep),
      .sweep_addr(sweep_addr),
      .head_valid(head_valid),
      .head_slot (head_slot),
      .pop       (pop),
      .push      (push),
      .push_slot (push_slot),
      .free_count(free_count)
  );

  // ---------------------------------------------------------------------------
  // Reset and init sweep
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // The sweep runs once after reset and a little past the last slot, because
  // the real sweep goes on to the deepest table of the gate.
  logic swept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      swept      <= 1'b0;
    end else if (!swept) begin
      sweep_addr <= sweep_addr + 1'b1;
      swept      <= (32'(sweep_addr) == SWEEP_END - 1);
    end
  end

  assign sweep = rst_n && !swept;

  // ---------------------------------------------------------------------------
  // Slots held by live orders
  // ---------------------------------------------------------------------------
  logic [N_ORDERS-1:0] owned;
  logic [  LIVE_W-1:0] owned_count;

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

  // The book pops only a ready head and frees only a slot it holds
  always_comb begin
    if (!rst_n || !swept) assume (!pop && !push);
    if (pop) assume (head_valid);
    if (push) assume (owned[push_slot]);
  end

  // ---------------------------------------------------------------------------
  // Places that hold a free slot
  // ---------------------------------------------------------------------------
  // Each slot is held in one place at most, and a slot is held exactly when
  // no live order owns it. These strengthen the ownership properties so that
  // one step of induction closes. Places are the ring entries between head and
  // tail (four to a word), the read in flight, the queue entries and the spill
  // register.
  localparam int unsigned PLACES = N_ORDERS + 4 + 2;

  logic [PLACES-1:0]                  place_used;
  logic [PLACES-1:0][ORDER_IDX_W-1:0] place_slot;

  always_comb begin
    for (int i = 0; i < N_ORDERS; i++) begin
      place_used[i] = ORDER_IDX_W'(ORDER_IDX_W'(i) - dut.ring_head) < dut.ring_count;
      place_slot[i] = dut.u_ring.g_flops.mem[i/4][(i%4)*ORDER_IDX_W+:ORDER_IDX_W];
    end
    for (int i = 0; i < 4; i++) begin
      place_used[N_ORDERS+i] = 3'(i) < dut.queue_count;
      place_slot[N_ORDERS+i] = dut.queue_slot[i];
    end
    place_used[N_ORDERS+4] = dut.read_pending;
    place_slot[N_ORDERS+4] = dut.ring_rdata;
    place_used[N_ORDERS+5] = dut.spill_valid;
    place_slot[N_ORDERS+5] = dut.spill_slot;
  end

  logic [N_ORDERS-1:0]             held_right;
  logic [  PLACES-1:0][PLACES-1:0] distinct;

  for (genvar i = 0; i < PLACES; i++) begin : g_self
    for (genvar j = 0; j <= i; j++) begin : g_before
      assign distinct[i][j] = 1'b1;
    end
  end

  for (genvar slot = 0; slot < N_ORDERS; slot++) begin : g_slot
    logic held;
    logic expected;

    always_comb begin
      held = 1'b0;
      for (int i = 0; i < PLACES; i++) begin
        if (place_used[i] && place_slot[i] == ORDER_IDX_W'(slot)) held = 1'b1;
      end
    end

    assign expected = swept ? !owned[slot] : (slot < 32'(sweep_addr));

    assign held_right[slot] = held == expected;
  end

  for (genvar i = 0; i < PLACES; i++) begin : g_place
    for (genvar j = i + 1; j < PLACES; j++) begin : g_other
      assign distinct[i][j] = !place_used[i] || !place_used[j] || place_slot[i] != place_slot[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && swept) begin
      p_pop_free : assert (!pop || !owned[head_slot]);
      p_conserved : assert (free_count + owned_count == LIVE_W'(N_ORDERS));
      p_head_ready : assert (free_count == '0 || head_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && started) begin
      p_owned_count : assert (owned_count == LIVE_W'($countones(owned)));
      p_held : assert (&held_right);
      p_distinct : assert (&distinct);
      p_ring_tail : assert (dut.ring_tail == ORDER_IDX_W'(dut.ring_head + dut.ring_count));
      p_ring_bound : assert (dut.ring_count <= LIVE_W'(N_ORDERS));
      p_queue_bound : assert (dut.occupancy <= 3'(4));
      p_spill_full : assert (!dut.spill_valid || dut.occupancy == 3'(4));
    end
    if (rst_n && swept) begin
      p_ring_feeds : assert (dut.ring_count == '0 || dut.occupancy >= 3'(3));
      p_read_feeds : assert (!dut.read_pending || dut.occupancy >= 3'(3));
    end
  end

  // The sweep loads one slot a cycle while the queue fills from the ring
  always_comb begin
    if (rst_n && started && !swept) begin
      p_sweep_range : assert (32'(sweep_addr) < SWEEP_END);
      p_sweep_owned : assert (owned == '0 && !dut.spill_valid);
      p_sweep_tail :
      assert (32'(sweep_addr) > N_ORDERS || dut.ring_tail == ORDER_IDX_W'(sweep_addr));
      p_sweep_count :
      assert (32'(free_count) == ((32'(sweep_addr) < N_ORDERS) ? 32'(sweep_addr) : N_ORDERS));
      p_sweep_fill :
      assert (32'(dut.occupancy) == ((32'(sweep_addr) >= 5) ? 4 :
                                                     (32'(sweep_addr) >= 1) ? 32'(sweep_addr) - 1 : 0));
      p_sweep_read : assert (dut.read_pending == (32'(sweep_addr) >= 2 && 32'(sweep_addr) <= 5));
    end
  end

endmodule
