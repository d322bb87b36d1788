// =============================================================================
// tb_static_check.sv : static checks against a model of bits 0 to 20
// =============================================================================

module tb_static_check;

  import pbr_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned OPS = 40_000;
  localparam int unsigned CLASSES = 16;
  localparam int unsigned SYMBOLS_USED = 24;
  localparam int unsigned NEIGHBOURS = 8;
  localparam int unsigned REFERENCED = 18;
  localparam int unsigned ACCOUNTS_USED = 6;
  localparam logic [TIME_W-1:0] REFERENCE_TIME = 64'h0000_1000_FFFF_8000;
  localparam int unsigned RESULT_DELAY = STAGE_STATIC - STAGE_ISSUE;
  localparam int unsigned SYMBOL_DELAY = STAGE_SYMBOL - STAGE_ISSUE;
  localparam int unsigned QUOTE_SETTLE = 16;
  localparam int unsigned QUOTE_RATE = 30;

  // Account order limits reach bit 128
  typedef logic [159:0] wide_t;

  typedef struct {
    longint unsigned cycle;
    wide_t           value;
  } change_t;

  typedef struct {
    longint unsigned cycle;
    logic            clear;
    quote_t          word;
  } quote_event_t;

  typedef struct packed {
    check_map_t fail;
    short_map_t short_fail;
  } outcome_t;

  typedef struct {
    op_t             op;
    sym_res_t        sym;
    longint unsigned issued;
    logic            kill_global;
    logic [7:0]      kill_session;
  } record_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [    TIME_W-1:0] tod;
  logic                  cfg_busy;
  logic                  kill_global;
  logic [N_SESSIONS-1:0] kill_session;
  logic                  s_ref_tvalid;
  logic                  s_ref_tready;
  logic [     REF_W-1:0] s_ref_tdata;
  logic                  ref_dropped;

  pbr_chan_if #(.T(op_t)) issue_c ();
  pbr_chan_if #(.T(sym_res_t)) sym_c ();
  pbr_chan_if #(.T(static_res_t)) result_c ();
  pbr_cfg_if cfg_c ();

  pbr_static_check dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tod         (tod),
      .issue       (issue_c),
      .sym         (sym_c),
      .result      (result_c),
      .cfg         (cfg_c),
      .cfg_busy    (cfg_busy),
      .kill_global (kill_global),
      .kill_session(kill_session),
      .s_ref_tvalid(s_ref_tvalid),
      .s_ref_tready(s_ref_tready),
      .s_ref_tdata (s_ref_tdata),
      .ref_dropped (ref_dropped)
  );

  always #5 clk = ~clk;

  assign issue_c.ready  = 1'b1;
  assign result_c.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  change_t         changes        [longint unsigned][$];
  wide_t           reference_upper[int unsigned];
  wide_t           reference_lower[int unsigned];
  wide_t           reference_price[int unsigned];
  int unsigned     symbols        [ SYMBOLS_USED];
  int unsigned     neighbour_base;
  int unsigned     accounts       [ACCOUNTS_USED];
  int unsigned     errors;
  int unsigned     results;
  int unsigned     fail_counts    [           21];
  int unsigned     short_counts   [            3];
  quote_event_t    quote_events   [int unsigned]    [$];
  int unsigned     drops_expected;
  int unsigned     drops_seen;
  logic            running;

  function automatic longint unsigned key_of(cfg_table_e table_id, int unsigned index);
    return (longint'(table_id) << 32) | index;
  endfunction

  // Value committed at or before the given cycle
  function automatic wide_t value_at(cfg_table_e table_id, int unsigned index, longint signed limit,
                                     wide_t initial_value);
    wide_t           value;
    longint unsigned key;
    value = initial_value;
    key   = key_of(table_id, index);
    if (changes.exists(key)) begin
      for (int k = 0; k < changes[key].size(); k++) begin
        if (longint'(changes[key][k].cycle) <= limit) value = changes[key][k].value;
      end
    end
    return value;
  endfunction

  // Last commit seen by an op issued (c2) in cycle t
  function automatic longint signed seen_by(longint unsigned issued, int unsigned sample);
    return longint'(issued) + sample - 3;
  endfunction

  function automatic wide_t saturate(wide_t value, int unsigned width);
    wide_t top;
    top = (wide_t'(1) << width) - 1;
    return (value > top) ? top : value;
  endfunction

  // Quote words that an op issued in the given cycle may read. A clear is
  // exact, like any commit. A quote may be seen once it is accepted and must
  // be seen QUOTE_SETTLE cycles later. A quote accepted in the cycle of a
  // clear is discarded, so it is ordered before the clear.
  task automatic insert_quote_event(int unsigned index, quote_event_t event_new);
    int position;
    if (!quote_events.exists(index)) begin
      quote_events[index].push_back(event_new);
      return;
    end
    position = quote_events[index].size();
    while (position > 0 && (quote_events[index][position-1].cycle > event_new.cycle
        || (quote_events[index][position-1].cycle == event_new.cycle
        && quote_events[index][position-1].clear && !event_new.clear))) begin
      position--;
    end
    quote_events[index].insert(position, event_new);
  endtask

  function automatic void possible_quotes(int unsigned index, longint unsigned issued,
                                          ref quote_t words[$]);
    longint signed clear_limit;
    longint signed certain_limit;
    longint signed accept_limit;
    words         = {};
    clear_limit   = seen_by(issued, SAMPLE_REFERENCE);
    certain_limit = longint'(issued) - QUOTE_SETTLE;
    accept_limit  = longint'(issued) + 2;
    if (quote_events.exists(index)) begin
      for (int k = quote_events[index].size() - 1; k >= 0; k--) begin
        automatic quote_event_t e = quote_events[index][k];
        if (e.clear) begin
          if (longint'(e.cycle) <= clear_limit) begin
            words.push_back('0);
            return;
          end
        end else if (longint'(e.cycle) <= certain_limit) begin
          words.push_back(e.word);
          return;
        end else if (longint'(e.cycle) <= accept_limit) begin
          words.push_back(e.word);
        end
      end
    end
    words.push_back('0);
  endfunction

  function automatic outcome_t expected_outcome(record_t r, quote_t quote);
    outcome_t             out;
    check_map_t           fail;
    op_t                  op;
    wide_t                price;
    wide_t                qty;
    wide_t                limits;
    wide_t                attribute;
    wide_t                tick;
    wide_t                lot;
    wide_t                stale_limit;
    logic                 reference_valid;
    logic                 exempt;
    logic                 bid_usable;
    logic                 price_part;
    longint signed        at2;
    longint signed        at4;
    logic          [63:0] age;
    logic          [63:0] bid_age;
    logic          [ 5:1] field;
    op = r.op;
    fail = '0;
    out.fail = '0;
    out.short_fail = '0;
    at2 = seen_by(r.issued, SAMPLE_KILL);
    at4 = seen_by(r.issued, SAMPLE_SYMBOL_ATTR);
    price = wide_t'(op.price);
    qty = wide_t'(op.qty);
    field = op.fail[5:1];
    limits = value_at(CFG_ACCOUNT_ORDER, op.account, seen_by(r.issued, SAMPLE_ACCOUNT_ORDER), 0);
    stale_limit = value_at(CFG_STALE_LIMIT, 0, seen_by(r.issued, SAMPLE_STALE), 0);

    if (op.kind == OP_REPORT || op.kind == OP_CONTROL || op.kind == OP_NONE) return out;
    if (op.kind == OP_MALFORMED || op.fail[0]) begin
      out.fail = 32'h1;
      return out;
    end
    if (op.kind == OP_CANCEL) begin
      out.fail[3:1] = field[3:1];
      return out;
    end
    if (field != 0) begin
      out.fail[5:1] = field;
      return out;
    end

    // Kill
    fail[CHK_KILL_GLOBAL] = r.kill_global;
    fail[CHK_KILL_SESSION] = (op.session < N_SESSIONS) && r.kill_session[op.session];
    fail[CHK_KILL_ACCOUNT] = value_at(CFG_ACCOUNT_KILL, op.account, at2, 0) != 0;

    // Symbol
    fail[CHK_UNKNOWN_SYMBOL] = !r.sym.hit;
    if (r.sym.hit) begin
      attribute = value_at(CFG_SYMBOL_ATTR, r.sym.sym_idx, at4, 0);
      fail[CHK_HALTED] = attribute[2];
      fail[CHK_RESTRICTED] = attribute[0];
      reference_valid =
          value_at(CFG_REF_INVALIDATE, r.sym.sym_idx, seen_by(r.issued, SAMPLE_REFERENCE), 0) != 0;
      fail[CHK_NO_REFERENCE] = !reference_valid;
      if (reference_valid) begin
        age = op.now - REFERENCE_TIME;
        fail[CHK_STALE] = wide_t'(age) > stale_limit;
        fail[CHK_ABOVE_BAND] = price > reference_upper[r.sym.sym_idx];
        fail[CHK_BELOW_BAND] = price < reference_lower[r.sym.sym_idx];
      end
      tick = value_at(CFG_TICK_CLASS, r.sym.tick_class, seen_by(r.issued, SAMPLE_CLASS), 1);
      lot  = value_at(CFG_LOT_CLASS, r.sym.lot_class, seen_by(r.issued, SAMPLE_CLASS), 1);
      if (tick == 0) tick = 1;
      if (lot == 0) lot = 1;
      fail[CHK_TICK] = (price % tick) != 0;
      fail[CHK_LOT]  = (qty % lot) != 0;

      // Short sale: locate, then the price test under a restriction
      if (op.side == SIDE_E_SHORT) begin
        exempt = op.short_exempt && limits[128];
        bid_age = op.now - quote.written;
        bid_usable = quote.seen && quote.bid_valid && (wide_t'(bid_age) <= stale_limit);
        price_part = (!quote.seen || quote.restricted) && !exempt
            && !(bid_usable && price > wide_t'(quote.bid));
        out.short_fail[SHORT_LOCATE] = attribute[1] && !op.locate;
        out.short_fail[SHORT_AT_BID] = price_part && bid_usable;
        out.short_fail[SHORT_NO_BID] = price_part && !bid_usable;
        fail[CHK_SHORT_SALE] = (out.short_fail != 0);
      end
    end

    // Account order limits
    fail[CHK_MAX_QUANTITY] = qty > saturate(limits[31:0], QTY_W);
    fail[CHK_MAX_NOTIONAL] = price * qty > saturate(limits[127:32], NOTIONAL_W);
    out.fail = fail;
    return out;
  endfunction

  function automatic wide_t expected_notional(op_t op);
    if (op.kind != OP_NEW && op.kind != OP_REPLACE) return 0;
    if (op.price[PRICE_W-1]) return 0;
    return wide_t'(op.price) * wide_t'(op.qty);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle count and time of day
  // ---------------------------------------------------------------------------
  logic freeze_time;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      tod   <= REFERENCE_TIME;
    end else begin
      cycle <= cycle + 1;
      if (!freeze_time) tod <= tod + 64'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic cfg_claimed;

  task automatic commit(cfg_table_e table_id, int unsigned index, wide_t data);
    longint unsigned effective;
    while (cfg_claimed) @(posedge clk);
    cfg_claimed = 1'b1;
    while (cfg_busy) @(posedge clk);
    cfg_c.valid    <= 1'b1;
    cfg_c.table_id <= table_id;
    cfg_c.index    <= index;
    cfg_c.data     <= CFG_DATA_W'(data);
    effective = cycle + 1;
    @(posedge clk);
    cfg_c.valid <= 1'b0;
    if (table_id == CFG_TICK_CLASS || table_id == CFG_LOT_CLASS) begin
      // The class entry changes at the end of the last busy cycle
      @(posedge clk);
      while (cfg_busy) @(posedge clk);
      effective = cycle - 1;
    end else begin
      @(posedge clk);
    end
    if (table_id == CFG_SYMBOL_CLEAR) begin
      changes[key_of(CFG_REF_INVALIDATE, index)].push_back('{cycle: effective, value: 0});
      insert_quote_event(index, '{cycle: effective, clear: 1'b1, word: '0});
    end else begin
      changes[key_of(table_id, index)].push_back('{cycle: effective, value: data});
    end
    cfg_claimed = 1'b0;
  endtask

  function automatic wide_t random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic wide_t random_order_limits();
    wide_t max_qty;
    wide_t max_notional;
    case ($urandom_range(
        5
    ))
      0: max_qty = 32'hFFFF_FFFF;
      1: max_qty = 0;
      default: max_qty = $urandom_range(1, 1 << 20);
    endcase
    case ($urandom_range(
        5
    ))
      0: max_notional = random_wide() >> 32;
      1: max_notional = 0;
      default: max_notional = random_wide() >> (128 - $urandom_range(20, NOTIONAL_W - 4));
    endcase
    return (wide_t'($urandom_range(1)) << 128) | (max_notional << 32) | max_qty;
  endfunction

  function automatic wide_t random_tick();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return 5;
      3: return 100;
      4: return wide_t'(1) << $urandom_range(12);
      5: return $urandom_range(1, 30);
      6: return random_wide() >> 64;
      default: return $urandom_range(1, 2000);
    endcase
  endfunction

  function automatic wide_t random_lot();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return 100;
      3: return $urandom_range(1, 12);
      4: return wide_t'($urandom);
      default: return $urandom_range(1, 500);
    endcase
  endfunction

  function automatic wide_t random_attribute();
    return wide_t'($urandom_range(7) & $urandom_range(7));
  endfunction

  function automatic logic [TIME_W-1:0] random_stale_limit();
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return 64'hFFFF_FFFF_FFFF_FFFF;
      default: return 64'($urandom_range(1, 100000));
    endcase
  endfunction

  // Reference update with the time of day held at REFERENCE_TIME. The caller
  // drops valid after the last one, because a valid cleared and set again in
  // one time step was lost in one simulator.
  task automatic send_reference(int unsigned index);
    logic  [63:0] price;
    logic  [15:0] bps;
    wide_t        band;
    price = 64'($urandom_range(1, 1 << 20)) * 64'($urandom_range(1, 3000));
    if (PRICE_W == 32) price = price & 64'h3FFF_FFFF;
    if (price == 0) price = 1;
    bps = 16'($urandom_range(0, 12000));
    s_ref_tvalid <= 1'b1;
    s_ref_tdata  <= {price, 16'h0, bps, 32'(index)};
    do @(posedge clk); while (!s_ref_tready);
    band = (wide_t'(price) * ((bps > 10000) ? 10000 : bps)) / 10000;
    reference_price[index] = price;
    reference_upper[index] = price + band;
    reference_lower[index] = price - band;
    changes[key_of(CFG_REF_INVALIDATE, index)].push_back('{cycle: cycle, value: 1});
  endtask

  // ---------------------------------------------------------------------------
  // Quotes and dropped records
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] random_bid(int unsigned index);
    logic [63:0] near;
    near = reference_price.exists(index) ? reference_price[index] : 64'($urandom_range(1, 5000));
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return -64'($urandom_range(1, 1000));
      2: return 64'hFFFF_FFFF_FFFF_FFFF >> 1;
      3: return (64'd1 << (PRICE_W - 1)) + 64'($urandom);
      default: return near + 64'($urandom_range(0, 10)) - 64'd5;
    endcase
  endfunction

  function automatic logic [REF_W-1:0] quote_record(int unsigned index);
    logic [REF_W-1:0] data;
    data = {random_bid(index), $urandom, $urandom};
    data[31:0] = index;
    data[REF_KIND_LSB+:REF_KIND_W] = REF_KIND_QUOTE;
    data[REF_RESTRICT_BIT] = ($urandom_range(3) != 0);
    return data;
  endfunction

  // Every record here is a quote or is dropped, so the references stay put
  function automatic logic [REF_W-1:0] stream_record();
    logic [REF_W-1:0] data;
    data = quote_record(symbols[$urandom_range(SYMBOLS_USED-1)]);
    case ($urandom_range(
        19
    ))
      0: data[REF_KIND_LSB+:REF_KIND_W] = REF_KIND_W'($urandom_range(2, 15));
      1: data[31:0] = N_SYMBOLS + $urandom_range(1000);
      2: begin
        data[REF_KIND_LSB+:REF_KIND_W] = REF_KIND_LAST_SALE;
        data[127:64] = ($urandom_range(1) == 0) ? 64'd0 : -64'($urandom_range(1, 99));
      end
      3: begin
        data[REF_KIND_LSB+:REF_KIND_W] = REF_KIND_LAST_SALE;
        data[31:0] = 32'hFFFF_FFFF - $urandom_range(9);
      end
      default: ;
    endcase
    return data;
  endfunction

  // Model of the stream's decode, on every accepted record
  task automatic record_accepted(logic [REF_W-1:0] data, longint unsigned at,
                                 logic [TIME_W-1:0] time_of_day);
    logic        [          31:0] index;
    logic signed [          63:0] price;
    logic signed [          63:0] top;
    logic        [REF_KIND_W-1:0] kind;
    quote_t                       word;
    index = data[31:0];
    price = data[127:64];
    kind  = data[REF_KIND_LSB+:REF_KIND_W];
    top   = (64'sd1 <<< (PRICE_W - 1)) - 1;
    if (index >= N_SYMBOLS || (kind != REF_KIND_LAST_SALE && kind != REF_KIND_QUOTE)) begin
      drops_expected++;
    end else if (kind == REF_KIND_LAST_SALE) begin
      if (price <= 0 || price > top) drops_expected++;
    end else begin
      word.seen       = 1'b1;
      word.restricted = data[REF_RESTRICT_BIT];
      word.bid_valid  = (price > 0);
      word.bid        = (price <= 0) ? '0 : (price > top) ? PRICE_W'(top) : PRICE_W'(price);
      word.written    = time_of_day;
      insert_quote_event(index, '{cycle: at, clear: 1'b0, word: word});
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && s_ref_tvalid && s_ref_tready) record_accepted(s_ref_tdata, cycle, tod);
    if (rst_n && ref_dropped) drops_seen++;
  end

  // Quotes at random while ops run, some on consecutive cycles
  task automatic stream_quotes();
    while (running) begin
      if ($urandom_range(99) < QUOTE_RATE) begin
        s_ref_tvalid <= 1'b1;
        s_ref_tdata  <= stream_record();
        do @(posedge clk); while (!s_ref_tready);
      end else begin
        s_ref_tvalid <= 1'b0;
        @(posedge clk);
      end
    end
    s_ref_tvalid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Ops
  // ---------------------------------------------------------------------------
  record_t            in_flight   [           $];
  record_t            symbol_pipe [SYMBOL_DELAY];
  logic               symbol_valid[SYMBOL_DELAY];
  int unsigned        issued;
  logic        [31:0] next_seq;

  function automatic quote_t latest_quote(int unsigned index);
    if (!quote_events.exists(index) || quote_events[index].size() == 0) return '0;
    return quote_events[index][quote_events[index].size()-1].word;
  endfunction

  function automatic op_kind_e random_kind();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 45) return OP_NEW;
    if (pick < 65) return OP_REPLACE;
    if (pick < 80) return OP_CANCEL;
    if (pick < 85) return OP_MALFORMED;
    if (pick < 95) return OP_REPORT;
    return OP_CONTROL;
  endfunction

  function automatic record_t random_record();
    record_t                       r;
    op_t                           op;
    sym_res_t                      sym;
    int unsigned                   symbol;
    wide_t                         tick;
    wide_t                         lot;
    wide_t                         limits;
    wide_t                         price;
    wide_t                         qty;
    wide_t                         top_price;
    logic        [     TIME_W-1:0] stale_limit;
    logic        [$bits(op_t)-1:0] raw;
    quote_t                        quote;

    for (int b = 0; b < $bits(op_t); b++) raw[b] = 1'($urandom_range(1));
    op = raw;
    op.seq = next_seq;
    op.kind = random_kind();
    op.fail = '0;
    op.side = side_e'($urandom_range(2));
    op.locate = $urandom_range(1);
    op.short_exempt = $urandom_range(1);
    op.account = ACCOUNT_W'(($urandom_range(7) == 0) ? $urandom_range(N_ACCOUNTS - 1) :
                            accounts[$urandom_range(ACCOUNTS_USED-1)]);
    op.session = SESSION_W'($urandom_range((1 << SESSION_W) - 1));
    if ($urandom_range(9) == 0) op.fail[5:1] = 5'($urandom_range(1, 31));
    if (op.kind == OP_MALFORMED) op.fail[0] = 1'b1;

    symbol         = symbols[$urandom_range(SYMBOLS_USED-1)];
    sym.seq        = next_seq;
    sym.hit        = ($urandom_range(9) != 0);
    sym.sym_idx    = SYM_IDX_W'(sym.hit ? symbol : $urandom_range(N_SYMBOLS - 1));
    sym.tick_class = CLASS_W'($urandom_range(CLASSES - 1));
    sym.lot_class  = CLASS_W'($urandom_range(CLASSES - 1));

    // Price about the band and on or off the tick
    top_price      = (wide_t'(1) << (PRICE_W - 1)) - 1;
    tick           = value_at(CFG_TICK_CLASS, sym.tick_class, longint'(cycle), 1);
    if (tick == 0) tick = 1;
    price = reference_price.exists(symbol) ? reference_price[symbol] : $urandom_range(1, 5000);
    quote = latest_quote(symbol);
    case ($urandom_range(
        12
    ))
      10: price = wide_t'(quote.bid);
      11: price = wide_t'(quote.bid) + 1;
      12: price = wide_t'(quote.bid) - 1;
      0: if (reference_upper.exists(symbol)) price = reference_upper[symbol];
      1: if (reference_upper.exists(symbol)) price = reference_upper[symbol] + 1;
      2: if (reference_lower.exists(symbol)) price = reference_lower[symbol];
      3: if (reference_lower.exists(symbol)) price = reference_lower[symbol] - 1;
      4: price = random_wide() & top_price;
      5: price = price + $urandom_range(7) - 3;
      default: price = (price / tick) * tick + (($urandom_range(3) == 0) ? 1 : 0);
    endcase
    if (price == 0 || price > top_price) price = 1;

    // Quantity about the lot and the account limits
    lot = value_at(CFG_LOT_CLASS, sym.lot_class, longint'(cycle), 1);
    if (lot == 0) lot = 1;
    limits = value_at(CFG_ACCOUNT_ORDER, op.account, longint'(cycle), 0);
    case ($urandom_range(
        7
    ))
      0: qty = saturate(limits[31:0], QTY_W);
      1: qty = saturate(limits[31:0], QTY_W) + 1;
      2: qty = saturate(limits[127:32], NOTIONAL_W) / price;
      3: qty = saturate(limits[127:32], NOTIONAL_W) / price + 1;
      4: qty = wide_t'($urandom);
      default: qty = lot * $urandom_range(1, 40);
    endcase
    qty = qty & ((wide_t'(1) << QTY_W) - 1);
    if (qty == 0) qty = 1;
    op.price = PRICE_W'(price);
    op.qty   = QTY_W'(qty);
    if (op.fail[5] && $urandom_range(1)) op.price = -op.price;

    // Time about the stale limit
    stale_limit = TIME_W'(value_at(CFG_STALE_LIMIT, 0, longint'(cycle), 0));
    case ($urandom_range(
        9
    ))
      0: op.now = REFERENCE_TIME + stale_limit;
      1: op.now = REFERENCE_TIME + stale_limit + 1;
      2: op.now = REFERENCE_TIME - 1;
      3: op.now = {$urandom, $urandom};
      4: op.now = quote.written + stale_limit;
      5: op.now = quote.written + stale_limit + 1;
      6: op.now = quote.written - 1;
      7: op.now = tod + TIME_W'($urandom_range(0, 2000)) - 1000;
      default: op.now = REFERENCE_TIME + TIME_W'($urandom_range(0, 200000));
    endcase

    r.op  = op;
    r.sym = sym;
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_c.valid <= 1'b0;
      issue_c.data  <= '0;
      sym_c.valid   <= 1'b0;
      sym_c.data    <= '0;
      kill_global   <= 1'b0;
      kill_session  <= '0;
      issued        <= 0;
      next_seq      <= 32'h8000_0000;
      results       <= 0;
      for (int s = 0; s < SYMBOL_DELAY; s++) symbol_valid[s] <= 1'b0;
    end else begin
      automatic record_t r;
      automatic logic fire;
      automatic logic global_next = kill_global;
      automatic logic [N_SESSIONS-1:0] session_next = kill_session;

      // Kill inputs wander
      if ($urandom_range(99) < 3) global_next = ~global_next;
      if ($urandom_range(99) < 3) session_next[$urandom_range(N_SESSIONS-1)] ^= 1'b1;
      kill_global  <= global_next;
      kill_session <= session_next;

      // Issue at c2
      fire           = running && (issued < OPS) && ($urandom_range(9) < 8);
      r              = random_record();
      r.issued       = cycle + 1;
      r.kill_global  = global_next;
      r.kill_session = 8'(session_next);
      issue_c.valid <= fire;
      issue_c.data  <= r.op;
      if (fire) begin
        in_flight.push_back(r);
        issued   <= issued + 1;
        next_seq <= next_seq + 1;
      end

      // Resolver result at c4
      symbol_pipe[0]  <= r;
      symbol_valid[0] <= fire;
      for (int s = 1; s < SYMBOL_DELAY; s++) begin
        symbol_pipe[s]  <= symbol_pipe[s-1];
        symbol_valid[s] <= symbol_valid[s-1];
      end
      sym_c.valid <= symbol_valid[SYMBOL_DELAY-1];
      sym_c.data <= symbol_valid[SYMBOL_DELAY-1] ? symbol_pipe[SYMBOL_DELAY-1].sym : {$bits(
          sym_res_t
      ) {1'b1}};

      // Static result at c8
      if (result_c.valid) begin
        results <= results + 1;
        if (in_flight.size() == 0) begin
          $error("result seq %0h with no op in flight", result_c.data.seq);
          errors++;
        end else begin
          automatic record_t old = in_flight.pop_front();
          automatic quote_t candidates[$];
          automatic outcome_t want;
          automatic outcome_t got;
          automatic logic matched = 1'b0;
          automatic wide_t notional = expected_notional(old.op);
          possible_quotes(old.sym.sym_idx, old.issued, candidates);
          got  = '{fail: result_c.data.fail, short_fail: result_c.data.short_fail};
          want = expected_outcome(old, candidates[0]);
          foreach (candidates[k]) begin
            automatic outcome_t option = expected_outcome(old, candidates[k]);
            if (got === option) begin
              matched = 1'b1;
              want    = option;
            end
          end
          if (cycle != old.issued + RESULT_DELAY) begin
            $error("seq %0h issued in %0d, result in %0d", old.op.seq, old.issued, cycle);
            errors++;
          end
          if (result_c.data.seq !== old.op.seq) begin
            $error("result seq %0h expected %0h", result_c.data.seq, old.op.seq);
            errors++;
          end
          if (!matched) begin
            $error("seq %0h kind %s symbol %0d hit %b: fail %08h short %03b expected %08h %03b",
                   old.op.seq, old.op.kind.name(), old.sym.sym_idx, old.sym.hit,
                   result_c.data.fail, result_c.data.short_fail, want.fail, want.short_fail);
            errors++;
          end
          if (wide_t'(result_c.data.notional) !== notional) begin
            $error("seq %0h notional %0d expected %0d", old.op.seq, result_c.data.notional,
                   notional);
            errors++;
          end
          if (result_c.data.sym_idx !== old.sym.sym_idx) begin
            $error("seq %0h sym_idx %0d expected %0d", old.op.seq, result_c.data.sym_idx,
                   old.sym.sym_idx);
            errors++;
          end
          for (int b = 0; b <= 20; b++) if (want.fail[b]) fail_counts[b]++;
          for (int b = 0; b < 3; b++) if (want.short_fail[b]) short_counts[b]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // Configuration changes while ops run
  task automatic random_commit();
    int unsigned symbol;
    symbol = symbols[$urandom_range(SYMBOLS_USED-1)];
    case ($urandom_range(
        6
    ))
      0:
      commit(CFG_ACCOUNT_ORDER, accounts[$urandom_range(ACCOUNTS_USED-1)], random_order_limits());
      1: commit(CFG_ACCOUNT_KILL, accounts[$urandom_range(ACCOUNTS_USED-1)], $urandom_range(1));
      2: commit(CFG_SYMBOL_ATTR, symbol, random_attribute());
      3: commit(CFG_STALE_LIMIT, 0, random_stale_limit());
      4: commit(CFG_TICK_CLASS, $urandom_range(CLASSES - 1), random_tick());
      5: commit(CFG_LOT_CLASS, $urandom_range(CLASSES - 1), random_lot());
      default: begin
        case ($urandom_range(
            7
        ))
          0: commit(CFG_REF_INVALIDATE, symbol, 0);
          1: commit(CFG_SYMBOL_CLEAR, symbol, 0);
          default: ;
        endcase
      end
    endcase
  endtask

  initial begin
    errors           = 0;
    running          = 1'b0;
    cfg_claimed      = 1'b0;
    freeze_time      = 1'b1;
    rst_n            = 1'b0;
    s_ref_tvalid     = 1'b0;
    s_ref_tdata      = '0;
    cfg_c.valid      = 1'b0;
    cfg_c.table_id   = CFG_NONE;
    cfg_c.index      = '0;
    cfg_c.data       = '0;
    cfg_c.sweep      = 1'b0;
    cfg_c.sweep_addr = '0;
    for (int b = 0; b <= 20; b++) fail_counts[b] = 0;
    for (int b = 0; b < 3; b++) short_counts[b] = 0;
    drops_expected = 0;
    drops_seen     = 0;
    // Ends of the range, then a run of neighbours that share attribute words
    neighbour_base = $urandom_range(N_SYMBOLS - NEIGHBOURS);
    for (int s = 0; s < SYMBOLS_USED; s++) begin
      if (s < 4) symbols[s] = (s < 2) ? s : N_SYMBOLS - 1 - s;
      else if (s < 4 + NEIGHBOURS) symbols[s] = neighbour_base + s - 4;
      else symbols[s] = $urandom_range(N_SYMBOLS - 1);
    end
    for (int a = 0; a < ACCOUNTS_USED; a++) begin
      accounts[a] = (a == 0) ? N_ACCOUNTS - 1 : $urandom_range(N_ACCOUNTS - 1);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Init sweep
    for (int a = 0; a < SWEEP_DEPTH; a++) begin
      cfg_c.sweep      <= 1'b1;
      cfg_c.sweep_addr <= SWEEP_W'(a);
      @(posedge clk);
    end
    cfg_c.sweep <= 1'b0;
    @(posedge clk);

    // Tables, references at a fixed time of day
    for (int s = 0; s < REFERENCED; s++) begin
      if (!reference_price.exists(symbols[s])) send_reference(symbols[s]);
    end
    for (int s = 0; s < SYMBOLS_USED; s++) begin
      s_ref_tvalid <= 1'b1;
      s_ref_tdata  <= quote_record(symbols[s]);
      do @(posedge clk); while (!s_ref_tready);
    end
    s_ref_tvalid <= 1'b0;
    repeat (20) @(posedge clk);
    freeze_time = 1'b0;
    for (int a = 0; a < ACCOUNTS_USED; a++) begin
      commit(CFG_ACCOUNT_ORDER, accounts[a], random_order_limits());
    end
    for (int s = 0; s < SYMBOLS_USED; s++) commit(CFG_SYMBOL_ATTR, symbols[s], random_attribute());
    for (int c = 0; c < CLASSES; c++) begin
      commit(CFG_TICK_CLASS, c, random_tick());
      commit(CFG_LOT_CLASS, c, random_lot());
    end
    commit(CFG_STALE_LIMIT, 0, 64'd50000);
    commit(CFG_REF_INVALIDATE, symbols[REFERENCED-1], 0);
    repeat (10) @(posedge clk);

    // Ops, with commits landing among them
    running = 1'b1;
    fork
      stream_quotes();
    join_none
    while (issued < OPS) begin
      repeat ($urandom_range(1, 40)) @(posedge clk);
      random_commit();
    end
    running = 1'b0;
    repeat (RESULT_DELAY + 4) @(posedge clk);

    if (in_flight.size() != 0) begin
      $error("%0d ops without a result", in_flight.size());
      errors++;
    end
    $display("%0d ops, %0d results, %0d errors", issued, results, errors);
    for (int b = 6; b <= 20; b++) begin
      $display("bit %2d expected set %0d times", b, fail_counts[b]);
      if (fail_counts[b] == 0 || fail_counts[b] == results) begin
        $error("bit %0d never varied", b);
        errors++;
      end
    end
    for (int b = 0; b < 3; b++) begin
      $display("short-sale part %0d expected set %0d times", b, short_counts[b]);
      if (short_counts[b] == 0) begin
        $error("short-sale part %0d never failed", b);
        errors++;
      end
    end
    if (drops_seen != drops_expected || drops_expected == 0) begin
      $error("%0d reference records dropped, %0d expected", drops_seen, drops_expected);
      errors++;
    end
    if (errors == 0 && results == OPS) $display("TEST PASSED");
    $finish;
  end

endmodule
