// =============================================================================
// pbr_link_pkg.sv : side link frame format and parameters
// =============================================================================

package pbr_link_pkg;

  // ---------------------------------------------------------------------------
  // Flits and frames
  // ---------------------------------------------------------------------------
  localparam int unsigned FLIT_W        = 64;
  localparam int unsigned FRAME_FLITS   = 2;
  localparam int unsigned KIND_W        = 4;
  localparam int unsigned EPOCH_W       = 8;
  localparam int unsigned LINK_SEQ_W    = 6;
  localparam int unsigned LINK_CREDIT_W = 6;
  localparam int unsigned LINK_LEVEL_W  = 2;
  localparam int unsigned LINK_INDEX_W  = 14;
  localparam int unsigned LINK_AMOUNT_W = 64;
  localparam int unsigned CRC_W         = 16;
  localparam int unsigned ROUND_W       = 2;

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  localparam int unsigned REPLAY_DEPTH    = 32;
  localparam int unsigned RX_DEPTH        = 32;
  localparam int unsigned TX_DEPTH        = 32;
  localparam int unsigned REQUEST_ENTRIES = 16;
  localparam int unsigned FLIT_FIFO_DEPTH = 8;
  localparam int unsigned TIMER_W         = 16;

  // Frame types. Bit 3 marks the sequenced types, which are acknowledged and
  // replayed.
  typedef enum logic [KIND_W-1:0] {
    KIND_IDLE      = 4'h0,
    KIND_INIT      = 4'h1,
    KIND_NAK       = 4'h2,
    KIND_REQUEST   = 4'h8,
    KIND_GRANT     = 4'h9,
    KIND_DENY      = 4'hA,
    KIND_RESTORE   = 4'hB,
    KIND_VOID_DONE = 4'hC
  } link_kind_e;

  // Levels named by a transfer
  localparam logic [LINK_LEVEL_W-1:0] LEVEL_ACCOUNT = 2'd0;
  localparam logic [LINK_LEVEL_W-1:0] LEVEL_FIRM    = 2'd1;
  localparam logic [LINK_LEVEL_W-1:0] LEVEL_TRADER  = 2'd2;

  // What the core sends and receives
  typedef struct packed {
    link_kind_e               kind;
    logic [LINK_LEVEL_W-1:0]  level;
    logic [LINK_INDEX_W-1:0]  index;
    logic [LINK_AMOUNT_W-1:0] amount;
  } link_op_t;

  // Frame contents in flit order, without the frame-start bits and the CRC
  typedef struct packed {
    link_kind_e               kind;
    logic [EPOCH_W-1:0]       epoch;
    logic [LINK_SEQ_W-1:0]    seq;
    logic [LINK_SEQ_W-1:0]    ack;
    logic [LINK_CREDIT_W-1:0] credit;
    logic [LINK_LEVEL_W-1:0]  level;
    logic [LINK_INDEX_W-1:0]  index;
    logic [LINK_AMOUNT_W-1:0] amount;
  } link_frame_t;

  // INIT fields, in the low bits of the amount. The header's epoch is the
  // announced one.
  localparam int unsigned INIT_FRESH      = 0;
  localparam int unsigned INIT_ROUND      = 1;
  localparam int unsigned INIT_ECHO_ROUND = 3;
  localparam int unsigned INIT_ECHO_VALID = 5;

  localparam int unsigned FRAME_W    = $bits(link_frame_t);
  localparam int unsigned HEAD_W     = FLIT_W - 1;
  localparam int unsigned TAIL_W     = FRAME_W - HEAD_W;
  localparam int unsigned CRC_DATA_W = FRAME_FLITS * FLIT_W - CRC_W;

  // Flit fields
  localparam int unsigned FLIT_START = FLIT_W - 1;

  // ---------------------------------------------------------------------------
  // Link states and events
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LINK_DOWN,
    LINK_INIT,
    LINK_UP
  } link_state_e;

  // Pulses for the counters. A sent or accepted kind is valid with its pulse.
  typedef struct packed {
    logic       frame_sent;
    link_kind_e sent_kind;
    logic       frame_accepted;
    link_kind_e accepted_kind;
    logic       replay;
    logic       crc_error;
    logic       flit_dropped;
    logic       frame_dropped;
    logic       send_stale;
    logic       nak_sent;
    logic       nak_received;
    logic       protocol_error;
    logic       epoch_new;
    logic       epoch_resumed;
  } link_events_t;

  // ---------------------------------------------------------------------------
  // Frame types by role
  // ---------------------------------------------------------------------------
  function automatic logic kind_sequenced(link_kind_e kind);
    return kind[KIND_W-1];
  endfunction

  // Types that take a place in the receiver's queue toward the core
  function automatic logic kind_queued(link_kind_e kind);
    return (kind == KIND_REQUEST) || (kind == KIND_GRANT) || (kind == KIND_RESTORE);
  endfunction

  function automatic logic kind_known(link_kind_e kind);
    return (kind inside {KIND_IDLE, KIND_INIT, KIND_NAK, KIND_REQUEST, KIND_GRANT, KIND_DENY,
                         KIND_RESTORE, KIND_VOID_DONE});
  endfunction

  // First epoch number after the larger of two, counting 1 to 255, that is
  // neither of them
  function automatic logic [EPOCH_W-1:0] next_epoch(logic [EPOCH_W-1:0] mine,
                                                    logic [EPOCH_W-1:0] theirs);
    logic [EPOCH_W-1:0] candidate;
    candidate = (mine > theirs) ? mine : theirs;
    candidate = (candidate == '1) ? EPOCH_W'(1) : candidate + 1'b1;
    if (candidate == mine || candidate == theirs) begin
      candidate = (candidate == '1) ? EPOCH_W'(1) : candidate + 1'b1;
    end
    return candidate;
  endfunction

  // ---------------------------------------------------------------------------
  // CRC-16/CCITT-FALSE over both flits without the CRC field
  // ---------------------------------------------------------------------------
  // Polynomial 0x1021, initial value 0xFFFF, most significant bit first, no
  // reflection and no final XOR.
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  typedef logic [CRC_W-1:0][CRC_DATA_W-1:0] crc_masks_t;

  // Each CRC bit is the parity of the data bits in its mask, inverted when
  // the initial value alone leaves the bit set. The masks are the responses
  // of the register to single data bits, which holds because the CRC is
  // linear over GF(2).
  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] state, logic bit_in);
    logic feedback;
    feedback = state[CRC_W-1] ^ bit_in;
    return {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] crc_response(logic [CRC_W-1:0] init, int unsigned hot);
    logic [CRC_W-1:0] state;
    state = init;
    for (int unsigned position = CRC_DATA_W; position > 0; position--) begin
      state = crc_step(state, (position - 1) == hot);
    end
    return state;
  endfunction

  function automatic crc_masks_t crc_masks();
    crc_masks_t             masks;
    logic       [CRC_W-1:0] response;
    for (int unsigned data_bit = 0; data_bit < CRC_DATA_W; data_bit++) begin
      response = crc_response('0, data_bit);
      for (int unsigned crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
        masks[crc_bit][data_bit] = response[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam crc_masks_t CRC_MASKS        = crc_masks();
  localparam logic [CRC_W-1:0] CRC_OFFSET = crc_response(CRC_INIT, CRC_DATA_W);

endpackage
