// =============================================================================
// pbr_side_link_tx_checker.sv : side link window and credit assertions
// =============================================================================

module pbr_side_link_tx_checker
  import pbr_link_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            send_valid,
    input logic                            send_ready,
    input link_op_t                        send_op,
    input link_state_e                     link_state,
    input logic                            epoch_new,
    input logic                            frame_valid,
    input logic                            frame_ready,
    input link_frame_t                     frame,
    input logic        [   LINK_SEQ_W-1:0] tx_base,
    input logic        [   LINK_SEQ_W-1:0] tx_next,
    input logic        [   LINK_SEQ_W-1:0] tx_head,
    input logic        [LINK_CREDIT_W-1:0] tx_credited,
    input logic        [LINK_CREDIT_W-1:0] credit_limit,
    input logic                            queue_take,
    input link_op_t                        queue_head
);

  logic [LINK_SEQ_W-1:0] outstanding;
  logic [LINK_SEQ_W-1:0] replaying;
  logic [LINK_SEQ_W-1:0] sent_seq;
  logic                  fire;

  assign outstanding = tx_head - tx_base;
  assign replaying   = tx_next - tx_base;
  assign sent_seq    = frame.seq - tx_base;
  assign fire        = frame_valid && frame_ready;

  // No frame taken in reset
  a_send_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !send_ready);

  // Window bounds
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= REPLAY_DEPTH);

  a_next_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) replaying <= outstanding);

  // Credits never negative: the credited frames in flight fit the peer's queue
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(LINK_CREDIT_W'(credit_limit - tx_credited)) <= RX_DEPTH);

  a_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) queue_take && kind_queued(
      queue_head.kind
  ) |-> tx_credited != credit_limit);

  // Sequenced frames leave only inside the window and only with the link up
  a_sequenced_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) fire && kind_sequenced(
      frame.kind
  ) |-> link_state == LINK_UP && sent_seq <= outstanding);

  a_only_init_before_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && link_state != LINK_UP |-> frame.kind == KIND_INIT);

  // Frames offered by the core are known sequenced types
  a_send_kind :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> kind_sequenced(
      send_op.kind
  ) && kind_known(
      send_op.kind
  ));

endmodule

bind pbr_side_link_tx pbr_side_link_tx_checker u_pbr_side_link_tx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .send_valid  (send_valid),
    .send_ready  (send_ready),
    .send_op     (send_op),
    .link_state  (link_state),
    .epoch_new   (epoch_new),
    .frame_valid (frame_valid),
    .frame_ready (frame_ready),
    .frame       (frame),
    .tx_base     (tx_base),
    .tx_next     (tx_next),
    .tx_head     (tx_head),
    .tx_credited (tx_credited),
    .credit_limit(credit_limit),
    .queue_take  (queue_take),
    .queue_head  (queue_head)
);
