// =============================================================================
// pbr_tb_coverage.svh : test plan cover points
// =============================================================================

class pbr_tb_coverage;

  // Sampled values
  int unsigned      reason;
  int unsigned      check_bit;
  message_outcome_e message_outcome;
  int unsigned      report_outcome;
  int unsigned      account_distance;
  int unsigned      order_distance;
  int unsigned      port;
  int unsigned      session;
  stream_e          stream;
  bit               stalled;
  int unsigned      record_kind;
  int unsigned      stp_outcome;
  level_add_e       level_add;
  int unsigned      removal;
  int unsigned      pair_distance;
  int unsigned      short_parts;
  bit               exempt_honoured;
  bit               bid_usable;
  int unsigned      quote_kind;
  int unsigned      credit_levels;
  int unsigned      kill_levels;
  int unsigned      trader_distance;
  int unsigned      firm_distance;
  moved_op_e        moved_op;
  int unsigned      request_kind;
  int unsigned      cancel_kind;
  walk_event_e      walk_event;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  covergroup reject_reason_cg;
    reject_reason: coverpoint reason {
      bins malformed = {CHK_MALFORMED};
      bins bad_session = {CHK_BAD_SESSION};
      bins bad_account = {CHK_BAD_ACCOUNT};
      bins bad_side = {CHK_BAD_SIDE};
      bins bad_quantity = {CHK_BAD_QUANTITY};
      bins bad_price = {CHK_BAD_PRICE};
      bins kill_global = {CHK_KILL_GLOBAL};
      bins kill_session = {CHK_KILL_SESSION};
      bins kill_account = {CHK_KILL_ACCOUNT};
      bins unknown_symbol = {CHK_UNKNOWN_SYMBOL};
      bins halted = {CHK_HALTED};
      bins restricted = {CHK_RESTRICTED};
      bins short_sale = {CHK_SHORT_SALE};
      bins no_reference = {CHK_NO_REFERENCE};
      bins stale = {CHK_STALE};
      bins above_band = {CHK_ABOVE_BAND};
      bins below_band = {CHK_BELOW_BAND};
      bins tick = {CHK_TICK};
      bins lot = {CHK_LOT};
      bins max_quantity = {CHK_MAX_QUANTITY};
      bins max_notional = {CHK_MAX_NOTIONAL};
      bins duplicate_id = {CHK_DUPLICATE_ID};
      bins unknown_id = {CHK_UNKNOWN_ID};
      bins mismatch = {CHK_MISMATCH};
      bins pending = {CHK_PENDING};
      bins book_full = {CHK_BOOK_FULL};
      bins pair_full = {CHK_PAIR_FULL};
      bins credit = {CHK_CREDIT};
      bins long_limit = {CHK_LONG_LIMIT};
      bins short_limit = {CHK_SHORT_LIMIT};
      bins rate = {CHK_RATE};
      bins self_trade = {CHK_SELF_TRADE};
    }
  endgroup

  // One sample per failed bit of a bitmap that holds two or more bits
  covergroup check_with_other_cg;
    check_with_other: coverpoint check_bit {
      bins bad_session = {CHK_BAD_SESSION};
      bins bad_account = {CHK_BAD_ACCOUNT};
      bins bad_side = {CHK_BAD_SIDE};
      bins bad_quantity = {CHK_BAD_QUANTITY};
      bins bad_price = {CHK_BAD_PRICE};
      bins kill_global = {CHK_KILL_GLOBAL};
      bins kill_session = {CHK_KILL_SESSION};
      bins kill_account = {CHK_KILL_ACCOUNT};
      bins unknown_symbol = {CHK_UNKNOWN_SYMBOL};
      bins halted = {CHK_HALTED};
      bins restricted = {CHK_RESTRICTED};
      bins short_sale = {CHK_SHORT_SALE};
      bins no_reference = {CHK_NO_REFERENCE};
      bins stale = {CHK_STALE};
      bins above_band = {CHK_ABOVE_BAND};
      bins below_band = {CHK_BELOW_BAND};
      bins tick = {CHK_TICK};
      bins lot = {CHK_LOT};
      bins max_quantity = {CHK_MAX_QUANTITY};
      bins max_notional = {CHK_MAX_NOTIONAL};
      bins duplicate_id = {CHK_DUPLICATE_ID};
      bins unknown_id = {CHK_UNKNOWN_ID};
      bins mismatch = {CHK_MISMATCH};
      bins pending = {CHK_PENDING};
      bins book_full = {CHK_BOOK_FULL};
      bins pair_full = {CHK_PAIR_FULL};
      bins credit = {CHK_CREDIT};
      bins long_limit = {CHK_LONG_LIMIT};
      bins short_limit = {CHK_SHORT_LIMIT};
      bins rate = {CHK_RATE};
      bins self_trade = {CHK_SELF_TRADE};
    }
  endgroup

  covergroup message_outcome_cg;
    message_outcome: coverpoint message_outcome {
      bins new_approved = {OUTCOME_NEW_APPROVED};
      bins new_rejected = {OUTCOME_NEW_REJECTED};
      bins cancel_approved = {OUTCOME_CANCEL_APPROVED};
      bins cancel_rejected = {OUTCOME_CANCEL_REJECTED};
      bins replace_approved = {OUTCOME_REPLACE_APPROVED};
      bins replace_rejected = {OUTCOME_REPLACE_REJECTED};
      bins malformed_rejected = {OUTCOME_MALFORMED_REJECTED};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Execution reports, coded as type times four plus outcome
  // ---------------------------------------------------------------------------
  covergroup report_outcome_cg;
    report_outcome: coverpoint report_outcome {
      bins ack_new_applied = {4 * REPORT_ACK_NEW + REPORT_OUTCOME_APPLIED};
      bins ack_new_unmatched = {4 * REPORT_ACK_NEW + REPORT_OUTCOME_UNMATCHED};
      bins ack_new_malformed = {4 * REPORT_ACK_NEW + REPORT_OUTCOME_MALFORMED};
      bins ack_replace_applied = {4 * REPORT_ACK_REPLACE + REPORT_OUTCOME_APPLIED};
      bins ack_replace_unmatched = {4 * REPORT_ACK_REPLACE + REPORT_OUTCOME_UNMATCHED};
      bins ack_replace_malformed = {4 * REPORT_ACK_REPLACE + REPORT_OUTCOME_MALFORMED};
      bins fill_applied = {4 * REPORT_FILL + REPORT_OUTCOME_APPLIED};
      bins fill_unmatched = {4 * REPORT_FILL + REPORT_OUTCOME_UNMATCHED};
      bins fill_overfill = {4 * REPORT_FILL + REPORT_OUTCOME_OVERFILL};
      bins fill_malformed = {4 * REPORT_FILL + REPORT_OUTCOME_MALFORMED};
      bins reject_new_applied = {4 * REPORT_REJECT_NEW + REPORT_OUTCOME_APPLIED};
      bins reject_new_unmatched = {4 * REPORT_REJECT_NEW + REPORT_OUTCOME_UNMATCHED};
      bins reject_new_malformed = {4 * REPORT_REJECT_NEW + REPORT_OUTCOME_MALFORMED};
      bins reject_replace_applied = {4 * REPORT_REJECT_REPLACE + REPORT_OUTCOME_APPLIED};
      bins reject_replace_unmatched = {4 * REPORT_REJECT_REPLACE + REPORT_OUTCOME_UNMATCHED};
      bins reject_replace_malformed = {4 * REPORT_REJECT_REPLACE + REPORT_OUTCOME_MALFORMED};
      bins reject_cancel_applied = {4 * REPORT_REJECT_CANCEL + REPORT_OUTCOME_APPLIED};
      bins reject_cancel_unmatched = {4 * REPORT_REJECT_CANCEL + REPORT_OUTCOME_UNMATCHED};
      bins reject_cancel_malformed = {4 * REPORT_REJECT_CANCEL + REPORT_OUTCOME_MALFORMED};
      bins cancel_confirm_applied = {4 * REPORT_CANCEL_CONFIRM + REPORT_OUTCOME_APPLIED};
      bins cancel_confirm_unmatched = {4 * REPORT_CANCEL_CONFIRM + REPORT_OUTCOME_UNMATCHED};
      bins cancel_confirm_malformed = {4 * REPORT_CANCEL_CONFIRM + REPORT_OUTCOME_MALFORMED};
      bins unknown_type_malformed = {REPORT_OUTCOME_MALFORMED};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Ops close together in sequence order
  // ---------------------------------------------------------------------------
  covergroup account_distance_cg;
    account_distance: coverpoint account_distance {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
      bins six = {6};
      bins seven = {7};
      bins eight = {8};
    }
  endgroup

  covergroup order_distance_cg;
    order_distance: coverpoint order_distance {
      bins four = {4}; bins five = {5}; bins six = {6}; bins seven = {7}; bins eight = {8};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Self-trade prevention
  // ---------------------------------------------------------------------------
  // Crossing test of an STP-enabled op, coded as sell times two plus cross
  covergroup self_trade_cg;
    self_trade: coverpoint stp_outcome {
      bins buy_clear = {0}; bins buy_cross = {1}; bins sell_clear = {2}; bins sell_cross = {3};
    }
  endgroup

  covergroup level_add_cg;
    level_add: coverpoint level_add {
      bins exact = {LEVEL_ADD_EXACT};
      bins free = {LEVEL_ADD_FREE};
      bins merge_join = {LEVEL_ADD_JOIN};
      bins merge_raise = {LEVEL_ADD_RAISE};
    }
  endgroup

  // Versions removed by one report: 1, 2 on two levels, or 2 on one level
  covergroup level_removal_cg;
    level_removal: coverpoint removal {
      bins one_version = {1}; bins two_versions = {2}; bins two_versions_one_level = {3};
    }
  endgroup

  covergroup pair_distance_cg;
    pair_distance: coverpoint pair_distance {bins distance[] = {[1 : 12]};}
  endgroup

  // ---------------------------------------------------------------------------
  // Short-sale price test
  // ---------------------------------------------------------------------------
  // Failed parts of a SHORT_SALE reject as the audit record names them
  covergroup short_sale_parts_cg;
    short_sale_parts: coverpoint short_parts {
      bins locate = {3'b001};
      bins at_bid = {3'b010};
      bins no_bid = {3'b100};
      bins locate_at_bid = {3'b011};
      bins locate_no_bid = {3'b101};
    }
  endgroup

  // A sell short with the exempt flag while the restriction is in effect
  covergroup short_exempt_cg;
    short_exempt: coverpoint exempt_honoured {bins ignored = {0}; bins honoured = {1};}
  endgroup

  // A sell short that meets the price part
  covergroup short_bid_cg;
    short_bid: coverpoint bid_usable {bins not_usable = {0}; bins usable = {1};}
  endgroup

  localparam int unsigned QUOTE_KIND_UNRESTRICTED = 0;
  localparam int unsigned QUOTE_KIND_RESTRICTED = 1;
  localparam int unsigned QUOTE_KIND_NO_BID = 2;
  localparam int unsigned QUOTE_KIND_CLAMPED = 3;

  covergroup quote_kind_cg;
    quote_kind: coverpoint quote_kind {
      bins unrestricted = {QUOTE_KIND_UNRESTRICTED};
      bins restricted = {QUOTE_KIND_RESTRICTED};
      bins no_bid = {QUOTE_KIND_NO_BID};
      bins clamped_bid = {QUOTE_KIND_CLAMPED};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Firm and trader limits
  // ---------------------------------------------------------------------------
  // Levels named by a CREDIT or KILL_ACCOUNT reject: [0] account, [1] firm,
  // [2] trader
  covergroup credit_levels_cg;
    credit_levels: coverpoint credit_levels {bins levels[] = {[1 : 7]};}
  endgroup

  covergroup kill_levels_cg;
    kill_levels: coverpoint kill_levels {bins levels[] = {[1 : 7]};}
  endgroup

  // Distance back to the last op that reads or writes the same trader, and
  // the same firm
  covergroup trader_distance_cg;
    trader_distance: coverpoint trader_distance {bins distance[] = {[1 : 8]};}
  endgroup

  covergroup firm_distance_cg;
    firm_distance: coverpoint firm_distance {bins distance[] = {[1 : 8]};}
  endgroup

  // Ops of an account moved to another firm while it has live orders: a
  // replace, cancel or release of an order kept with the old firm, and a
  // new order at the new firm while such an order is live
  covergroup moved_account_cg;
    moved_account: coverpoint moved_op {
      bins replace_kept = {MOVED_REPLACE};
      bins cancel_kept = {MOVED_CANCEL};
      bins release_kept = {MOVED_RELEASE};
      bins new_elsewhere = {MOVED_NEW};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Routing and flow control
  // ---------------------------------------------------------------------------
  covergroup route_cg;
    source_port: coverpoint port {bins port[] = {[0 : N_PORTS - 1]};}
    target_session: coverpoint session {bins session[] = {[0 : N_SESSIONS - 1]};}
    port_to_session: cross source_port, target_session;
  endgroup

  // A record presented to a sink that holds ready low
  covergroup output_stall_cg;
    output_stream: coverpoint stream {
      bins response = {STREAM_RESPONSE}; bins session = {STREAM_SESSION};
    }
    output_ready: coverpoint stalled {bins ready = {0}; bins stalled = {1};}
    stream_by_ready: cross output_stream, output_ready;
  endgroup

  covergroup audit_stall_cg;
    audit_kind: coverpoint record_kind {
      bins decision = {AUD_DECISION};
      bins report = {AUD_REPORT};
      bins limit_write = {AUD_LIMIT_WRITE};
      bins kill = {AUD_KILL};
      bins symbol = {AUD_SYMBOL};
      bins generated = {AUDIT_KIND_GENERATED};
    }
    audit_waited: coverpoint stalled {bins at_once = {0}; bins after_stall = {1};}
    kind_by_wait: cross audit_kind, audit_waited;
  endgroup

  // One sample per stream caught in mid-frame when reset is asserted
  covergroup reset_mid_frame_cg;
    reset_stream: coverpoint stream {
      bins order = {STREAM_ORDER};
      bins reference = {STREAM_REFERENCE};
      bins report = {STREAM_REPORT};
      bins response = {STREAM_RESPONSE};
      bins session = {STREAM_SESSION};
      bins audit = {STREAM_AUDIT};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Mass cancel on kill
  // ---------------------------------------------------------------------------
  // Walk requests by the kind of kill that made them, the pin apart from
  // the KILL register
  localparam int unsigned REQUEST_PIN = CANCEL_ENABLES;

  covergroup walk_request_cg;
    walk_request: coverpoint request_kind {
      bins global_register = {CANCEL_ENABLE_GLOBAL};
      bins session = {CANCEL_ENABLE_SESSION};
      bins account = {CANCEL_ENABLE_ACCOUNT};
      bins firm = {CANCEL_ENABLE_FIRM};
      bins trader = {CANCEL_ENABLE_TRADER};
      bins pin = {REQUEST_PIN};
    }
  endgroup

  // Kinds of kill that held the order of a generated cancel in scope
  covergroup cancel_kind_cg;
    cancel_kind: coverpoint cancel_kind {
      bins global_kill = {CANCEL_ENABLE_GLOBAL};
      bins session = {CANCEL_ENABLE_SESSION};
      bins account = {CANCEL_ENABLE_ACCOUNT};
      bins firm = {CANCEL_ENABLE_FIRM};
      bins trader = {CANCEL_ENABLE_TRADER};
    }
  endgroup

  // Generated cancels sent, sequence numbers left by probes and by
  // generated cancels that did not commit, and the walk cases the
  // specification makes visible
  covergroup walk_event_cg;
    walk_event: coverpoint walk_event {
      bins sent = {WALK_SENT};
      bins gap = {WALK_GAP};
      bins skipped_pending = {WALK_SKIPPED_PENDING};
      bins left_scope = {WALK_LEFT_SCOPE};
      bins extended = {WALK_EXTENDED};
      bins extra_pass = {WALK_EXTRA_PASS};
      bins head_hold = {WALK_HEAD_HOLD};
      bins cancelled_again = {WALK_CANCELLED_AGAIN};
    }
  endgroup

  function new();
    walk_request_cg = new();
    cancel_kind_cg = new();
    walk_event_cg = new();
    reject_reason_cg = new();
    check_with_other_cg = new();
    message_outcome_cg = new();
    report_outcome_cg = new();
    account_distance_cg = new();
    order_distance_cg = new();
    route_cg = new();
    output_stall_cg = new();
    audit_stall_cg = new();
    reset_mid_frame_cg = new();
    self_trade_cg = new();
    level_add_cg = new();
    level_removal_cg = new();
    pair_distance_cg = new();
    short_sale_parts_cg = new();
    short_exempt_cg = new();
    short_bid_cg = new();
    quote_kind_cg = new();
    credit_levels_cg = new();
    kill_levels_cg = new();
    trader_distance_cg = new();
    firm_distance_cg = new();
    moved_account_cg = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  function void sample_decision(logic [7:0] message_type, bit malformed, logic [31:0] bitmap);
    bit approved = (bitmap == 0);
    if (malformed) message_outcome = OUTCOME_MALFORMED_REJECTED;
    else
      case (message_type)
        MSG_NEW: message_outcome = approved ? OUTCOME_NEW_APPROVED : OUTCOME_NEW_REJECTED;
        MSG_CANCEL: message_outcome = approved ? OUTCOME_CANCEL_APPROVED : OUTCOME_CANCEL_REJECTED;
        default: message_outcome = approved ? OUTCOME_REPLACE_APPROVED : OUTCOME_REPLACE_REJECTED;
      endcase
    message_outcome_cg.sample();
    if (approved) return;
    for (int b = 0; b < 32; b++)
    if (bitmap[b]) begin
      reason = b;
      reject_reason_cg.sample();
      break;
    end
    if ($countones(bitmap) < 2) return;
    for (int b = 1; b < 32; b++)
    if (bitmap[b]) begin
      check_bit = b;
      check_with_other_cg.sample();
    end
  endfunction

  function void sample_report(int unsigned kind, int unsigned outcome);
    report_outcome = (kind >= 1 && kind <= 7) ? 4 * kind + int'(outcome) : int'(outcome);
    report_outcome_cg.sample();
  endfunction

  function void sample_distances(longint account_gap, longint order_gap);
    if (account_gap > 0 && account_gap <= 8) begin
      account_distance = 32'(account_gap);
      account_distance_cg.sample();
    end
    if (order_gap >= 4 && order_gap <= 8) begin
      order_distance = 32'(order_gap);
      order_distance_cg.sample();
    end
  endfunction

  function void sample_self_trade(bit buy, bit crossed);
    stp_outcome = (buy ? 0 : 2) + int'(crossed);
    self_trade_cg.sample();
  endfunction

  function void sample_level_add(level_add_e how);
    level_add = how;
    level_add_cg.sample();
  endfunction

  function void sample_removal(int unsigned versions, bit shared);
    removal = (versions == 2 && shared) ? 3 : versions;
    level_removal_cg.sample();
  endfunction

  function void sample_pair_distance(longint distance);
    if (distance < 1 || distance > 12) return;
    pair_distance = 32'(distance);
    pair_distance_cg.sample();
  endfunction

  function void sample_short_sale(short_map_t parts, bit restricted, bit flag, bit permitted,
                                 bit usable);
    if (parts != 0) begin
      short_parts = 32'(parts);
      short_sale_parts_cg.sample();
    end
    if (!restricted) return;
    if (flag) begin
      exempt_honoured = permitted;
      short_exempt_cg.sample();
    end
    if (!(flag && permitted)) begin
      bid_usable = usable;
      short_bid_cg.sample();
    end
  endfunction

  function void sample_quote(bit restricted, bit bid_valid, bit clamped);
    quote_kind = restricted ? QUOTE_KIND_RESTRICTED : QUOTE_KIND_UNRESTRICTED;
    quote_kind_cg.sample();
    if (!bid_valid || clamped) begin
      quote_kind = bid_valid ? QUOTE_KIND_CLAMPED : QUOTE_KIND_NO_BID;
      quote_kind_cg.sample();
    end
  endfunction

  function void sample_levels(hier_map_t credit, hier_map_t kill);
    if (credit != 0) begin
      credit_levels = 32'(credit);
      credit_levels_cg.sample();
    end
    if (kill != 0) begin
      kill_levels = 32'(kill);
      kill_levels_cg.sample();
    end
  endfunction

  function void sample_level_distances(longint trader_gap, longint firm_gap);
    if (trader_gap > 0 && trader_gap <= 8) begin
      trader_distance = 32'(trader_gap);
      trader_distance_cg.sample();
    end
    if (firm_gap > 0 && firm_gap <= 8) begin
      firm_distance = 32'(firm_gap);
      firm_distance_cg.sample();
    end
  endfunction

  function void sample_moved(moved_op_e op);
    moved_op = op;
    moved_account_cg.sample();
  endfunction

  function void sample_route(int unsigned source, int unsigned target);
    port = source;
    session = target;
    route_cg.sample();
  endfunction

  function void sample_output(stream_e kind, bit held);
    stream  = kind;
    stalled = held;
    output_stall_cg.sample();
  endfunction

  function void sample_audit(logic [7:0] kind, bit held);
    record_kind = 32'(kind);
    stalled = held;
    audit_stall_cg.sample();
  endfunction

  function void sample_request(int unsigned kind, bit pin);
    request_kind = pin ? REQUEST_PIN : kind;
    walk_request_cg.sample();
  endfunction

  function void sample_cancel_kind(int unsigned kind);
    cancel_kind = kind;
    cancel_kind_cg.sample();
  endfunction

  function void sample_walk(walk_event_e event_kind);
    walk_event = event_kind;
    walk_event_cg.sample();
  endfunction

  function void sample_reset(stream_e kind);
    stream = kind;
    reset_mid_frame_cg.sample();
  endfunction
endclass
