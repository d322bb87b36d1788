// =============================================================================
// pbr_side_link_tx_formal.sv : side link window proof harness
// =============================================================================

module pbr_side_link_tx_formal
  import pbr_link_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic        [      TIMER_W-1:0] replay_timeout,
    input logic        [      TIMER_W-1:0] keepalive_interval,
    input logic                            send_valid,
    input link_op_t                        send_op,
    input logic        [      EPOCH_W-1:0] send_epoch,
    input link_state_e                     link_state,
    input logic        [      EPOCH_W-1:0] epoch,
    input logic                            epoch_new,
    input logic                            epoch_resumed,
    input logic                            init_pending,
    input logic                            peer_valid,
    input logic        [   LINK_SEQ_W-1:0] peer_ack,
    input logic        [LINK_CREDIT_W-1:0] peer_credit,
    input logic                            peer_nak,
    input logic                            nak_request,
    input logic                            frame_ready
);

  logic        send_ready;
  logic        init_taken;
  logic        frame_valid;
  link_frame_t frame;
  logic        send_stale;
  logic        frame_sent;
  link_kind_e  sent_kind;
  logic        replay;
  logic        nak_sent;
  logic        protocol_error;

  pbr_side_link_tx dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .replay_timeout    (replay_timeout),
      .keepalive_interval(keepalive_interval),
      .send_valid        (send_valid),
      .send_ready        (send_ready),
      .send_op           (send_op),
      .send_epoch        (send_epoch),
      .link_state        (link_state),
      .epoch             (epoch),
      .epoch_new         (epoch_new),
      .epoch_resumed     (epoch_resumed),
      .init_pending      (init_pending),
      .init_taken        (init_taken),
      .announced_epoch   ('0),
      .announced_fresh   (1'b0),
      .round             ('0),
      .echo_round        ('0),
      .echo_valid        (1'b0),
      .peer_valid        (peer_valid),
      .peer_ack          (peer_ack),
      .peer_credit       (peer_credit),
      .peer_nak          (peer_nak),
      .nak_request       (nak_request),
      .rx_expected       ('0),
      .credit_count      ('0),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (frame),
      .send_stale        (send_stale),
      .frame_sent        (frame_sent),
      .sent_kind         (sent_kind),
      .replay            (replay),
      .nak_sent          (nak_sent),
      .protocol_error    (protocol_error)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  logic [LINK_SEQ_W-1:0] outstanding;
  logic [LINK_SEQ_W-1:0] replaying;
  logic [LINK_SEQ_W-1:0] sent_offset;

  assign outstanding = dut.tx_head - dut.tx_base;
  assign replaying   = dut.tx_next - dut.tx_base;
  assign sent_offset = frame.seq - dut.tx_base;

  // Whatever the peer acknowledges, the window stays inside the replay
  // buffer and the next frame to send stays inside the window, so no frame
  // is sent that is not held and none is freed before its acknowledgement
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_window : assert (32'(outstanding) <= REPLAY_DEPTH);
      a_next_in_window : assert (replaying <= outstanding);
      a_sent_in_window :
      assert (!(frame_valid && kind_sequenced(frame.kind)) || sent_offset <= outstanding);
      a_new_has_room :
      assert (!(frame_valid && kind_sequenced(
          frame.kind
      ) && sent_offset == outstanding) || 32'(outstanding) < REPLAY_DEPTH);
    end
  end

endmodule
