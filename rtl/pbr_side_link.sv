// =============================================================================
// pbr_side_link.sv : side link layer between two gates
// =============================================================================

module pbr_side_link
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY, in the link clock domain
    input  logic              link_clk,
    input  logic              link_rst_n,
    input  logic              phy_link_up,
    output logic              phy_tx_valid,
    input  logic              phy_tx_ready,
    output logic [FLIT_W-1:0] phy_tx_flit,
    input  logic              phy_rx_valid,
    input  logic [FLIT_W-1:0] phy_rx_flit,

    // Timers
    input logic [TIMER_W-1:0] replay_timeout,
    input logic [TIMER_W-1:0] keepalive_interval,
    input logic [TIMER_W-1:0] init_retry,

    // Frames to and from the core
    input  logic                   send_valid,
    output logic                   send_ready,
    input  link_op_t               send_op,
    input  logic     [EPOCH_W-1:0] send_epoch,
    output logic                   receive_valid,
    input  logic                   receive_ready,
    output link_op_t               receive_op,
    input  logic                   void_walk_active,
    input  logic                   restore_in_pipeline,

    // Status
    output logic               phy_up,
    output logic               epoch_established,
    output logic [EPOCH_W-1:0] epoch,
    output logic               fresh,
    output logic               peer_fresh,

    output logic         deny_valid,
    output link_op_t     deny,
    output link_events_t events
);

  // ---------------------------------------------------------------------------
  // Flit FIFOs and PHY registers
  // ---------------------------------------------------------------------------
  logic              link_up;
  logic              link_reset_seen;
  logic              tx_flit_valid;
  logic              tx_flit_ready;
  logic [FLIT_W-1:0] tx_flit;
  logic              rx_flit_valid;
  logic [FLIT_W-1:0] rx_flit;

  pbr_side_link_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .tx_flit_valid  (tx_flit_valid),
      .tx_flit_ready  (tx_flit_ready),
      .tx_flit        (tx_flit),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit        (rx_flit),
      .phy_up         (phy_up),
      .link_up        (link_up),
      .link_reset_seen(link_reset_seen),
      .link_clk       (link_clk),
      .link_rst_n     (link_rst_n),
      .phy_link_up    (phy_link_up),
      .phy_tx_valid   (phy_tx_valid),
      .phy_tx_ready   (phy_tx_ready),
      .phy_tx_flit    (phy_tx_flit),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rx_flit    (phy_rx_flit)
  );

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  logic        tx_frame_valid;
  logic        tx_frame_ready;
  link_frame_t tx_frame;
  logic        rx_frame_valid;
  link_frame_t rx_frame;
  logic        crc_error;
  logic        flit_dropped;

  pbr_side_link_tx_frame u_tx_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (!link_up),
      .frame_valid(tx_frame_valid),
      .frame_ready(tx_frame_ready),
      .frame      (tx_frame),
      .flit_valid (tx_flit_valid),
      .flit_ready (tx_flit_ready),
      .flit       (tx_flit)
  );

  pbr_side_link_rx_frame u_rx_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (!link_up),
      .flit_valid  (rx_flit_valid),
      .flit        (rx_flit),
      .frame_valid (rx_frame_valid),
      .frame       (rx_frame),
      .crc_error   (crc_error),
      .flit_dropped(flit_dropped)
  );

  // ---------------------------------------------------------------------------
  // Rounds and epochs
  // ---------------------------------------------------------------------------
  link_state_e               link_state;
  logic                      init_valid;
  logic                      init_pending;
  logic                      init_taken;
  logic        [EPOCH_W-1:0] announced_epoch;
  logic                      announced_fresh;
  logic        [ROUND_W-1:0] round;
  logic        [ROUND_W-1:0] echo_round;
  logic                      echo_valid;
  logic                      epoch_new;
  logic                      epoch_resumed;
  logic                      peer_started_fresh;
  logic                      epoch_error;

  pbr_side_link_init u_init (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (link_up),
      .link_reset_seen(link_reset_seen),
      .fresh          (fresh),
      .init_retry     (init_retry),
      .init_valid     (init_valid),
      .init_frame     (rx_frame),
      .init_pending   (init_pending),
      .init_taken     (init_taken),
      .link_state     (link_state),
      .epoch          (epoch),
      .announced_epoch(announced_epoch),
      .announced_fresh(announced_fresh),
      .round          (round),
      .echo_round     (echo_round),
      .echo_valid     (echo_valid),
      .epoch_new      (epoch_new),
      .epoch_resumed  (epoch_resumed),
      .peer_fresh     (peer_started_fresh),
      .protocol_error (epoch_error)
  );

  assign epoch_established = link_state == LINK_UP;

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------
  logic                           peer_valid;
  logic       [   LINK_SEQ_W-1:0] peer_ack;
  logic       [LINK_CREDIT_W-1:0] peer_credit;
  logic                           peer_nak;
  logic                           nak_request;
  logic       [   LINK_SEQ_W-1:0] rx_expected;
  logic       [LINK_CREDIT_W-1:0] credit_count;
  logic                           frame_accepted;
  link_kind_e                     accepted_kind;
  logic                           frame_dropped;
  logic                           rx_error;

  pbr_side_link_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_state         (link_state),
      .epoch              (epoch),
      .epoch_new          (epoch_new),
      .epoch_resumed      (epoch_resumed),
      .void_walk_active   (void_walk_active),
      .restore_in_pipeline(restore_in_pipeline),
      .frame_valid        (rx_frame_valid),
      .frame              (rx_frame),
      .crc_error          (crc_error),
      .init_valid         (init_valid),
      .peer_valid         (peer_valid),
      .peer_ack           (peer_ack),
      .peer_credit        (peer_credit),
      .peer_nak           (peer_nak),
      .nak_request        (nak_request),
      .rx_expected        (rx_expected),
      .credit_count       (credit_count),
      .receive_valid      (receive_valid),
      .receive_ready      (receive_ready),
      .receive_op         (receive_op),
      .deny_valid         (deny_valid),
      .deny               (deny),
      .fresh              (fresh),
      .frame_accepted     (frame_accepted),
      .accepted_kind      (accepted_kind),
      .frame_dropped      (frame_dropped),
      .protocol_error     (rx_error)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------
  logic       send_stale;
  logic       frame_sent;
  link_kind_e sent_kind;
  logic       replay;
  logic       nak_sent;
  logic       tx_error;

  pbr_side_link_tx u_tx (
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
      .announced_epoch   (announced_epoch),
      .announced_fresh   (announced_fresh),
      .round             (round),
      .echo_round        (echo_round),
      .echo_valid        (echo_valid),
      .peer_valid        (peer_valid),
      .peer_ack          (peer_ack),
      .peer_credit       (peer_credit),
      .peer_nak          (peer_nak),
      .nak_request       (nak_request),
      .rx_expected       (rx_expected),
      .credit_count      (credit_count),
      .frame_valid       (tx_frame_valid),
      .frame_ready       (tx_frame_ready),
      .frame             (tx_frame),
      .send_stale        (send_stale),
      .frame_sent        (frame_sent),
      .sent_kind         (sent_kind),
      .replay            (replay),
      .nak_sent          (nak_sent),
      .protocol_error    (tx_error)
  );

  // ---------------------------------------------------------------------------
  // Peer started fresh, until this chip's VOID_DONE is queued
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_fresh <= 1'b0;
    end else if (epoch_new) begin
      peer_fresh <= peer_started_fresh;
    end else if (send_valid && send_ready && !send_stale && send_op.kind == KIND_VOID_DONE) begin
      peer_fresh <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.frame_sent     <= frame_sent;
      events.sent_kind      <= sent_kind;
      events.frame_accepted <= frame_accepted;
      events.accepted_kind  <= accepted_kind;
      events.replay         <= replay;
      events.crc_error      <= crc_error;
      events.flit_dropped   <= flit_dropped;
      events.frame_dropped  <= frame_dropped;
      events.send_stale     <= send_stale;
      events.nak_sent       <= nak_sent;
      events.nak_received   <= peer_nak;
      events.protocol_error <= rx_error || tx_error || epoch_error;
      events.epoch_new      <= epoch_new;
      events.epoch_resumed  <= epoch_resumed;
    end
  end

endmodule
