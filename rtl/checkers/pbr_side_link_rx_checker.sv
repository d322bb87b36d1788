// =============================================================================
// pbr_side_link_rx_checker.sv : side link delivery and receive queue assertions
// =============================================================================

module pbr_side_link_rx_checker
  import pbr_link_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         epoch_new,
    input logic                         frame_valid,
    input link_frame_t                  frame,
    input logic                         accept,
    input logic                         enqueue,
    input logic                         queue_ready,
    input logic        [LINK_SEQ_W-1:0] rx_expected,
    input logic                         receive_valid,
    input logic                         receive_ready,
    input link_op_t                     receive_op,
    input logic                         fresh
);

  // Exactly once and in order: a frame is accepted only with the expected
  // number, which then steps by one
  a_accept_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> frame_valid && frame.seq == rx_expected);

  a_expected_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_new |=> rx_expected == $past(
      rx_expected
  ) + LINK_SEQ_W'($past(
      accept
  )));

  // Credits keep a place for every queued frame
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue |-> queue_ready);

  // Receive handshake
  a_receive_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !receive_valid);

  a_receive_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      receive_valid && !receive_ready ##1 !epoch_new |-> receive_valid && $stable(
      receive_op
  ));

  a_receive_kind :
  assert property (@(posedge clk) disable iff (!rst_n) receive_valid |-> kind_queued(
      receive_op.kind
  ));

  // A chip stops being fresh only through a core reset
  a_fresh_once :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh |=> !fresh);

endmodule

bind pbr_side_link_rx pbr_side_link_rx_checker u_pbr_side_link_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .epoch_new    (epoch_new),
    .frame_valid  (frame_valid),
    .frame        (frame),
    .accept       (accept),
    .enqueue      (enqueue),
    .queue_ready  (queue_ready),
    .rx_expected  (rx_expected),
    .receive_valid(receive_valid),
    .receive_ready(receive_ready),
    .receive_op   (receive_op),
    .fresh        (fresh)
);
