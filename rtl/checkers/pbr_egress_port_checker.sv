// =============================================================================
// pbr_egress_port_checker.sv : payload buffer and verdict sync assertions
// =============================================================================

module pbr_egress_port_checker
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS     = 64,
    parameter int unsigned FRAME_SLOTS      = 16,
    parameter int unsigned LANES            = 2,
    parameter int unsigned BEAT_PTR_W       = 7,
    parameter int unsigned SLOT_PTR_W       = 5,
    parameter int unsigned FRAME_POSITION_W = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         payload_valid,
    input logic                         payload_ready,
    input beat_t                        payload_data,
    input logic                         write_fire,
    input logic  [FRAME_POSITION_W-1:0] write_position,
    input logic  [      BEAT_PTR_W-1:0] beats_used,
    input logic  [      SLOT_PTR_W-1:0] tail_ptr,
    input logic  [      SLOT_PTR_W-1:0] decide_ptr,
    input logic  [      SLOT_PTR_W-1:0] dispatch_ptr,
    input logic  [      SLOT_PTR_W-1:0] head_ptr,
    input logic                         verdict_hit,
    input logic                         offer,
    input logic  [           LANES-1:0] offer_lane,
    input logic                         drop,
    input logic  [           LANES-1:0] take,
    input logic  [           LANES-1:0] lane_busy,
    input logic                         start,
    input logic                         dispatch_closed,
    input logic                         dispatch_undecided
);

  logic [SLOT_PTR_W-1:0] frames_held;
  logic [SLOT_PTR_W-1:0] frames_decided;
  logic [SLOT_PTR_W-1:0] frames_dispatched;
  logic [     LANES-1:0] lane_start;

  assign frames_held       = tail_ptr - head_ptr;
  assign frames_decided    = decide_ptr - head_ptr;
  assign frames_dispatched = dispatch_ptr - head_ptr;
  assign lane_start        = take & ~lane_busy;

  // ---------------------------------------------------------------------------
  // Payload channel
  // ---------------------------------------------------------------------------
  property p_payload_held;
    @(posedge clk) disable iff (!rst_n)
      payload_valid && !payload_ready |=> payload_valid && $stable(
        payload_data
    );
  endproperty
  a_payload_held :
  assert property (p_payload_held);

  property p_frame_length;
    @(posedge clk) disable iff (!rst_n)
      write_fire && write_position == FRAME_POSITION_W'(BEATS_LONG - 1) |-> payload_data.last;
  endproperty
  a_frame_length :
  assert property (p_frame_length);

  // ---------------------------------------------------------------------------
  // Buffer bounds
  // ---------------------------------------------------------------------------
  property p_beats_bound;
    @(posedge clk) disable iff (!rst_n) beats_used <= BEAT_PTR_W'(BUFFER_BEATS);
  endproperty
  a_beats_bound :
  assert property (p_beats_bound);

  property p_frames_bound;
    @(posedge clk) disable iff (!rst_n) frames_held <= SLOT_PTR_W'(FRAME_SLOTS);
  endproperty
  a_frames_bound :
  assert property (p_frames_bound);

  // Head, dispatch, decide and tail pointers stay in that order
  property p_decided_bound;
    @(posedge clk) disable iff (!rst_n) frames_decided <= frames_held;
  endproperty
  a_decided_bound :
  assert property (p_decided_bound);

  property p_dispatched_bound;
    @(posedge clk) disable iff (!rst_n) frames_dispatched <= frames_decided;
  endproperty
  a_dispatched_bound :
  assert property (p_dispatched_bound);

  // ---------------------------------------------------------------------------
  // Verdict sync
  // ---------------------------------------------------------------------------
  property p_verdict_finds_frame;
    @(posedge clk) disable iff (!rst_n) verdict_hit |-> decide_ptr != tail_ptr;
  endproperty
  a_verdict_finds_frame :
  assert property (p_verdict_finds_frame);

  property p_offer_lane;
    @(posedge clk) disable iff (!rst_n) offer |-> $onehot(
        offer_lane
    );
  endproperty
  a_offer_lane :
  assert property (p_offer_lane);

  // A message starts only on the lane that offered it, and only when approved
  property p_start_offered;
    @(posedge clk) disable iff (!rst_n) lane_start != '0 |-> offer && lane_start == offer_lane;
  endproperty
  a_start_offered :
  assert property (p_start_offered);

  property p_start_lane;
    @(posedge clk) disable iff (!rst_n) start == (lane_start != '0);
  endproperty
  a_start_lane :
  assert property (p_start_lane);

  // Registered compares match the pointers
  property p_closed_flag;
    @(posedge clk) disable iff (!rst_n) dispatch_closed == (dispatch_ptr != tail_ptr);
  endproperty
  a_closed_flag :
  assert property (p_closed_flag);

  property p_undecided_flag;
    @(posedge clk) disable iff (!rst_n) dispatch_undecided == (dispatch_ptr == decide_ptr);
  endproperty
  a_undecided_flag :
  assert property (p_undecided_flag);

  property p_drop_alone;
    @(posedge clk) disable iff (!rst_n) drop |-> lane_start == '0;
  endproperty
  a_drop_alone :
  assert property (p_drop_alone);

endmodule

bind pbr_egress_port pbr_egress_port_checker #(
    .BUFFER_BEATS    (BUFFER_BEATS),
    .FRAME_SLOTS     (FRAME_SLOTS),
    .LANES           (LANES),
    .BEAT_PTR_W      (BEAT_PTR_W),
    .SLOT_PTR_W      (SLOT_PTR_W),
    .FRAME_POSITION_W(FRAME_POSITION_W)
) u_pbr_egress_port_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .payload_valid     (payload_valid),
    .payload_ready     (payload_ready),
    .payload_data      (payload_data),
    .write_fire        (write_fire),
    .write_position    (write_position),
    .beats_used        (beats_used),
    .tail_ptr          (tail_ptr),
    .decide_ptr        (decide_ptr),
    .dispatch_ptr      (dispatch_ptr),
    .head_ptr          (head_ptr),
    .verdict_hit       (verdict_hit),
    .offer             (offer),
    .offer_lane        (offer_lane),
    .drop              (drop),
    .take              (take),
    .lane_busy         (lane_busy),
    .start             (start),
    .dispatch_closed   (dispatch_closed),
    .dispatch_undecided(dispatch_undecided)
);
