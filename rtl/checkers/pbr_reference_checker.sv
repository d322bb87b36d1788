// =============================================================================
// pbr_reference_checker.sv : reference ingest and table assertions
// =============================================================================

module pbr_reference_checker
  import pbr_pkg::*;
#(
    parameter int unsigned STAGES = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic   [   TIME_W-1:0]                tod,
    input logic                                  s_ref_tvalid,
    input logic                                  s_ref_tready,
    input logic                                  sweep,
    input logic                                  sweep_done,
    input logic   [  SWEEP_W-1:0]                sweep_addr,
    input logic                                  invalidate,
    input logic                                  clear_quote,
    input logic   [SYM_IDX_W-1:0]                invalidate_index,
    input logic                                  head_valid,
    input logic                                  head_drop,
    input logic                                  head_quote,
    input logic   [SYM_IDX_W-1:0]                head_index,
    input logic                                  spare_valid,
    input logic                                  spare_drop,
    input logic                                  spare_quote,
    input logic   [SYM_IDX_W-1:0]                spare_index,
    input logic                                  kill_incoming,
    input logic   [     STAGES:1]                stage_valid,
    input logic   [     STAGES:1][SYM_IDX_W-1:0] stage_index,
    input logic                                  write_enable,
    input logic                                  write_live,
    input logic   [   TIME_W-1:0]                write_time,
    input logic                                  quote_valid,
    input logic   [SYM_IDX_W-1:0]                quote_index,
    input logic                                  quote_we,
    input logic   [SYM_IDX_W-1:0]                quote_waddr,
    input quote_t                                quote_wdata
);

  logic                 accept;
  logic [     STAGES:1] stage_hit;
  logic                 slot_hit;
  logic                 slot_quote_hit;
  logic                 quote_stage_hit;
  logic [SYM_IDX_W-1:0] invalidated;

  assign accept = s_ref_tvalid & s_ref_tready;

  always_ff @(posedge clk) begin
    invalidated <= invalidate_index;
  end

  // Live records of the index invalidated in the previous cycle
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage_hit
    assign stage_hit[s] = stage_valid[s] && (stage_index[s] == invalidated);
  end

  assign slot_hit = (head_valid && !head_drop && !head_quote && head_index == invalidated)
      || (spare_valid && !spare_drop && !spare_quote && spare_index == invalidated);

  assign slot_quote_hit = (head_valid && !head_drop && head_quote && head_index == invalidated)
      || (spare_valid && !spare_drop && spare_quote && spare_index == invalidated);

  assign quote_stage_hit = quote_valid && (quote_index == invalidated);

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  property p_closed_in_reset;
    @(posedge clk) !rst_n |-> !s_ref_tready;
  endproperty
  a_closed_in_reset :
  assert property (p_closed_in_reset);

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

  // Once the sweep is done, tready drops only in the cycle after an
  // invalidate or clear, so each of them costs at most one cycle
  property p_held_after_invalidate;
    @(posedge clk) disable iff (!rst_n) sweep_done && !s_ref_tready |-> $past(
        invalidate
    );
  endproperty
  a_held_after_invalidate :
  assert property (p_held_after_invalidate);

  property p_clear_invalidates;
    @(posedge clk) disable iff (!rst_n) clear_quote |-> invalidate;
  endproperty
  a_clear_invalidates :
  assert property (p_clear_invalidates);

  // ---------------------------------------------------------------------------
  // Invalidate and clear against records in flight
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

  property p_clear_clears_quotes;
    @(posedge clk) disable iff (!rst_n) clear_quote |=> !slot_quote_hit && !quote_stage_hit;
  endproperty
  a_clear_clears_quotes :
  assert property (p_clear_clears_quotes);

  // An invalidate alone keeps every quote of its index
  property p_invalidate_keeps_quotes;
    @(posedge clk) disable iff (!rst_n)
        invalidate && !clear_quote && quote_valid && (quote_index == invalidate_index)
        |-> quote_we && (quote_waddr == quote_index) && quote_wdata.seen;
  endproperty
  a_invalidate_keeps_quotes :
  assert property (p_invalidate_keeps_quotes);

  // ---------------------------------------------------------------------------
  // Quote table writers: sweep, then insert clear, then quote path
  // ---------------------------------------------------------------------------
  property p_sweep_writes_zero;
    @(posedge clk) disable iff (!rst_n)
        sweep |-> (quote_we == (32'(sweep_addr) < N_SYMBOLS)) && (quote_wdata == '0)
        && (!quote_we || 32'(quote_waddr) == 32'(sweep_addr));
  endproperty
  a_sweep_writes_zero :
  assert property (p_sweep_writes_zero);

  property p_clear_writes_zero;
    @(posedge clk) disable iff (!rst_n)
        clear_quote && !sweep |-> quote_we && (quote_waddr == invalidate_index)
        && (quote_wdata == '0);
  endproperty
  a_clear_writes_zero :
  assert property (p_clear_writes_zero);

  property p_quote_write_free_port;
    @(posedge clk) disable iff (!rst_n)
        quote_we && !sweep && !clear_quote |-> quote_valid && (quote_waddr == quote_index)
        && quote_wdata.seen;
  endproperty
  a_quote_write_free_port :
  assert property (p_quote_write_free_port);

  property p_quote_waits;
    @(posedge clk) disable iff (!rst_n)
        quote_valid && (sweep || clear_quote) && (quote_index != invalidate_index)
        |=> quote_valid && (quote_index == $past(
        quote_index
    ));
  endproperty
  a_quote_waits :
  assert property (p_quote_waits);

  property p_quote_written;
    @(posedge clk) disable iff (!rst_n) quote_valid && !sweep && !clear_quote |-> quote_we;
  endproperty
  a_quote_written :
  assert property (p_quote_written);

  property p_bid_clamped;
    @(posedge clk) disable iff (!rst_n)
        quote_we |-> !quote_wdata.bid[PRICE_W-1] && (quote_wdata.bid_valid || quote_wdata.bid == '0)
        && (quote_wdata.seen || quote_wdata == '0);
  endproperty
  a_bid_clamped :
  assert property (p_bid_clamped);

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

  property p_quote_not_late;
    @(posedge clk) disable iff (!rst_n)
        quote_we && quote_wdata.seen |-> quote_wdata.written <= $past(
        tod, 2
    );
  endproperty
  a_quote_not_late :
  assert property (p_quote_not_late);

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
    .sweep_done      (sweep_done),
    .sweep_addr      (sweep_addr),
    .invalidate      (invalidate),
    .clear_quote     (clear_quote),
    .invalidate_index(invalidate_index),
    .head_valid      (head_valid),
    .head_drop       (head.drop),
    .head_quote      (head.quote),
    .head_index      (head.index),
    .spare_valid     (spare_valid),
    .spare_drop      (spare.drop),
    .spare_quote     (spare.quote),
    .spare_index     (spare.index),
    .kill_incoming   (kill_incoming),
    .stage_valid     (stage_valid),
    .stage_index     (stage_index),
    .write_enable    (write_enable),
    .write_live      (write_entry.valid),
    .write_time      (write_entry.written),
    .quote_valid     (quote_valid),
    .quote_index     (quote_index),
    .quote_we        (quote_we),
    .quote_waddr     (quote_waddr),
    .quote_wdata     (quote_wdata)
);
