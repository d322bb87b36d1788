// =============================================================================
// pbr_ingress_checker.sv : strategy port adapter assertions
// =============================================================================

module pbr_ingress_checker
  import pbr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enable,
    input logic                      s_tvalid,
    input logic                      s_tready,
    input logic                      s_tlast,
    input logic       [  AXIS_W-1:0] s_tdata,
    input logic       [         3:0] beat,
    input logic                      payload_valid,
    input logic                      payload_ready,
    input beat_t                     payload_data,
    input logic                      req_in_valid,
    input logic                      req_in_ready,
    input op_kind_e                  req_in_kind,
    input check_map_t                req_in_fail,
    input logic       [TRADER_W-1:0] req_in_trader,
    input logic                      req_valid,
    input logic                      req_ready,
    input req_t                      req_data
);

  // ---------------------------------------------------------------------------
  // Strategy port
  // ---------------------------------------------------------------------------
  property p_closed_until_enabled;
    @(posedge clk) !rst_n || !enable |-> !s_tready;
  endproperty
  a_closed_until_enabled :
  assert property (p_closed_until_enabled);

  property p_beat_bound;
    @(posedge clk) disable iff (!rst_n) beat <= 4'(BEATS_LONG);
  endproperty
  a_beat_bound :
  assert property (p_beat_bound);

  // ---------------------------------------------------------------------------
  // Payload channel
  // ---------------------------------------------------------------------------
  property p_payload_held;
    @(posedge clk) disable iff (!rst_n) payload_valid && !payload_ready |=> payload_valid;
  endproperty
  a_payload_held :
  assert property (p_payload_held);

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) payload_valid && !payload_ready |=> $stable(
        payload_data
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable);

  // The buffered copy of a frame never exceeds eight beats
  property p_payload_closed;
    @(posedge clk) disable iff (!rst_n)
      payload_valid && beat == 4'(BEATS_LONG - 1) |-> payload_data.last;
  endproperty
  a_payload_closed :
  assert property (p_payload_closed);

  property p_payload_in_frame;
    @(posedge clk) disable iff (!rst_n) payload_valid |-> beat < 4'(BEATS_LONG);
  endproperty
  a_payload_in_frame :
  assert property (p_payload_in_frame);

  // ---------------------------------------------------------------------------
  // Request channel
  // ---------------------------------------------------------------------------
  property p_request_on_last;
    @(posedge clk) disable iff (!rst_n) req_in_valid |-> s_tvalid && s_tready && s_tlast;
  endproperty
  a_request_on_last :
  assert property (p_request_on_last);

  property p_request_fits;
    @(posedge clk) disable iff (!rst_n) req_in_valid |-> req_in_ready;
  endproperty
  a_request_fits :
  assert property (p_request_fits);

  property p_malformed_alone;
    @(posedge clk) disable iff (!rst_n)
      req_in_valid && req_in_kind == OP_MALFORMED |-> req_in_fail == 32'h1;
  endproperty
  a_malformed_alone :
  assert property (p_malformed_alone);

  property p_field_bits_only;
    @(posedge clk) disable iff (!rst_n)
      req_in_valid && req_in_kind != OP_MALFORMED |-> (req_in_fail & ~FIELD_MASK) == '0;
  endproperty
  a_field_bits_only :
  assert property (p_field_bits_only);

  // Trader of the frame, taken from beat 0 as it arrives
  logic [RAW_TRADER_W-1:0] frame_trader;

  always_ff @(posedge clk) begin
    if (s_tvalid && s_tready && beat == '0) frame_trader <= s_tdata[B0_TRADER_LSB+:RAW_TRADER_W];
  end

  property p_new_trader;
    @(posedge clk) disable iff (!rst_n)
      req_in_valid && req_in_kind == OP_NEW |->
      req_in_trader == frame_trader[TRADER_W-1:0];
  endproperty
  a_new_trader :
  assert property (p_new_trader);

  property p_bad_trader;
    @(posedge clk) disable iff (!rst_n)
      req_in_valid && req_in_kind == OP_NEW && frame_trader >= RAW_TRADER_W'(N_TRADERS) |->
      req_in_fail[CHK_BAD_ACCOUNT];
  endproperty
  a_bad_trader :
  assert property (p_bad_trader);

  // Replaces and cancels name no trader
  property p_no_trader;
    @(posedge clk) disable iff (!rst_n) req_in_valid && req_in_kind != OP_NEW |-> req_in_trader == '0;
  endproperty
  a_no_trader :
  assert property (p_no_trader);

  property p_request_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req_data
    );
  endproperty
  a_request_held :
  assert property (p_request_held);

endmodule

bind pbr_ingress pbr_ingress_checker u_pbr_ingress_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .s_tvalid     (s_tvalid),
    .s_tready     (s_tready),
    .s_tlast      (s_tlast),
    .s_tdata      (s_tdata),
    .beat         (beat),
    .payload_valid(payload_valid),
    .payload_ready(payload_ready),
    .payload_data (payload_data),
    .req_in_valid (req_in_valid),
    .req_in_ready (req_in_ready),
    .req_in_kind  (req_in_data.kind),
    .req_in_fail  (req_in_data.fail),
    .req_in_trader(req_in_data.trader),
    .req_valid    (req.valid),
    .req_ready    (req.ready),
    .req_data     (req.data)
);
