// =============================================================================
// pbr_side_link_tx.sv : side link transmit queue, replay and timers
// =============================================================================

module pbr_side_link_tx
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TIMER_W-1:0] replay_timeout,
    input logic [TIMER_W-1:0] keepalive_interval,

    // Frames from the core
    input  logic                   send_valid,
    output logic                   send_ready,
    input  link_op_t               send_op,
    input  logic     [EPOCH_W-1:0] send_epoch,

    // Link state and INIT contents
    input  link_state_e               link_state,
    input  logic        [EPOCH_W-1:0] epoch,
    input  logic                      epoch_new,
    input  logic                      epoch_resumed,
    input  logic                      init_pending,
    output logic                      init_taken,
    input  logic        [EPOCH_W-1:0] announced_epoch,
    input  logic                      announced_fresh,
    input  logic        [ROUND_W-1:0] round,
    input  logic        [ROUND_W-1:0] echo_round,
    input  logic                      echo_valid,

    // Acknowledgement, credit and NAK from the receive side
    input logic                     peer_valid,
    input logic [   LINK_SEQ_W-1:0] peer_ack,
    input logic [LINK_CREDIT_W-1:0] peer_credit,
    input logic                     peer_nak,
    input logic                     nak_request,
    input logic [   LINK_SEQ_W-1:0] rx_expected,
    input logic [LINK_CREDIT_W-1:0] credit_count,

    // Frames to the framer
    output logic        frame_valid,
    input  logic        frame_ready,
    output link_frame_t frame,

    output logic       send_stale,
    output logic       frame_sent,
    output link_kind_e sent_kind,
    output logic       replay,
    output logic       nak_sent,
    output logic       protocol_error
);

  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_INIT,
    SOURCE_NAK,
    SOURCE_REPLAY,
    SOURCE_NEW,
    SOURCE_IDLE
  } source_e;

  // ---------------------------------------------------------------------------
  // Transmit queue
  // ---------------------------------------------------------------------------
  // A frame made in an earlier epoch is taken and dropped, so that an op
  // issued before the epoch changed never sends its frame
  logic     queue_valid;
  logic     queue_take;
  link_op_t queue_head;
  logic     queue_ready;
  logic     stale;

  assign stale      = send_epoch != epoch;
  assign send_ready = queue_ready;
  assign send_stale = send_valid && send_ready && stale;

  pbr_side_link_queue #(
      .T    (link_op_t),
      .DEPTH(TX_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (epoch_new),
      .in_valid (send_valid && !stale),
      .in_ready (queue_ready),
      .in_data  (send_op),
      .out_valid(queue_valid),
      .out_ready(queue_take),
      .out_data (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Window, credits and acknowledgement
  // ---------------------------------------------------------------------------
  logic [   LINK_SEQ_W-1:0] tx_base;
  logic [   LINK_SEQ_W-1:0] tx_next;
  logic [   LINK_SEQ_W-1:0] tx_head;
  logic [LINK_CREDIT_W-1:0] tx_credited;
  logic [LINK_CREDIT_W-1:0] credit_limit;
  logic [   LINK_SEQ_W-1:0] outstanding;
  logic [   LINK_SEQ_W-1:0] acked;
  logic                     ack_in_window;
  logic                     ack_frees;
  logic [   LINK_SEQ_W-1:0] base_after_ack;
  logic                     next_behind;
  logic                     window_room;
  logic                     credit_room;
  logic                     rewind;
  logic                     replay_expired;

  assign outstanding = tx_head - tx_base;
  assign acked = peer_ack - tx_base;
  assign ack_in_window = acked <= outstanding;
  assign ack_frees = peer_valid && ack_in_window && acked != '0;
  assign base_after_ack = (peer_valid && ack_in_window) ? peer_ack : tx_base;
  assign next_behind = (tx_next - tx_base) < acked;
  assign window_room = outstanding < LINK_SEQ_W'(REPLAY_DEPTH);
  assign credit_room = tx_credited != credit_limit;
  assign protocol_error = peer_valid && !ack_in_window;

  // A NAK or the replay timer sends again from the oldest frame not acknowledged
  assign rewind = (peer_nak && base_after_ack != tx_head) || replay_expired || epoch_resumed;
  assign replay = rewind;

  // ---------------------------------------------------------------------------
  // Frame choice
  // ---------------------------------------------------------------------------
  source_e  source;
  logic     nak_pending;
  logic     keepalive_due;
  logic     fire;
  link_op_t replayed;

  always_comb begin
    source = SOURCE_NONE;
    if (link_state == LINK_INIT) begin
      if (init_pending) source = SOURCE_INIT;
    end else if (link_state == LINK_UP) begin
      if (init_pending) source = SOURCE_INIT;
      else if (nak_pending) source = SOURCE_NAK;
      else if (tx_next != tx_head) source = SOURCE_REPLAY;
      else if (queue_valid && window_room && (!kind_queued(queue_head.kind) || credit_room))
        source = SOURCE_NEW;
      else if (keepalive_due) source = SOURCE_IDLE;
    end
  end

  assign frame_valid = source != SOURCE_NONE;
  assign fire        = frame_valid && frame_ready;
  assign init_taken  = fire && source == SOURCE_INIT;
  assign queue_take  = fire && source == SOURCE_NEW;
  assign nak_sent    = fire && source == SOURCE_NAK;
  assign frame_sent  = queue_take;
  assign sent_kind   = queue_head.kind;

  always_comb begin
    frame        = '0;
    frame.epoch  = epoch;
    frame.ack    = rx_expected;
    frame.credit = credit_count;
    case (source)
      SOURCE_INIT: begin
        frame.kind                             = KIND_INIT;
        frame.epoch                            = announced_epoch;
        frame.ack                              = '0;
        frame.credit                           = '0;
        frame.amount[INIT_FRESH]               = announced_fresh;
        frame.amount[INIT_ROUND+:ROUND_W]      = round;
        frame.amount[INIT_ECHO_ROUND+:ROUND_W] = echo_round;
        frame.amount[INIT_ECHO_VALID]          = echo_valid;
      end
      SOURCE_NAK: frame.kind = KIND_NAK;
      SOURCE_REPLAY: begin
        frame.kind   = replayed.kind;
        frame.seq    = tx_next;
        frame.level  = replayed.level;
        frame.index  = replayed.index;
        frame.amount = replayed.amount;
      end
      SOURCE_NEW: begin
        frame.kind   = queue_head.kind;
        frame.seq    = tx_head;
        frame.level  = queue_head.level;
        frame.index  = queue_head.index;
        frame.amount = queue_head.amount;
      end
      default: frame.kind = KIND_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequence state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || epoch_new) begin
      tx_base      <= '0;
      tx_next      <= '0;
      tx_head      <= '0;
      tx_credited  <= '0;
      credit_limit <= LINK_CREDIT_W'(RX_DEPTH);
    end else begin
      tx_base <= base_after_ack;
      tx_head <= tx_head + LINK_SEQ_W'(queue_take);
      if (rewind) begin
        tx_next <= base_after_ack;
      end else if (peer_valid && ack_in_window && next_behind) begin
        tx_next <= peer_ack;
      end else if (fire && (source == SOURCE_REPLAY || source == SOURCE_NEW)) begin
        tx_next <= tx_next + 1'b1;
      end
      if (queue_take && kind_queued(queue_head.kind)) begin
        tx_credited <= tx_credited + 1'b1;
      end
      if (peer_valid) begin
        credit_limit <= peer_credit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_new || link_state != LINK_UP) begin
      nak_pending <= 1'b0;
    end else if (nak_request) begin
      nak_pending <= 1'b1;
    end else if (nak_sent) begin
      nak_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay buffer
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_W = $clog2(REPLAY_DEPTH);

  pbr_ram_flops #(
      .DEPTH          (REPLAY_DEPTH),
      .WIDTH          ($bits(link_op_t)),
      .READ_PORTS     (1),
      .READ_REGISTERED(1'b0),
      .ADDR_W         (SLOT_W)
  ) u_replay (
      .clk  (clk),
      .we   (queue_take),
      .waddr(tx_head[SLOT_W-1:0]),
      .wdata(queue_head),
      .re   (source == SOURCE_REPLAY),
      .raddr(tx_next[SLOT_W-1:0]),
      .rdata(replayed)
  );

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------
  logic [TIMER_W-1:0] replay_count;
  logic [TIMER_W-1:0] keepalive_count;

  // Runs while a frame waits for its acknowledgement, restarted by every
  // acknowledgement that frees one
  assign replay_expired = link_state == LINK_UP && outstanding != '0 &&
                          replay_count >= replay_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_new || outstanding == '0 || ack_frees || replay_expired) begin
      replay_count <= '0;
    end else if (link_state == LINK_UP) begin
      replay_count <= replay_count + 1'b1;
    end
  end

  assign keepalive_due = keepalive_count >= keepalive_interval;

  always_ff @(posedge clk) begin
    if (!rst_n || link_state != LINK_UP || fire) begin
      keepalive_count <= '0;
    end else if (!keepalive_due) begin
      keepalive_count <= keepalive_count + 1'b1;
    end
  end

endmodule
