// =============================================================================
// pbr_side_link_init.sv : link states, INIT rounds and epochs
// =============================================================================

module pbr_side_link_init
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               link_up,
    input logic               link_reset_seen,
    input logic               fresh,
    input logic [TIMER_W-1:0] init_retry,

    // INIT received with a good CRC, in any state
    input logic        init_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input link_frame_t init_frame,
    /* verilator lint_on UNUSEDSIGNAL */

    // INIT to send, taken by the transmit side
    output logic init_pending,
    input  logic init_taken,

    output link_state_e               link_state,
    output logic        [EPOCH_W-1:0] epoch,
    output logic        [EPOCH_W-1:0] announced_epoch,
    output logic                      announced_fresh,
    output logic        [ROUND_W-1:0] round,
    output logic        [ROUND_W-1:0] echo_round,
    output logic                      echo_valid,

    output logic epoch_new,
    output logic epoch_resumed,
    output logic peer_fresh,
    output logic protocol_error
);

  // ---------------------------------------------------------------------------
  // Received INIT fields
  // ---------------------------------------------------------------------------
  logic               peer_fresh_bit;
  logic [ROUND_W-1:0] peer_round;
  logic [ROUND_W-1:0] peer_echo_round;
  logic               peer_echo_valid;
  logic               completes;
  logic               duplicate;
  logic               start_round;
  logic               resume;
  logic               retry_due;
  logic [TIMER_W-1:0] retry_count;

  assign peer_fresh_bit = init_frame.amount[INIT_FRESH];
  assign peer_round = init_frame.amount[INIT_ROUND+:ROUND_W];
  assign peer_echo_round = init_frame.amount[INIT_ECHO_ROUND+:ROUND_W];
  assign peer_echo_valid = init_frame.amount[INIT_ECHO_VALID];

  assign completes = link_state == LINK_INIT && init_valid && peer_echo_valid &&
                     peer_echo_round == round;
  assign duplicate = echo_valid && peer_round == echo_round;
  assign start_round = link_up && ((link_state == LINK_DOWN) ||
                                   (link_state == LINK_UP && init_valid && !duplicate));
  assign resume = !announced_fresh && !peer_fresh_bit && announced_epoch == init_frame.epoch;
  assign retry_due = link_state == LINK_INIT && retry_count >= init_retry;

  // ---------------------------------------------------------------------------
  // Link state and epoch
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_state      <= LINK_DOWN;
      epoch           <= '0;
      announced_epoch <= '0;
      announced_fresh <= 1'b1;
      echo_round      <= '0;
      echo_valid      <= 1'b0;
    end else if (!link_up) begin
      link_state <= LINK_DOWN;
    end else if (start_round) begin
      link_state      <= LINK_INIT;
      announced_epoch <= epoch;
      announced_fresh <= fresh;
      echo_valid      <= 1'b0;
    end else if (link_state == LINK_INIT && init_valid) begin
      echo_round <= peer_round;
      echo_valid <= 1'b1;
      if (completes) begin
        link_state <= LINK_UP;
        if (!resume) epoch <= next_epoch(announced_epoch, init_frame.epoch);
      end
    end
  end

  // The round number is kept through a core reset alone and through a
  // link-domain reset alone, because a round that starts again from a fixed
  // value can repeat the round that the peer last saw, which it takes for a
  // repeat of the completing INIT. It is cleared only when both domains were
  // reset (at power-up), which the transmit FIFO shows as a link side still
  // in its reset handshake in the first round after a core reset.
  logic round_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_open <= 1'b1;
    end else if (start_round) begin
      round_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (round_open && link_reset_seen) begin
      round <= '0;
    end else if (start_round) begin
      round <= round + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // INIT sending
  // ---------------------------------------------------------------------------
  // Sent at the start of a round, on every retry, to answer an INIT and once
  // more after completing
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      init_pending <= 1'b0;
    end else if (start_round || retry_due || (init_valid && link_state != LINK_DOWN)) begin
      init_pending <= 1'b1;
    end else if (init_taken) begin
      init_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_state != LINK_INIT || start_round || retry_due) begin
      retry_count <= '0;
    end else begin
      retry_count <= retry_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome of a round
  // ---------------------------------------------------------------------------
  // These pulse in the cycle that completes the round, so that the sequence
  // state is cleared at the same edge as the epoch changes
  assign epoch_new      = link_up && completes && !resume;
  assign epoch_resumed  = link_up && completes && resume;
  assign peer_fresh     = epoch_new && peer_fresh_bit;
  assign protocol_error = epoch_new && !announced_fresh && !peer_fresh_bit;

endmodule
