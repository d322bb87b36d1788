// =============================================================================
// ingress_model.sv : strategy frames and expected requests
// =============================================================================

typedef enum int {
  CASE_GOOD,
  CASE_FIELDS,
  CASE_BAD_KEEP,
  CASE_EARLY_LAST,
  CASE_MISSING_LAST,
  CASE_UNKNOWN_TYPE
} frame_case_e;

class ingress_frame;
  frame_case_e                   kind;
  logic        [           63:0] data     [$];
  logic        [AXIS_KEEP_W-1:0] keep     [$];
  logic                          last     [$];
  req_t                          expected;
  beat_t                         payload  [$];
endclass

class ingress_generator;
  int unsigned port;
  int unsigned count[frame_case_e];

  function new(int unsigned port_index);
    port = port_index;
  endfunction

  function logic [7:0] pick_type();
    unique case ($urandom_range(
        2
    ))
      0:       return MSG_NEW;
      1:       return MSG_CANCEL;
      default: return MSG_REPLACE;
    endcase
  endfunction

  // Field values, each out of range now and then when asked
  function logic [63:0] beat0(logic [7:0] message_type, bit wild);
    logic [63:0] beat;
    beat = {$urandom, $urandom};
    beat[7:0] = message_type;
    beat[15:8] = (wild && $urandom_range(3) == 0) ? 8'($urandom) :
        8'($urandom_range(N_SESSIONS - 1));
    beat[23:16] = (wild && $urandom_range(3) == 0) ? 8'($urandom_range(255, 3)) :
        8'($urandom_range(2));
    beat[47:32] = (wild && $urandom_range(3) == 0) ? 16'($urandom) :
        16'($urandom_range(N_ACCOUNTS - 1));
    // Traders past the range now and then, the first one past it included
    unique case (wild ? $urandom_range(
        5
    ) : 5)
      0:       beat[63:48] = 16'($urandom);
      1:       beat[63:48] = 16'(N_TRADERS);
      2:       beat[63:48] = 16'hFFFF;
      3:       beat[63:48] = 16'(N_TRADERS - 1);
      default: beat[63:48] = 16'($urandom_range(N_TRADERS - 1));
    endcase
    return beat;
  endfunction

  function logic [63:0] beat2(bit wild);
    logic [31:0] qty;
    unique case (wild ? $urandom_range(
        3
    ) : 3)
      0:       qty = 0;
      1:       qty = (QTY_W < 32) ? (32'(1) << QTY_W) + $urandom_range(1000) : 32'hFFFF_FFFF;
      2:       qty = $urandom;
      default: qty = $urandom_range(100000, 1);
    endcase
    return {qty, $urandom};
  endfunction

  function logic [63:0] beat3(bit wild);
    logic [63:0] price;
    unique case (wild ? $urandom_range(
        4
    ) : 4)
      0:       price = 0;
      1:       price = -64'($urandom_range(1000, 1));
      2:       price = (64'(1) << (PRICE_W - 1)) + 64'($urandom_range(5));
      3:       price = (64'(1) << (PRICE_W - 1)) - 1;
      default: price = 64'($urandom_range(1_000_000, 1));
    endcase
    return price;
  endfunction

  function ingress_frame next();
    ingress_frame frame;
    logic [7:0] message_type;
    int unsigned length;
    int unsigned expected_length;
    int unsigned choice;
    frame  = new();
    choice = $urandom_range(99);
    if (choice < 35) frame.kind = CASE_GOOD;
    else if (choice < 65) frame.kind = CASE_FIELDS;
    else if (choice < 74) frame.kind = CASE_BAD_KEEP;
    else if (choice < 83) frame.kind = CASE_EARLY_LAST;
    else if (choice < 92) frame.kind = CASE_MISSING_LAST;
    else frame.kind = CASE_UNKNOWN_TYPE;
    count[frame.kind]++;

    message_type = pick_type();
    if (frame.kind == CASE_UNKNOWN_TYPE) begin
      do
      message_type = 8'($urandom);
      while (message_type inside {MSG_NEW, MSG_CANCEL, MSG_REPLACE});
    end
    expected_length = (message_type == MSG_CANCEL) ? BEATS_SHORT : BEATS_LONG;

    unique case (frame.kind)
      CASE_EARLY_LAST:   length = $urandom_range(expected_length - 1, 1);
      CASE_MISSING_LAST: length = $urandom_range(expected_length + 6, expected_length + 1);
      CASE_UNKNOWN_TYPE: length = $urandom_range(12, 1);
      default:           length = expected_length;
    endcase

    for (int b = 0; b < length; b++) begin
      logic [63:0] beat;
      unique case (b)
        0:       beat = beat0(message_type, frame.kind == CASE_FIELDS);
        2:       beat = beat2(frame.kind == CASE_FIELDS);
        3:       beat = beat3(frame.kind == CASE_FIELDS);
        default: beat = {$urandom, $urandom};
      endcase
      frame.data.push_back(beat);
      frame.keep.push_back('1);
      frame.last.push_back(b == length - 1);
      if (b < BEATS_LONG) begin
        beat_t copy;
        copy.data = beat;
        copy.last = (b == length - 1) || (b == BEATS_LONG - 1);
        frame.payload.push_back(copy);
      end
    end
    if (frame.kind == CASE_BAD_KEEP) begin
      int unsigned bad;
      bad = $urandom_range(length - 1);
      do frame.keep[bad] = 8'($urandom); while (frame.keep[bad] == '1);
    end
    frame.expected = expect_request(frame, message_type);
    return frame;
  endfunction

  // The request as the message format defines it
  function req_t expect_request(ingress_frame frame, logic [7:0] message_type);
    req_t        req;
    logic [63:0] b0;
    logic [63:0] key;
    logic [31:0] coid;
    logic [31:0] qty;
    logic [63:0] price;
    logic [ 7:0] session;
    logic [ 7:0] side;
    logic [15:0] account;
    logic [15:0] trader;
    bit          long_type;
    req      = '0;
    req.port = PORT_W'(port);
    if (frame.kind inside {CASE_BAD_KEEP, CASE_EARLY_LAST, CASE_MISSING_LAST, CASE_UNKNOWN_TYPE})
    begin
      req.kind = OP_MALFORMED;
      req.fail = 32'h1;
      return req;
    end
    b0 = frame.data[0];
    key = frame.data[1];
    coid = frame.data[2][31:0];
    qty = frame.data[2][63:32];
    price = frame.data[3];
    session = b0[15:8];
    side = b0[23:16];
    account = b0[47:32];
    trader = b0[63:48];
    long_type = (message_type != MSG_CANCEL);

    req.kind = (message_type == MSG_NEW) ? OP_NEW : (message_type == MSG_CANCEL) ? OP_CANCEL : OP_REPLACE;
    req.session = SESSION_W'(session);
    req.account = ACCOUNT_W'(account);
    req.side = side_e'(side[1:0]);
    req.locate = b0[24];
    req.short_exempt = b0[25];
    req.sym_key = key;
    req.coid = coid;
    req.qty = QTY_W'(qty);
    req.price = PRICE_W'(price);
    req.fail[1] = (int'(session) >= N_SESSIONS);
    req.fail[2] = (int'(account) >= N_ACCOUNTS);
    // Only a new order carries and checks its trader
    if (message_type == MSG_NEW) begin
      req.trader  = TRADER_W'(trader);
      req.fail[2] = req.fail[2] || (int'(trader) >= N_TRADERS);
    end
    req.fail[3] = (side > 2);
    if (long_type) begin
      req.fail[4] = (qty == 0) || (longint'(qty) >= (longint'(1) << QTY_W));
      req.fail[5] = ($signed(price) <= 0) ||
          ($signed(price) > $signed((64'(1) << (PRICE_W - 1)) - 1));
    end
    req.hash.sym0  = hash_symbol(1'b0, key);
    req.hash.sym1  = hash_symbol(1'b1, key);
    req.hash.book0 = hash_book(1'b0, PORT_W'(port), coid);
    req.hash.book1 = hash_book(1'b1, PORT_W'(port), coid);
    // Builds without the pair table carry no pair hashes
    if (PAIR_LIMIT_EN) begin
      req.hash.pair0 = hash_pair(1'b0, ACCOUNT_W'(account), key);
      req.hash.pair1 = hash_pair(1'b1, ACCOUNT_W'(account), key);
    end else begin
      req.hash.pair0 = '0;
      req.hash.pair1 = '0;
    end
    return req;
  endfunction
endclass
