// =============================================================================
// pbr_tb_items.svh : frames, records and stream items
// =============================================================================

// -----------------------------------------------------------------------------
// Strategy frame as driven on one port
// -----------------------------------------------------------------------------
class pbr_tb_frame;
  int unsigned        port;
  logic        [63:0] beats          [$];
  logic        [ 7:0] keeps          [$];
  bit                 lasts          [$];
  int unsigned        idle_before;

  longint             first_cycle;
  longint             last_cycle;
  logic        [63:0] last_tod;
  longint             response_cycle;
  longint             copy_cycle     = -1;
  longint             copy_valid_cycle = -1;
  longint             waiting_from;
  longint             seq            = -1;

  static function pbr_tb_frame order(int unsigned port, logic [7:0] message_type,
                                     int unsigned session, int unsigned account, logic [7:0] side,
                                     bit locate, logic [63:0] key, logic [31:0] client_order_id,
                                     logic [31:0] quantity, logic [63:0] price,
                                     int unsigned trader = 0);
    pbr_tb_frame frame = new();
    int unsigned count;
    frame.port = port;
    count = (message_type == MSG_CANCEL) ? BEATS_SHORT : BEATS_LONG;
    frame.beats.push_back({16'(trader), 16'(account), 7'h0, locate, side, 8'(session), message_type});
    frame.beats.push_back(key);
    frame.beats.push_back({quantity, client_order_id});
    frame.beats.push_back(price);
    for (int b = 4; b < count; b++) frame.beats.push_back({$urandom(), $urandom()});
    for (int b = 0; b < count; b++) begin
      frame.keeps.push_back(8'hFF);
      frame.lasts.push_back(b == count - 1);
    end
    return frame;
  endfunction

  function pbr_tb_frame copy();
    pbr_tb_frame frame = new();
    frame.port  = port;
    frame.beats = beats;
    frame.keeps = keeps;
    frame.lasts = lasts;
    return frame;
  endfunction

  // Fields
  function logic [7:0] message_type();
    return beats[0][7:0];
  endfunction
  function int unsigned session();
    return 32'(beats[0][15:8]);
  endfunction
  function logic [7:0] side();
    return beats[0][23:16];
  endfunction
  function bit locate();
    return beats[0][24];
  endfunction
  function bit short_exempt();
    return beats[0][24+FLAG_SHORT_EXEMPT];
  endfunction
  function void set_short_exempt(bit exempt);
    beats[0][24+FLAG_SHORT_EXEMPT] = exempt;
  endfunction
  function int unsigned account();
    return 32'(beats[0][47:32]);
  endfunction
  function int unsigned trader();
    return 32'(beats[0][63:48]);
  endfunction
  function void set_trader(int unsigned trader);
    beats[0][63:48] = 16'(trader);
  endfunction
  function logic [63:0] key();
    return (beats.size() > 1) ? beats[1] : '0;
  endfunction
  function logic [31:0] client_order_id();
    return (beats.size() > 2) ? beats[2][31:0] : '0;
  endfunction
  function logic [31:0] quantity();
    return (beats.size() > 2) ? beats[2][63:32] : '0;
  endfunction
  function logic [63:0] price();
    return (beats.size() > 3) ? beats[3] : '0;
  endfunction

  function bit known_type();
    return message_type() inside {MSG_NEW, MSG_CANCEL, MSG_REPLACE};
  endfunction

  function string type_name();
    case (message_type())
      MSG_NEW:     return "NEW";
      MSG_CANCEL:  return "CANCEL";
      MSG_REPLACE: return "REPLACE";
      default:     return "OTHER";
    endcase
  endfunction

  function int unsigned length();
    return (message_type() == MSG_CANCEL) ? BEATS_SHORT : BEATS_LONG;
  endfunction

  // Framing: tkeep, tlast position and type
  function bit malformed();
    if (!known_type()) return 1;
    if (beats.size() != length()) return 1;
    foreach (keeps[b]) if (keeps[b] != 8'hFF) return 1;
    foreach (lasts[b]) if (lasts[b] != (b == beats.size() - 1)) return 1;
    return 0;
  endfunction

  function string describe();
    return $sformatf(
        "port %0d type %0h session %0d account %0d trader %0d side %0d client_order_id %0d quantity %0d price %0d",
        port,
        message_type(),
        session(),
        account(),
        trader(),
        side(),
        client_order_id(),
        quantity(),
        $signed(
            price()
        )
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// Response record
// -----------------------------------------------------------------------------
class pbr_tb_response;
  int unsigned        port;
  logic        [ 7:0] status;
  logic        [ 7:0] reason;
  logic        [ 7:0] message_type;
  logic        [ 7:0] spare;
  logic        [31:0] seq;
  logic        [31:0] client_order_id;
  logic        [31:0] fail;
  bit                 framing_ok;
  longint             first_cycle;
  longint             valid_cycle;
  bit                 stalled;

  function string describe();
    return $sformatf(
        "status %0h reason %0d type %0h seq %0d client_order_id %0d bitmap %08h",
        status,
        reason,
        message_type,
        seq,
        client_order_id,
        fail
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// Message seen on a session stream
// -----------------------------------------------------------------------------
class pbr_tb_copy;
  int unsigned        session;
  int unsigned        tid;
  logic        [63:0] beats       [$];
  bit                 framing_ok;
  longint             first_cycle;
  longint             valid_cycle;
endclass

// -----------------------------------------------------------------------------
// Execution report and reference update records
// -----------------------------------------------------------------------------
class pbr_tb_report;
  int unsigned        kind;
  int unsigned        port;
  logic        [31:0] client_order_id = '0;
  logic        [31:0] quantity        = '0;
  logic        [15:0] ignored_middle  = '0;
  logic        [31:0] ignored_top     = '0;
  longint             accept_cycle;
  longint             seq             = -1;

  function logic [127:0] pack();
    return {ignored_top, quantity, client_order_id, ignored_middle, 8'(port), 8'(kind)};
  endfunction

  // Judged on the fields as sent, which carry the low eight bits of each
  function bit malformed();
    logic [7:0] type_field = 8'(kind);
    logic [7:0] port_field = 8'(port);
    if (type_field < 8'd1 || type_field > 8'd7) return 1;
    if (32'(port_field) >= N_PORTS) return 1;
    if (type_field == 8'(REPORT_FILL) &&
        (quantity == 0 || (QTY_W < 32 && 33'(quantity) >= (33'd1 << QTY_W))))
      return 1;
    return 0;
  endfunction

  function string describe();
    return $sformatf(
        "report kind %0d port %0d client_order_id %0d quantity %0d",
        kind,
        port,
        client_order_id,
        quantity
    );
  endfunction
endclass

class pbr_tb_ref_update;
  int unsigned         index;
  int unsigned         bps;
  logic        [ 63:0] price;
  logic        [  3:0] kind = REF_KIND_LAST_SALE;
  bit                  restricted;
  longint              accept_cycle;
  logic        [ 63:0] accept_tod;

  // Record sent as given, for kinds and fields the builders do not make
  bit                  raw;
  logic        [127:0] record;

  function logic [127:0] pack();
    logic [127:0] value;
    if (raw) return record;
    value = {price, 64'(index)};
    value[32+:16] = 16'(bps);
    value[REF_KIND_LSB+:REF_KIND_W] = kind;
    value[REF_RESTRICT_BIT] = restricted;
    return value;
  endfunction

  function string describe();
    logic [127:0] value = pack();
    return $sformatf("reference record kind %0d index %0d word %h", value[REF_KIND_LSB+:REF_KIND_W],
                     value[31:0], value[127:64]);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Control operation issued while traffic runs
// -----------------------------------------------------------------------------
class pbr_tb_control;
  logic        [ 2:0] kind;

  // Account, or the trader or firm of a level read, all in SHADOW0[15:0]
  int unsigned        account;
  int unsigned        port;
  logic        [31:0] client_order_id = '0;
  logic        [63:0] key             = '0;
  longint             position;

  // Sequence number, and the result the model gives there
  longint             seq             = -1;
  bit                 check_ok;
  bit                 expect_ok;
  logic        [63:0] expected        [4];
  logic        [63:0] compare_mask    [4];

  // Result read back
  bit                 done;
  bit                 ok;
  logic        [63:0] results         [4];

  function string describe();
    return $sformatf(
        "control op %0d account %0d port %0d client_order_id %0d key %016h position %0d seq %0d",
        kind,
        account,
        port,
        client_order_id,
        key,
        position,
        seq
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// Audit record, split into its lanes
// -----------------------------------------------------------------------------
class pbr_tb_audit;
  logic   [511:0] raw;
  longint         cycle;
  bit             waited;

  function logic [63:0] lane(int unsigned n);
    return raw[64*n+:64];
  endfunction
  function logic [7:0] kind();
    return raw[7:0];
  endfunction
  function logic [7:0] sub_kind();
    return raw[15:8];
  endfunction
  function logic [7:0] port();
    return raw[23:16];
  endfunction
  function logic [31:0] seq();
    return raw[63:32];
  endfunction
  function logic [63:0] time_of_day();
    return lane(1);
  endfunction
  function logic [31:0] fail();
    return raw[128+:32];
  endfunction
  function logic [31:0] index();
    return raw[128+:32];
  endfunction
  function logic [4:0] reason();
    return raw[128+56+:5];
  endfunction
  function bit approve();
    return raw[128+63];
  endfunction
  function logic [1:0] report_outcome();
    return raw[448+40+:2];
  endfunction
  function logic [7:0] report_type();
    return raw[448+32+:8];
  endfunction
  function rate_map_t rate_fail();
    return raw[448+48+:4];
  endfunction
  function short_map_t short_fail();
    return raw[448+52+:3];
  endfunction
  function logic [11:0] trader();
    return raw[448+32+:12];
  endfunction
  function hier_map_t credit_fail();
    return raw[448+44+:3];
  endfunction
  function hier_map_t kill_fail();
    return raw[448+55+:3];
  endfunction
  function logic [5:0] firm();
    return raw[448+58+:6];
  endfunction
  function logic [7:0] session();
    return raw[31:24];
  endfunction
  function logic [15:0] account();
    return raw[128+32+:16];
  endfunction
  function logic [7:0] side();
    return raw[128+48+:8];
  endfunction
  function logic [95:0] notional();
    return raw[384+:96];
  endfunction
  function logic [63:0] key_or_value();
    return raw[192+:64];
  endfunction
  function logic [31:0] client_order_id();
    return raw[256+:32];
  endfunction
  function logic [31:0] quantity();
    return raw[288+:32];
  endfunction
  function logic [63:0] price();
    return raw[320+:64];
  endfunction
endclass

// -----------------------------------------------------------------------------
// Figures of the walk
// -----------------------------------------------------------------------------
// Cycles from the kill taking effect to the start point of its walk
localparam longint WALK_START_CYCLES = 7;

// Cycles from a request to walk-active reading 1
localparam longint WALK_STATUS_DELAY = 2;

// Flag bit of beat 0 that marks a generated cancel, and the record kind of
// one on the audit stream
localparam int unsigned GENERATED_FLAG_BIT = 7;
localparam logic [7:0] AUDIT_KIND_GENERATED = 8'd6;

// Walk time terms: the pipeline and the first cancel's turn, and the
// cycles a generated cancel and a strategy message of at most eight beats
// take on a session link
localparam longint WALK_LATENCY_BASE = 256;
localparam longint WALK_LATENCY_PER_PORT = 64;
localparam longint GENERATED_LINK_CYCLES = 4;
localparam longint MESSAGE_LINK_CYCLES = 8;

// Head rule hold per port on the busiest session (16 older messages, each
// behind one message of eight beats of every other requester), the
// generated cancels of one session between issue and last beat, and the
// fixed cycles of one turn of the room hold
localparam longint HEAD_HOLD_PER_PORT = 128;
localparam longint ROOM_TURN_CANCELS = 16;
localparam longint ROOM_TURN_CYCLES = 14;

// Walk time bound of the interface specification. Cancels and ports are
// counted per session, visits are the generated cancels the walk can issue,
// and extra slots are taken by sources that the issue factor leaves out.
// Random keys gives the bound for random client order IDs, ready outputs
// and no stalled session, and otherwise the bound for any placement.
function automatic longint walk_time_bound(longint k, longint visits, longint extra_slots,
                                           longint cancels[N_SESSIONS], longint ports[N_SESSIONS],
                                           bit ports_waiting, bit random_keys);
  longint issue = k * (longint'(BOOK_BUCKETS) + 1 + visits) + extra_slots;
  longint most_ports = 0;
  longint turn_link = 0;
  longint busiest_link = 0;
  longint total = 0;
  longint hold;
  longint turn;
  longint egress;
  longint latency;

  // Link time per generated cancel, per session
  for (int unsigned session = 0; session < N_SESSIONS; session++) begin
    longint link = GENERATED_LINK_CYCLES + MESSAGE_LINK_CYCLES * ports[session];
    if (ports[session] > most_ports) most_ports = ports[session];
    if (cancels[session] == 0) continue;
    total += cancels[session];
    if (link > turn_link) turn_link = link;
    if (cancels[session] * link > busiest_link) busiest_link = cancels[session] * link;
  end

  // Head rule hold, and one turn of the room hold
  hold = ports_waiting ? HEAD_HOLD_PER_PORT * (most_ports + 1) : 0;
  turn = ROOM_TURN_CYCLES + k + hold + turn_link;
  latency = WALK_LATENCY_BASE + WALK_LATENCY_PER_PORT * longint'(N_PORTS) + hold;

  if (random_keys) begin
    egress = (total + ROOM_TURN_CANCELS - 1) / ROOM_TURN_CANCELS * turn;
    if (busiest_link > egress) egress = busiest_link;
    return WALK_START_CYCLES + ((issue > egress) ? issue : egress) + latency;
  end
  egress = (total * turn + ROOM_TURN_CANCELS - 1) / ROOM_TURN_CANCELS;
  if (total * turn_link > egress) egress = total * turn_link;
  return WALK_START_CYCLES + issue + egress + latency;
endfunction

// Cycles from a generated cancel's issue after which a grant of an older
// message of its port shows that the cancel was held back
localparam longint HEAD_OFFER_CYCLES = 12;

// Cycles a session must be out of room before the walker passes it by
localparam longint WALK_STALL_CYCLES = 4096;

// Cycles between two reads of the walk status, and the most a read takes
localparam longint WALK_POLL_CYCLES = 16;
localparam longint WALK_READ_CYCLES = 8;

// Kill kinds matched by the order of a generated cancel, in the bit order
// of CANCEL_ON_KILL
function automatic logic [CANCEL_ENABLES-1:0] record_kinds(pbr_tb_audit record);
  return record.raw[128+:CANCEL_ENABLES];
endfunction

// -----------------------------------------------------------------------------
// Cover point codes
// -----------------------------------------------------------------------------
typedef enum int {
  OUTCOME_NEW_APPROVED,
  OUTCOME_NEW_REJECTED,
  OUTCOME_CANCEL_APPROVED,
  OUTCOME_CANCEL_REJECTED,
  OUTCOME_REPLACE_APPROVED,
  OUTCOME_REPLACE_REJECTED,
  OUTCOME_MALFORMED_REJECTED
} message_outcome_e;

// How a self-trade level took a new version
typedef enum int {
  LEVEL_ADD_EXACT,
  LEVEL_ADD_FREE,
  LEVEL_ADD_JOIN,
  LEVEL_ADD_RAISE
} level_add_e;

// Op on an order kept with a firm its account has since left
typedef enum int {
  MOVED_REPLACE,
  MOVED_CANCEL,
  MOVED_RELEASE,
  MOVED_NEW
} moved_op_e;

// Mass cancel events seen or inferred by the scoreboard
typedef enum int {
  WALK_SENT,
  WALK_GAP,
  WALK_SKIPPED_PENDING,
  WALK_LEFT_SCOPE,
  WALK_EXTENDED,
  WALK_EXTRA_PASS,
  WALK_HEAD_HOLD,
  WALK_CANCELLED_AGAIN
} walk_event_e;

typedef enum int {
  STREAM_ORDER,
  STREAM_REFERENCE,
  STREAM_REPORT,
  STREAM_RESPONSE,
  STREAM_SESSION,
  STREAM_AUDIT
} stream_e;
