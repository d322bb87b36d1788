// =============================================================================
// pbr_side_link_rx.sv : side link sequence check and receive queue
// =============================================================================

module pbr_side_link_rx
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input link_state_e               link_state,
    input logic        [EPOCH_W-1:0] epoch,
    input logic                      epoch_new,
    input logic                      epoch_resumed,
    input logic                      void_walk_active,
    input logic                      restore_in_pipeline,

    // Frames out of the framer
    input logic        frame_valid,
    input link_frame_t frame,
    input logic        crc_error,

    output logic init_valid,

    // Acknowledgement, credit and NAK toward the transmit side
    output logic                     peer_valid,
    output logic [   LINK_SEQ_W-1:0] peer_ack,
    output logic [LINK_CREDIT_W-1:0] peer_credit,
    output logic                     peer_nak,
    output logic                     nak_request,
    output logic [   LINK_SEQ_W-1:0] rx_expected,
    output logic [LINK_CREDIT_W-1:0] credit_count,

    // Receive queue toward the core
    output logic     receive_valid,
    input  logic     receive_ready,
    output link_op_t receive_op,

    output logic     deny_valid,
    output link_op_t deny,
    output logic     fresh,

    output logic       frame_accepted,
    output link_kind_e accepted_kind,
    output logic       frame_dropped,
    output logic       protocol_error
);

  // ---------------------------------------------------------------------------
  // Frame classes
  // ---------------------------------------------------------------------------
  link_op_t received;
  logic     current;
  logic     sequenced;
  logic     in_sequence;
  logic     accept;
  logic     misplaced;
  logic     enqueue;
  logic     void_done;
  logic     nak_armed;
  logic     pop;
  logic     void_done_seen;

  // Credits keep the queue from filling, which its checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic     queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign received.kind = frame.kind;
  assign received.level = frame.level;
  assign received.index = frame.index;
  assign received.amount = frame.amount;

  assign init_valid = frame_valid && frame.kind == KIND_INIT;
  assign current = frame_valid && frame.kind != KIND_INIT && link_state == LINK_UP &&
                   frame.epoch == epoch;
  assign peer_valid = current && kind_known(frame.kind);
  assign peer_ack = frame.ack;
  assign peer_credit = frame.credit;
  assign peer_nak = peer_valid && frame.kind == KIND_NAK;

  assign sequenced = peer_valid && kind_sequenced(frame.kind);
  assign in_sequence = frame.seq == rx_expected;
  assign accept = sequenced && in_sequence;

  // REQUEST and GRANT while fresh or walking, and RESTORE or VOID_DONE while
  // not fresh, are accepted in sequence and then dropped. A chip that has
  // accepted VOID_DONE takes a REQUEST behind it although it is fresh until
  // its RESTOREs commit, because the receive queue keeps the REQUEST behind
  // them.
  assign misplaced = accept && (((frame.kind == KIND_REQUEST || frame.kind == KIND_GRANT) &&
                                 ((fresh && !void_done_seen) || void_walk_active)) ||
                                ((frame.kind == KIND_RESTORE || frame.kind == KIND_VOID_DONE) &&
                                 (!fresh || void_done_seen)));
  assign enqueue = accept && kind_queued(frame.kind) && !misplaced;
  assign void_done = accept && frame.kind == KIND_VOID_DONE && !misplaced;

  assign deny_valid = accept && frame.kind == KIND_DENY;
  assign deny = received;

  assign frame_accepted = accept && !misplaced;
  assign accepted_kind = frame.kind;
  assign frame_dropped = (frame_valid && frame.kind != KIND_INIT && !(peer_valid &&
                                                                      (!sequenced || in_sequence))) ||
                         misplaced;
  assign protocol_error = (frame_valid && !kind_known(frame.kind)) || misplaced;

  // ---------------------------------------------------------------------------
  // Sequence and NAK
  // ---------------------------------------------------------------------------
  // One NAK per run of dropped frames, armed again by the next accepted one
  assign nak_request = nak_armed && link_state == LINK_UP &&
                       ((sequenced && !in_sequence) || crc_error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_expected <= '0;
      nak_armed   <= 1'b1;
    end else if (epoch_new) begin
      rx_expected <= '0;
      nak_armed   <= 1'b1;
    end else if (epoch_resumed || accept) begin
      rx_expected <= rx_expected + LINK_SEQ_W'(accept);
      nak_armed   <= 1'b1;
    end else if (nak_request) begin
      nak_armed <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive queue and credits
  // ---------------------------------------------------------------------------
  logic [LINK_CREDIT_W-1:0] freed;

  assign pop = receive_valid && receive_ready;
  assign credit_count = freed + LINK_CREDIT_W'(RX_DEPTH);

  // Credited frames dropped as misplaced free their place at once
  always_ff @(posedge clk) begin
    if (!rst_n || epoch_new) begin
      freed <= '0;
    end else begin
      freed <= freed + LINK_CREDIT_W'(pop) + LINK_CREDIT_W'(misplaced && kind_queued(frame.kind));
    end
  end

  pbr_side_link_queue #(
      .T    (link_op_t),
      .DEPTH(RX_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (epoch_new),
      .in_valid (enqueue),
      .in_ready (queue_ready),
      .in_data  (received),
      .out_valid(receive_valid),
      .out_ready(receive_ready),
      .out_data (receive_op),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Fresh until VOID_DONE and every RESTORE before it are applied
  // ---------------------------------------------------------------------------
  logic [$clog2(RX_DEPTH + 1)-1:0] restores_queued;
  logic                            restore_in;
  logic                            restore_out;

  assign restore_in  = enqueue && frame.kind == KIND_RESTORE;
  assign restore_out = pop && receive_op.kind == KIND_RESTORE;

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_new) begin
      restores_queued <= '0;
    end else begin
      restores_queued <= restores_queued + ($bits(restores_queued))'(restore_in) -
          ($bits(restores_queued))'(restore_out);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh          <= 1'b1;
      void_done_seen <= 1'b0;
    end else if (epoch_new) begin
      void_done_seen <= 1'b0;
    end else if (void_done) begin
      void_done_seen <= 1'b1;
    end else if (void_done_seen && restores_queued == '0 && !restore_in_pipeline) begin
      fresh          <= 1'b0;
      void_done_seen <= 1'b0;
    end
  end

endmodule
