// =============================================================================
// pbr_reference_checker.sv : reference ingest and table assertions
// =============================================================================

module pbr_reference_checker
  import pbr_pkg::*;
#(
    parameter int unsigned STAGES = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [   TIME_W-1:0]                tod,
    input logic                                s_ref_tvalid,
    input logic                                s_ref_tready,
    input logic                                sweep,
    input logic                                invalidate,
    input logic [SYM_IDX_W-1:0]                invalidate_index,
    input logic                                head_valid,
    input logic                                head_drop,
    input logic [SYM_IDX_W-1:0]                head_index,
    input logic                                spare_valid,
    input logic                                spare_drop,
    input logic [SYM_IDX_W-1:0]                spare_index,
    input logic                                kill_incoming,
    input logic [     STAGES:1]                stage_valid,
    input logic [     STAGES:1][SYM_IDX_W-1:0] stage_index,
    input logic                                write_enable,
    input logic                                write_live,
    input logic [   TIME_W-1:0]                write_time
);

  logic                 accept;
  logic [     STAGES:1] stage_hit;
  logic                 slot_hit;
  logic [SYM_IDX_W-1:0] invalidated;

  assign accept = s_ref_tvalid & s_ref_tready;

  always_ff @(posedge clk) begin
    invalidated <= invalidate_index;
  end

  // Live updates of the index invalidated in the previous cycle
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage_hit
    assign stage_hit[s] = stage_valid[s] && (stage_index[s] == invalidated);
  end

  assign slot_hit = (head_valid && !head_drop && head_index == invalidated)
      || (spare_valid && !spare_drop && spare_index == invalidated);

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  property p_no_accept_in_sweep;
    @(posedge clk) disable iff (!rst_n) sweep |-> !s_ref_tready;
  endproperty
  a_no_accept_in_sweep :
  assert property (p_no_accept_in_sweep);

  property p_ready_when_spare_empty;
    @(posedge clk) disable iff (!rst_n) s_ref_tready |-> !spare_valid;
  endproperty
  a_ready_when_spare_empty :
  assert property (p_ready_when_spare_empty);

  property p_spare_behind_head;
    @(posedge clk) disable iff (!rst_n) spare_valid |-> head_valid;
  endproperty
  a_spare_behind_head :
  assert property (p_spare_behind_head);

  property p_accepted_held;
    @(posedge clk) disable iff (!rst_n) accept && !kill_incoming |=> head_valid;
  endproperty
  a_accepted_held :
  assert property (p_accepted_held);

  // ---------------------------------------------------------------------------
  // Invalidate against updates in flight
  // ---------------------------------------------------------------------------
  property p_invalidate_clears_slots;
    @(posedge clk) disable iff (!rst_n) invalidate |=> !slot_hit;
  endproperty
  a_invalidate_clears_slots :
  assert property (p_invalidate_clears_slots);

  property p_invalidate_clears_stages;
    @(posedge clk) disable iff (!rst_n) invalidate |=> (stage_hit == '0);
  endproperty
  a_invalidate_clears_stages :
  assert property (p_invalidate_clears_stages);

  // ---------------------------------------------------------------------------
  // Update time
  // ---------------------------------------------------------------------------
  // A lookup sees a write from the next cycle on, and its op sampled the time
  // of day three cycles before the lookup.
  property p_written_not_late;
    @(posedge clk) disable iff (!rst_n) write_enable && write_live |-> write_time <= $past(
        tod, 2
    );
  endproperty
  a_written_not_late :
  assert property (p_written_not_late);

endmodule

bind pbr_reference pbr_reference_checker #(
    .STAGES(STAGES)
) u_pbr_reference_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tod             (tod),
    .s_ref_tvalid    (s_ref_tvalid),
    .s_ref_tready    (s_ref_tready),
    .sweep           (sweep),
    .invalidate      (invalidate),
    .invalidate_index(invalidate_index),
    .head_valid      (head_valid),
    .head_drop       (head.drop),
    .head_index      (head.index),
    .spare_valid     (spare_valid),
    .spare_drop      (spare.drop),
    .spare_index     (spare.index),
    .kill_incoming   (kill_incoming),
    .stage_valid     (stage_valid),
    .stage_index     (stage_index),
    .write_enable    (write_enable),
    .write_live      (write_entry.valid),
    .write_time      (write_entry.written)
);
