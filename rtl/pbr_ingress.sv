// =============================================================================
// pbr_ingress.sv : strategy port adapter
// =============================================================================

module pbr_ingress
  import pbr_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Strategy stream
    input  logic                   s_tvalid,
    output logic                   s_tready,
    input  logic [     AXIS_W-1:0] s_tdata,
    input  logic [AXIS_KEEP_W-1:0] s_tkeep,
    input  logic                   s_tlast,

    // Payload beats to the egress buffer of this port
    pbr_chan_if.src payload,

    // One request per frame to the sequencer
    pbr_chan_if.src req
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BEAT_W = 4;
  localparam logic [BEAT_W-1:0] BEAT_PAST = BEAT_W'(BEATS_LONG);
  localparam logic [BEAT_W-1:0] LAST_LONG = BEAT_W'(BEATS_LONG - 1);
  localparam logic [BEAT_W-1:0] LAST_SHORT = BEAT_W'(BEATS_SHORT - 1);
  localparam logic [AXIS_KEEP_W-1:0] KEEP_ALL = '1;
  localparam logic [RAW_QTY_W:0] QTY_LIMIT = (RAW_QTY_W + 1)'(1) << QTY_W;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic               req_in_ready;
  logic               req_in_valid;
  req_t               req_in_data;
  logic               payload_valid;
  logic               payload_ready;
  beat_t              payload_data;
  logic               accept;
  logic               fire;

  logic  [BEAT_W-1:0] beat;
  logic               discard;

  // Beats past the eighth are dropped, so they do not wait for buffer space
  assign discard       = (beat == BEAT_PAST);
  assign accept        = rst_n & enable & req_in_ready;
  assign s_tready      = accept & (payload_ready | discard);
  assign fire          = s_tvalid & s_tready;

  assign payload_valid = s_tvalid & accept & ~discard;
  assign payload_ready = payload.ready;
  assign payload.valid = payload_valid;
  assign payload.data  = payload_data;

  // The eighth beat closes the buffered copy even when tlast is missing
  always_comb begin
    payload_data.data = s_tdata;
    payload_data.last = s_tlast | (beat == LAST_LONG);
  end

  // ---------------------------------------------------------------------------
  // Beat counter
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (fire) begin
      if (s_tlast) begin
        beat <= '0;
      end else if (!discard) begin
        beat <= beat + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  logic [       7:0] message_type_q;
  logic [       7:0] message_type;
  logic              type_long;
  logic              type_short;
  logic [BEAT_W-1:0] last_beat;
  logic              beat_bad;
  logic              frame_bad_q;
  logic              malformed;

  assign message_type = (beat == '0) ? s_tdata[B0_TYPE_LSB+:8] : message_type_q;
  assign type_long = (message_type == MSG_NEW) | (message_type == MSG_REPLACE);
  assign type_short = (message_type == MSG_CANCEL);
  assign last_beat = type_long ? LAST_LONG : LAST_SHORT;

  always_comb begin
    beat_bad = (s_tkeep != KEEP_ALL) | ~(type_long | type_short);
    if (s_tlast != (beat == last_beat)) begin
      beat_bad = 1'b1;
    end
  end

  assign malformed = frame_bad_q | beat_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_bad_q <= 1'b0;
      message_type_q <= '0;
    end else if (fire) begin
      frame_bad_q <= ~s_tlast & malformed;
      if (beat == '0) begin
        message_type_q <= s_tdata[B0_TYPE_LSB+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Field capture and checks
  // ---------------------------------------------------------------------------
  logic        [    SESSION_W-1:0] session_q;
  logic        [    ACCOUNT_W-1:0] account_q;
  logic        [     TRADER_W-1:0] trader_q;
  side_e                           side_q;
  logic                            locate_q;
  logic                            short_exempt_q;
  logic        [        KEY_W-1:0] key_q;
  logic        [       COID_W-1:0] coid_q;
  logic        [        QTY_W-1:0] qty_q;
  logic signed [      PRICE_W-1:0] price_q;
  logic                            bad_session_q;
  logic                            bad_account_q;
  logic                            bad_trader_q;
  logic                            bad_side_q;
  logic                            bad_quantity_q;
  logic                            bad_price_q;

  logic        [              7:0] raw_session;
  logic        [              7:0] raw_side;
  logic        [RAW_ACCOUNT_W-1:0] raw_account;
  logic        [ RAW_TRADER_W-1:0] raw_trader;
  logic        [    RAW_QTY_W-1:0] raw_qty;
  logic        [       AXIS_W-1:0] raw_price;

  assign raw_session = s_tdata[B0_SESSION_LSB+:8];
  assign raw_side    = s_tdata[B0_SIDE_LSB+:8];
  assign raw_account = s_tdata[B0_ACCOUNT_LSB+:RAW_ACCOUNT_W];
  assign raw_trader  = s_tdata[B0_TRADER_LSB+:RAW_TRADER_W];
  assign raw_qty     = s_tdata[B2_QTY_LSB+:RAW_QTY_W];
  assign raw_price   = s_tdata;

  // Hashes are taken from the live beat and registered, so they are ready
  // by the last beat of the shortest frame
  logic [1:0][ SYM_WAY_W-1:0] symbol_hash_q;
  logic [1:0][BOOK_BKT_W-1:0] book_hash_q;
  logic [1:0][PAIR_BKT_W-1:0] pair_hash_q;

  always_ff @(posedge clk) begin
    if (fire) begin
      case (beat)
        BEAT_W'(0): begin
          session_q      <= raw_session[SESSION_W-1:0];
          account_q      <= raw_account[ACCOUNT_W-1:0];
          trader_q       <= raw_trader[TRADER_W-1:0];
          side_q         <= side_e'(raw_side[1:0]);
          locate_q       <= s_tdata[B0_FLAGS_LSB+FLAG_LOCATE];
          short_exempt_q <= s_tdata[B0_FLAGS_LSB+FLAG_SHORT_EXEMPT];
          bad_session_q  <= (raw_session >= 8'(N_SESSIONS));
          bad_account_q  <= (raw_account >= RAW_ACCOUNT_W'(N_ACCOUNTS));
          bad_trader_q   <= (raw_trader >= RAW_TRADER_W'(N_TRADERS));
          bad_side_q     <= (raw_side > SIDE_SHORT);
        end
        BEAT_W'(1): begin
          key_q            <= s_tdata;
          symbol_hash_q[0] <= hash_symbol(1'b0, s_tdata);
          symbol_hash_q[1] <= hash_symbol(1'b1, s_tdata);
        end
        BEAT_W'(2): begin
          coid_q         <= s_tdata[B2_COID_LSB+:COID_W];
          qty_q          <= raw_qty[QTY_W-1:0];
          bad_quantity_q <= (raw_qty == '0) | ({1'b0, raw_qty} >= QTY_LIMIT);
          book_hash_q[0] <= hash_book(1'b0, PORT_W'(PORT_INDEX), s_tdata[B2_COID_LSB+:COID_W]);
          book_hash_q[1] <= hash_book(1'b1, PORT_W'(PORT_INDEX), s_tdata[B2_COID_LSB+:COID_W]);
        end
        BEAT_W'(3): begin
          price_q     <= raw_price[PRICE_W-1:0];
          bad_price_q <= (raw_price == '0) | (raw_price[AXIS_W-1:PRICE_W-1] != '0);
        end
        default: ;
      endcase
    end
  end

  // Pair hashes are made only for builds with the pair table

  if (PAIR_LIMIT_EN) begin : g_pair_hash
    always_ff @(posedge clk) begin
      if (fire && beat == BEAT_W'(1)) begin
        pair_hash_q[0] <= hash_pair(1'b0, account_q, s_tdata);
        pair_hash_q[1] <= hash_pair(1'b1, account_q, s_tdata);
      end
    end
  end else begin : g_no_pair_hash
    assign pair_hash_q = '0;
  end

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  always_comb begin
    req_in_data = '0;
    req_in_data.port = PORT_W'(PORT_INDEX);
    if (malformed) begin
      req_in_data.kind = OP_MALFORMED;
      req_in_data.fail[CHK_MALFORMED] = 1'b1;
    end else begin
      case (message_type)
        MSG_NEW:     req_in_data.kind = OP_NEW;
        MSG_REPLACE: req_in_data.kind = OP_REPLACE;
        default:     req_in_data.kind = OP_CANCEL;
      endcase
      req_in_data.session               = session_q;
      req_in_data.account               = account_q;
      req_in_data.side                  = side_q;
      req_in_data.locate                = locate_q;
      req_in_data.short_exempt          = short_exempt_q;
      req_in_data.sym_key               = key_q;
      req_in_data.coid                  = coid_q;
      req_in_data.qty                   = qty_q;
      req_in_data.hash.sym0             = symbol_hash_q[0];
      req_in_data.hash.sym1             = symbol_hash_q[1];
      req_in_data.hash.book0            = book_hash_q[0];
      req_in_data.hash.book1            = book_hash_q[1];
      req_in_data.hash.pair0            = pair_hash_q[0];
      req_in_data.hash.pair1            = pair_hash_q[1];
      req_in_data.fail[CHK_BAD_SESSION] = bad_session_q;
      req_in_data.fail[CHK_BAD_ACCOUNT] = bad_account_q;
      req_in_data.fail[CHK_BAD_SIDE]    = bad_side_q;
      // Only a new order names a trader
      if (message_type == MSG_NEW) begin
        req_in_data.trader                = trader_q;
        req_in_data.fail[CHK_BAD_ACCOUNT] = bad_account_q | bad_trader_q;
      end
      // A cancel ends on its price beat, which is taken from the live data
      if (type_short) begin
        req_in_data.price = raw_price[PRICE_W-1:0];
      end else begin
        req_in_data.price = price_q;
        req_in_data.fail[CHK_BAD_QUANTITY] = bad_quantity_q;
        req_in_data.fail[CHK_BAD_PRICE]    = bad_price_q;
      end
    end
  end

  assign req_in_valid = fire & s_tlast;

  // The request buffer is read through its head pointer, so a pop moves only
  // the pointers and the count. The pop is the sequencer's grant, which comes
  // late in the cycle and could not also reload every bit of a pbr_eb2.
  pbr_fifo #(
      .T    (req_t),
      .DEPTH(2)
  ) u_req_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_in_valid),
      .in_ready (req_in_ready),
      .in_data  (req_in_data),
      .out_valid(req.valid),
      .out_ready(req.ready),
      .out_data (req.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
