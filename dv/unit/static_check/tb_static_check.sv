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
  localparam logic [TIME_W-1:0] REFERENCE_TIME = 64'h0000_1000_0000_0000;
  localparam int unsigned RESULT_DELAY = STAGE_STATIC - STAGE_ISSUE;
  localparam int unsigned SYMBOL_DELAY = STAGE_SYMBOL - STAGE_ISSUE;

  typedef logic [127:0] wide_t;

  typedef struct {
    longint unsigned cycle;
    wide_t           value;
  } change_t;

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

  function automatic check_map_t expected_fail(record_t r);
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
    longint signed        at2;
    longint signed        at4;
    logic          [63:0] age;
    logic          [ 5:1] field;
    op    = r.op;
    fail  = '0;
    at2   = seen_by(r.issued, SAMPLE_KILL);
    at4   = seen_by(r.issued, SAMPLE_SYMBOL_ATTR);
    price = wide_t'(op.price);
    qty   = wide_t'(op.qty);
    field = op.fail[5:1];

    if (op.kind == OP_REPORT || op.kind == OP_CONTROL || op.kind == OP_NONE) return '0;
    if (op.kind == OP_MALFORMED || op.fail[0]) return 32'h1;
    if (op.kind == OP_CANCEL) begin
      fail[3:1] = field[3:1];
      return fail;
    end
    if (field != 0) begin
      fail[5:1] = field;
      return fail;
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
      fail[CHK_SHORT_SALE] = attribute[1] && (op.side == SIDE_E_SHORT) && !op.locate;
      reference_valid =
          value_at(CFG_REF_INVALIDATE, r.sym.sym_idx, seen_by(r.issued, SAMPLE_REFERENCE), 0) != 0;
      fail[CHK_NO_REFERENCE] = !reference_valid;
      if (reference_valid) begin
        stale_limit = value_at(CFG_STALE_LIMIT, 0, seen_by(r.issued, SAMPLE_STALE), 0);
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
    end

    // Account order limits
    limits = value_at(CFG_ACCOUNT_ORDER, op.account, seen_by(r.issued, SAMPLE_ACCOUNT_ORDER), 0);
    fail[CHK_MAX_QUANTITY] = qty > saturate(limits[31:0], QTY_W);
    fail[CHK_MAX_NOTIONAL] = price * qty > saturate(limits[127:32], NOTIONAL_W);
    return fail;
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
    changes[key_of(table_id, index)].push_back('{cycle: effective, value: data});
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
    return (max_notional << 32) | max_qty;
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
  // Ops
  // ---------------------------------------------------------------------------
  logic               running;
  record_t            in_flight   [           $];
  record_t            symbol_pipe [SYMBOL_DELAY];
  logic               symbol_valid[SYMBOL_DELAY];
  int unsigned        issued;
  logic        [31:0] next_seq;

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

    for (int b = 0; b < $bits(op_t); b++) raw[b] = 1'($urandom_range(1));
    op = raw;
    op.seq = next_seq;
    op.kind = random_kind();
    op.fail = '0;
    op.side = side_e'($urandom_range(2));
    op.locate = $urandom_range(1);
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
    case ($urandom_range(
        9
    ))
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
        5
    ))
      0: op.now = REFERENCE_TIME + stale_limit;
      1: op.now = REFERENCE_TIME + stale_limit + 1;
      2: op.now = REFERENCE_TIME - 1;
      3: op.now = {$urandom, $urandom};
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
          automatic record_t    old = in_flight.pop_front();
          automatic check_map_t want = expected_fail(old);
          automatic wide_t      notional = expected_notional(old.op);
          if (cycle != old.issued + RESULT_DELAY) begin
            $error("seq %0h issued in %0d, result in %0d", old.op.seq, old.issued, cycle);
            errors++;
          end
          if (result_c.data.seq !== old.op.seq) begin
            $error("result seq %0h expected %0h", result_c.data.seq, old.op.seq);
            errors++;
          end
          if (result_c.data.fail !== want) begin
            $error("seq %0h kind %s symbol %0d hit %b: fail %08h expected %08h", old.op.seq,
                   old.op.kind.name(), old.sym.sym_idx, old.sym.hit, result_c.data.fail, want);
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
          for (int b = 0; b <= 20; b++) if (want[b]) fail_counts[b]++;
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
        if ($urandom_range(3) == 0) commit(CFG_REF_INVALIDATE, symbol, 0);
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
    if (errors == 0 && results == OPS) $display("TEST PASSED");
    $finish;
  end

endmodule
