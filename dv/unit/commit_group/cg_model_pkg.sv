// =============================================================================
// cg_model_pkg.sv : commit group transaction-level model
// =============================================================================

package cg_model_pkg;

  import pbr_pkg::*;

  typedef bit [127:0] wide_t;
  typedef longint signed position_t;

  localparam int unsigned LEVELS = (STP_LEVELS > 0) ? STP_LEVELS : 1;

  // ---------------------------------------------------------------------------
  // One issued op with the static result that the testbench pairs with it
  // ---------------------------------------------------------------------------
  class cg_item;
    op_t        op;
    check_map_t static_fail;
    short_map_t short_fail = '0;
    longint     issue_cycle;
    int         self_trade_expected = -1;
  endclass

  // ---------------------------------------------------------------------------
  // Expected verdict fields
  // ---------------------------------------------------------------------------
  typedef struct {
    bit               approve;
    check_map_t       fail;
    rate_map_t        rate;
    short_map_t       short_fail;
    rpt_outcome_e     outcome;
    wide_t            released;
    bit               ctl_ok;
    logic [3:0][63:0] ctl_data;
    bit               check;
    bit               stp_enable;
    bit               self_trade;
    bit               add;
    bit               sell;
    int               add_level;
    bit               remove_current;
    bit               remove_pending;
    int               current_level;
    int               pending_level;
    hier_map_t        credit_fail;
    hier_map_t        kill_fail;
    int unsigned      firm;
    int unsigned      trader;
    bit               level_known;
    gen_outcome_e     gen_outcome;
    kill_kind_map_t   cancel_scope;
    int unsigned      session;
    int unsigned      account;
    bit [63:0]        sym_key;
    side_e            side;
  } expect_t;

  typedef struct {
    int unsigned     account;
    int unsigned     firm;
    int unsigned     trader;
    int unsigned     session;
    bit [63:0]       sym_key;
    side_e           side;
    longint unsigned current_price;
    longint unsigned current_total;
    longint unsigned filled;
    bit              replace_pending;
    longint unsigned pending_price;
    longint unsigned pending_total;
    bit              cancel_pending;
    int              current_level;
    int              pending_level;
  } order_t;

  // Self-trade levels of one side of a pair, count 0 is free
  typedef struct {
    longint          price [LEVELS];
    int unsigned     count [LEVELS];
  } side_levels_t;

  typedef struct {
    position_t position;
    position_t open_buys;
    position_t open_sells;
    bit bank;
    int bucket;
    side_levels_t levels[2];
  } pair_t;

  typedef struct {
    longint unsigned message_interval;
    longint unsigned message_tolerance;
    int unsigned     notional_shift;
    longint unsigned notional_tolerance;
    bit              message_enable;
    bit              notional_enable;
  } throttle_t;

  // ---------------------------------------------------------------------------
  // Model of the book, exposure and throttles, one op at a time
  // ---------------------------------------------------------------------------
  class cg_model;

    wide_t           reserved        [N_ACCOUNTS];
    wide_t           credit_limit    [N_ACCOUNTS];
    wide_t           long_limit      [N_ACCOUNTS];
    wide_t           short_limit     [N_ACCOUNTS];
    bit              stp_enable      [N_ACCOUNTS];
    throttle_t       account_thr     [N_ACCOUNTS];
    throttle_t       session_thr     [N_SESSIONS];
    longint unsigned account_tat     [N_ACCOUNTS]               [2];
    longint unsigned session_tat     [N_SESSIONS]               [2];

    // Firm and trader levels
    int unsigned     account_firm    [N_ACCOUNTS];
    wide_t           firm_reserved   [N_FIRMS];
    wide_t           firm_limit      [N_FIRMS];
    bit              firm_kill       [N_FIRMS];
    wide_t           trader_reserved [N_TRADERS];
    wide_t           trader_limit    [N_TRADERS];
    bit              trader_kill     [N_TRADERS];

    // Kill state of generated cancels and free generator FIFO entries
    bit              kill_global;
    bit              kill_session    [N_SESSIONS];
    bit              account_kill    [N_ACCOUNTS];
    kill_kind_map_t  cancel_enable;
    int unsigned     credits         [N_SESSIONS];

    order_t          orders[bit                         [63:0]];
    pair_t           pairs[bit                          [79:0]];
    int              bucket_count    [         2][int];

    int unsigned     pair_full_count;
    int unsigned     merge_count;

    function new();
      for (int a = 0; a < N_ACCOUNTS; a++) begin
        reserved[a]     = 0;
        credit_limit[a] = 0;
        long_limit[a]   = 0;
        short_limit[a]  = 0;
        stp_enable[a]   = 0;
        account_thr[a]  = '{default: 0};
        account_tat[a]  = '{0, 0};
      end
      for (int s = 0; s < N_SESSIONS; s++) begin
        session_thr[s] = '{default: 0};
        session_tat[s] = '{0, 0};
      end
      for (int a = 0; a < N_ACCOUNTS; a++) account_firm[a] = 0;
      for (int a = 0; a < N_ACCOUNTS; a++) account_kill[a] = 0;
      for (int s = 0; s < N_SESSIONS; s++) begin
        kill_session[s] = 0;
        credits[s]      = GEN_FIFO_DEPTH;
      end
      kill_global   = 0;
      cancel_enable = '0;
      for (int f = 0; f < N_FIRMS; f++) begin
        firm_reserved[f] = 0;
        firm_limit[f]    = 0;
        firm_kill[f]     = 0;
      end
      for (int t = 0; t < N_TRADERS; t++) begin
        trader_reserved[t] = 0;
        trader_limit[t]    = 0;
        trader_kill[t]     = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Keys, sizes and reservations
    // -------------------------------------------------------------------------
    static function bit [63:0] order_id(op_t op);
      return {32'(op.port), op.coid};
    endfunction

    static function bit [79:0] pair_id(int unsigned account, bit [63:0] sym_key);
      return {16'(account), sym_key};
    endfunction

    static function longint unsigned open_of(longint unsigned total, longint unsigned filled);
      return (total > filled) ? total - filled : 0;
    endfunction

    static function wide_t saturate(wide_t value, int unsigned width);
      wide_t max_value;
      max_value = (wide_t'(1) << width) - 1;
      return (value > max_value) ? max_value : value;
    endfunction

    function void reserve_of(order_t o, output wide_t r, output longint unsigned q);
      longint unsigned open_current, open_pending;
      wide_t pending_notional;
      open_current = open_of(o.current_total, o.filled);
      r = wide_t'(o.current_price) * wide_t'(open_current);
      q = open_current;
      if (o.replace_pending) begin
        open_pending = open_of(o.pending_total, o.filled);
        pending_notional = wide_t'(o.pending_price) * wide_t'(open_pending);
        if (pending_notional > r) r = pending_notional;
        if (open_pending > q) q = open_pending;
      end
    endfunction

    function bit pair_exists(int unsigned account, bit [63:0] sym_key);
      return pairs.exists(pair_id(account, sym_key));
    endfunction

    function int count(bit bank, int bucket);
      if (!bucket_count[bank].exists(bucket)) return 0;
      return bucket_count[bank][bucket];
    endfunction

    function bit has_room(int unsigned account, bit [63:0] sym_key);
      return count(0, int'(hash_pair(0, ACCOUNT_W'(account), sym_key))) < PAIR_WAYS ||
          count(1, int'(hash_pair(1, ACCOUNT_W'(account), sym_key))) < PAIR_WAYS;
    endfunction

    function void allocate(int unsigned account, bit [63:0] sym_key);
      pair_t p;
      int b0, b1;
      b0 = int'(hash_pair(0, ACCOUNT_W'(account), sym_key));
      b1 = int'(hash_pair(1, ACCOUNT_W'(account), sym_key));
      p  = '{position: 0, open_buys: 0, open_sells: 0, bank: 0, bucket: b0, levels: '{default: 0}};
      if (count(0, b0) >= PAIR_WAYS) begin
        p.bank   = 1;
        p.bucket = b1;
      end
      bucket_count[p.bank][p.bucket]   = count(p.bank, p.bucket) + 1;
      pairs[pair_id(account, sym_key)] = p;
    endfunction

    // A pair entry is freed when position, open buys, open sells and every
    // level count are 0
    function void release_if_empty(int unsigned account, bit [63:0] sym_key);
      bit [79:0] id;
      id = pair_id(account, sym_key);
      if (!pairs.exists(id)) return;
      if (pairs[id].position == 0 && pairs[id].open_buys == 0 && pairs[id].open_sells == 0 &&
          levels_free(pairs[id])) begin
        bucket_count[pairs[id].bank][pairs[id].bucket]--;
        pairs.delete(id);
      end
    endfunction

    function void pair_values(int unsigned account, bit [63:0] sym_key, output position_t position,
                              output position_t buys, output position_t sells);
      bit [79:0] id;
      id = pair_id(account, sym_key);
      position = 0;
      buys = 0;
      sells = 0;
      if (pairs.exists(id)) begin
        position = pairs[id].position;
        buys     = pairs[id].open_buys;
        sells    = pairs[id].open_sells;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Self-trade levels
    // -------------------------------------------------------------------------
    static function bit levels_free(pair_t p);
      for (int s = 0; s < 2; s++)
        for (int l = 0; l < LEVELS; l++) if (p.levels[s].count[l] != 0) return 0;
      return 1;
    endfunction

    // Crossing test against the other side
    function bit crosses(bit [79:0] pair_key, bit sell, longint price);
      if (STP_LEVELS == 0 || !pairs.exists(pair_key)) return 0;
      for (int l = 0; l < LEVELS; l++) begin
        longint q;
        if (pairs[pair_key].levels[!sell].count[l] == 0) continue;
        q = pairs[pair_key].levels[!sell].price[l];
        if (sell ? (q >= price) : (q <= price)) return 1;
      end
      return 0;
    endfunction

    function int level_add(bit [79:0] pair_key, bit sell, longint price);
      side_levels_t v;
      int pick;
      if (STP_LEVELS == 0) return 0;
      if (!pairs.exists(pair_key)) begin
        $error("model: level add on pair %h, which does not exist", pair_key);
        return 0;
      end
      v    = pairs[pair_key].levels[sell];
      pick = -1;

      // Exact price
      for (int l = 0; l < LEVELS; l++)
        if (pick < 0 && v.count[l] != 0 && v.price[l] == price) pick = l;

      // Lowest free level
      for (int l = 0; l < LEVELS; l++)
        if (pick < 0 && v.count[l] == 0) begin
          pick       = l;
          v.price[l] = price;
        end

      // Merge into the nearest more aggressive level, else move the most
      // aggressive level out to the new price
      if (pick < 0) begin
        for (int l = 0; l < LEVELS; l++) begin
          bit beyond, nearer;
          beyond = sell ? (v.price[l] <= price) : (v.price[l] >= price);
          if (pick < 0) nearer = 1;
          else nearer = sell ? (v.price[l] > v.price[pick]) : (v.price[l] < v.price[pick]);
          if (beyond && nearer) pick = l;
        end
        merge_count++;
        if (pick < 0) begin
          for (int l = 0; l < LEVELS; l++) begin
            if (pick < 0) pick = l;
            else if (sell ? (v.price[l] < v.price[pick]) : (v.price[l] > v.price[pick])) pick = l;
          end
          v.price[pick] = price;
        end
      end

      v.count[pick]++;
      pairs[pair_key].levels[sell] = v;
      return pick;
    endfunction

    function void level_remove(bit [79:0] pair_key, bit sell, int level);
      if (STP_LEVELS == 0) return;
      if (!pairs.exists(pair_key) || pairs[pair_key].levels[sell].count[level] == 0) begin
        $error("model: level %0d of side %0d removed from pair %h with no count", level, sell,
               pair_key);
        return;
      end
      pairs[pair_key].levels[sell].count[level]--;
    endfunction

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    function void set_risk(int unsigned account, wide_t credit, wide_t long_value,
                           wide_t short_value, bit stp);
      credit_limit[account] = saturate(credit, NOTIONAL_W);
      long_limit[account]   = saturate(long_value, POS_W);
      short_limit[account]  = saturate(short_value, POS_W);
      stp_enable[account]   = stp;
    endfunction

    function void set_firm_risk(int unsigned firm, wide_t credit);
      firm_limit[firm] = saturate(credit, NOTIONAL_W);
    endfunction

    function void set_trader_risk(int unsigned trader, wide_t credit);
      trader_limit[trader] = saturate(credit, NOTIONAL_W);
    endfunction

    // -------------------------------------------------------------------------
    // GCRA
    // -------------------------------------------------------------------------
    static function longint unsigned notional_cost(wide_t c, int unsigned shift);
      wide_t shifted;
      shifted = (shift >= 128) ? 0 : c >> shift;
      return (shifted > 64'hFFFF_FFFF_FFFF_FFFF) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'(shifted);
    endfunction

    static function bit gcra_pass(longint unsigned tat, longint unsigned now, longint unsigned cost,
                                  longint unsigned tolerance);
      wide_t start;
      start = (tat > now) ? wide_t'(tat) : wide_t'(now);
      return start + wide_t'(cost) - wide_t'(now) <= wide_t'(tolerance);
    endfunction

    static function longint unsigned gcra_next(longint unsigned tat, longint unsigned now,
                                               longint unsigned cost);
      return ((tat > now) ? tat : now) + cost;
    endfunction

    function void throttle_costs(throttle_t t, wide_t c, output longint unsigned costs[2]);
      costs[0] = t.message_interval;
      costs[1] = notional_cost(c, t.notional_shift);
    endfunction

    function void throttle_check(op_t op, int unsigned account, wide_t c, output rate_map_t rate);
      longint unsigned sc[2], ac[2];
      rate = '0;
      if (!THROTTLE_EN) return;
      throttle_costs(session_thr[op.session], c, sc);
      throttle_costs(account_thr[account], c, ac);
      if (session_thr[op.session].message_enable && !gcra_pass(
              session_tat[op.session][0], op.now, sc[0], session_thr[op.session].message_tolerance
          ))
        rate[RATE_SESSION_MESSAGE] = 1;
      if (account_thr[account].message_enable && !gcra_pass(
              account_tat[account][0], op.now, ac[0], account_thr[account].message_tolerance
          ))
        rate[RATE_ACCOUNT_MESSAGE] = 1;
      if (session_thr[op.session].notional_enable && !gcra_pass(
              session_tat[op.session][1], op.now, sc[1], session_thr[op.session].notional_tolerance
          ))
        rate[RATE_SESSION_NOTIONAL] = 1;
      if (account_thr[account].notional_enable && !gcra_pass(
              account_tat[account][1], op.now, ac[1], account_thr[account].notional_tolerance
          ))
        rate[RATE_ACCOUNT_NOTIONAL] = 1;
    endfunction

    function void throttle_update(op_t op, int unsigned account, wide_t c);
      longint unsigned sc[2], ac[2];
      if (!THROTTLE_EN) return;
      throttle_costs(session_thr[op.session], c, sc);
      throttle_costs(account_thr[account], c, ac);
      if (session_thr[op.session].message_enable)
        session_tat[op.session][0] = gcra_next(session_tat[op.session][0], op.now, sc[0]);
      if (session_thr[op.session].notional_enable)
        session_tat[op.session][1] = gcra_next(session_tat[op.session][1], op.now, sc[1]);
      if (account_thr[account].message_enable)
        account_tat[account][0] = gcra_next(account_tat[account][0], op.now, ac[0]);
      if (account_thr[account].notional_enable)
        account_tat[account][1] = gcra_next(account_tat[account][1], op.now, ac[1]);
    endfunction

    // -------------------------------------------------------------------------
    // Bitmap gating
    // -------------------------------------------------------------------------
    static function check_map_t gate(op_kind_e kind, check_map_t raw);
      check_map_t allowed;
      case (kind)
        OP_NEW: allowed = '1;
        OP_REPLACE:
        allowed = ~((32'h1 << CHK_DUPLICATE_ID) | (32'h1 << CHK_BOOK_FULL) |
                                (32'h1 << CHK_PAIR_FULL));
        OP_CANCEL: allowed = 32'h0000_000F | (32'h1 << CHK_UNKNOWN_ID) | (32'h1 << CHK_MISMATCH);
        OP_MALFORMED: allowed = 32'h1;
        default: allowed = '0;
      endcase
      raw &= allowed;
      if (!PAIR_LIMIT_EN) begin
        raw[CHK_PAIR_FULL]   = 0;
        raw[CHK_LONG_LIMIT]  = 0;
        raw[CHK_SHORT_LIMIT] = 0;
      end
      if (!THROTTLE_EN) begin
        raw[CHK_RATE] = 0;
      end
      if (!STP_EN) raw[CHK_SELF_TRADE] = 0;
      if (raw[CHK_MALFORMED]) return 32'h1;
      if ((raw & 32'h3E) != 0) return raw & 32'h3E;
      return raw;
    endfunction

    // -------------------------------------------------------------------------
    // Order ops
    // -------------------------------------------------------------------------
    function void order_op(cg_item item, inout expect_t e);
      op_t                    op;
      bit              [63:0] id;
      check_map_t             raw;
      bit                     found;
      bit                     check;
      order_t                 o;
      wide_t                  c;
      longint unsigned        growth;
      position_t position, buys, sells;
      rate_map_t rate;
      bit need_pair;
      bit [79:0] pair_key;
      int unsigned firm, trader;
      bit level_known;
      hier_map_t credit_levels, kill_levels;

      op        = item.op;
      id        = order_id(op);
      raw       = item.static_fail & ~COMMIT_MASK;
      found     = orders.exists(id);
      check     = 0;
      need_pair = 0;
      c         = 0;
      growth    = 0;
      rate      = '0;
      pair_key  = pair_id(op.account, op.sym_key);
      if (found) o = orders[id];

      // A new order takes its account's firm and its own trader, a replace or
      // cancel those kept with its order
      firm        = 0;
      trader      = 0;
      level_known = 0;
      if (op.kind == OP_NEW) begin
        firm        = account_firm[op.account];
        trader      = op.trader;
        level_known = 1;
      end else if (op.kind inside {OP_REPLACE, OP_CANCEL} && found) begin
        firm        = o.firm;
        trader      = o.trader;
        level_known = 1;
      end

      if (level_known) touch_levels(firm, trader);

      // Kill at every level, for a new order or replace
      kill_levels = '0;
      kill_levels[HIER_ACCOUNT] = item.static_fail[CHK_KILL_ACCOUNT];
      if (op.kind inside {OP_NEW, OP_REPLACE} && level_known) begin
        kill_levels[HIER_FIRM]   = firm_kill[firm];
        kill_levels[HIER_TRADER] = trader_kill[trader];
      end
      raw[CHK_KILL_ACCOUNT] = kill_levels != '0;
      credit_levels = '0;

      case (op.kind)
        OP_NEW: begin
          check     = 1;
          need_pair = 1;
          c         = wide_t'(op.price) * wide_t'(op.qty);
          growth    = op.qty;
          if (found) raw[CHK_DUPLICATE_ID] = 1;
        end
        OP_REPLACE, OP_CANCEL: begin
          // MISMATCH does not skip PENDING, only UNKNOWN_ID skips both
          if (!found) raw[CHK_UNKNOWN_ID] = 1;
          else begin
            raw[CHK_MISMATCH] = o.account != op.account || o.session != op.session ||
                o.sym_key != op.sym_key || o.side != op.side;
            raw[CHK_PENDING] = op.kind == OP_REPLACE && (o.replace_pending || o.cancel_pending);
          end
          if (found && !raw[CHK_MISMATCH] && !raw[CHK_PENDING] && op.kind == OP_REPLACE) begin
            longint unsigned open_old, open_new;
            wide_t n_old, n_new;
            check    = 1;
            open_old = open_of(o.current_total, o.filled);
            open_new = open_of(op.qty, o.filled);
            n_old    = wide_t'(o.current_price) * wide_t'(open_old);
            n_new    = wide_t'(op.price) * wide_t'(open_new);
            c        = (n_new > n_old) ? n_new - n_old : 0;
            growth   = (open_new > open_old) ? open_new - open_old : 0;
          end
        end
        default: ;
      endcase

      // Exposure and throttle checks
      pair_values(op.account, op.sym_key, position, buys, sells);
      if (check) begin
        if (c > 0) begin
          credit_levels[HIER_ACCOUNT] = reserved[op.account] + c > credit_limit[op.account];
          credit_levels[HIER_FIRM]    = firm_reserved[firm] + c > firm_limit[firm];
          credit_levels[HIER_TRADER]  = trader_reserved[trader] + c > trader_limit[trader];
        end
        raw[CHK_CREDIT] = credit_levels != '0;
        if (op.side == SIDE_E_BUY) begin
          if (growth > 0 && position + buys + position_t'(growth) > position_t'(long_limit[op.account]))
            raw[CHK_LONG_LIMIT] = 1;
        end else begin
          if (growth > 0 && sells - position + position_t'(growth) > position_t'(short_limit[op.account]))
            raw[CHK_SHORT_LIMIT] = 1;
        end
        throttle_check(op, op.account, c, rate);
        raw[CHK_RATE] = rate != 0;
        e.stp_enable = STP_EN && stp_enable[op.account];
        e.self_trade = STP_EN && stp_enable[op.account] &&
            crosses(pair_key, op.side != SIDE_E_BUY, op.price);
        raw[CHK_SELF_TRADE] = e.self_trade;
      end
      e.check = check;
      e.add   = op.kind inside {OP_NEW, OP_REPLACE};
      e.sell  = op.side != SIDE_E_BUY;
      if (PAIR_LIMIT_EN && need_pair && !pair_exists(
              op.account, op.sym_key
          ) && !has_room(
              op.account, op.sym_key
          ))
        raw[CHK_PAIR_FULL] = 1;

      e.fail       = gate(op.kind, (op.kind == OP_MALFORMED) ? 32'h1 : raw);
      e.approve    = (op.kind != OP_MALFORMED) && e.fail == 0;
      e.rate       = e.fail[CHK_RATE] ? rate : '0;
      e.short_fail = e.fail[CHK_SHORT_SALE] ? item.short_fail : '0;
      e.credit_fail = e.fail[CHK_CREDIT] ? credit_levels : '0;
      e.kill_fail = e.fail[CHK_KILL_ACCOUNT] ? kill_levels : '0;
      e.level_known = level_known;
      if (level_known && (e.fail & (FIELD_MASK | 32'h1)) == 0) begin
        e.firm   = firm;
        e.trader = trader;
      end
      if (e.fail[CHK_PAIR_FULL]) pair_full_count++;

      // Commit
      if (e.approve) begin
        case (op.kind)
          OP_NEW: begin
            o = '{
                account: op.account,
                firm: firm,
                trader: trader,
                session: op.session,
                sym_key: op.sym_key,
                side: op.side,
                current_price: op.price,
                current_total: op.qty,
                filled: 0,
                replace_pending: 0,
                pending_price: 0,
                pending_total: 0,
                cancel_pending: 0,
                current_level: 0,
                pending_level: 0
            };
          end
          OP_REPLACE: begin
            o.replace_pending = 1;
            o.pending_price   = op.price;
            o.pending_total   = op.qty;
          end
          OP_CANCEL: begin
            o.cancel_pending = 1;
            orders[id]       = o;
          end
          default: ;
        endcase
        if (check) begin
          reserved[op.account] += c;
          firm_reserved[firm] += c;
          trader_reserved[trader] += c;
          throttle_update(op, op.account, c);
          if (PAIR_LIMIT_EN) begin
            if (!pairs.exists(pair_key)) allocate(op.account, op.sym_key);
            if (op.side == SIDE_E_BUY) pairs[pair_key].open_buys += position_t'(growth);
            else pairs[pair_key].open_sells += position_t'(growth);
          end
        end

        // The new version takes its level after the pair exists
        if (op.kind inside {OP_NEW, OP_REPLACE}) begin
          e.add_level = level_add(pair_key, op.side != SIDE_E_BUY, op.price);
          if (op.kind == OP_NEW) o.current_level = e.add_level;
          else o.pending_level = e.add_level;
          orders[id] = o;
        end
      end
      if (op.kind != OP_MALFORMED) touch(op.account, op.sym_key);
    endfunction

    // -------------------------------------------------------------------------
    // Execution reports
    // -------------------------------------------------------------------------
    function void report_op(cg_item item, inout expect_t e);
      op_t           op;
      bit     [63:0] id;
      order_t        o;
      order_t        previous;
      wide_t r_before, r_after;
      longint unsigned q_before, q_after;
      bit remove;
      position_t position_delta;

      op             = item.op;
      id             = order_id(op);
      e.approve      = 1;
      e.fail         = 0;
      e.outcome      = RPT_OUT_APPLIED;
      e.released     = 0;
      remove         = 0;
      position_delta = 0;
      if (op.fail[CHK_MALFORMED]) begin
        e.outcome = RPT_OUT_MALFORMED;
        return;
      end
      if (!orders.exists(id)) begin
        e.outcome = RPT_OUT_UNMATCHED;
        return;
      end
      o      = orders[id];
      previous = o;
      touch(o.account, o.sym_key);
      touch_levels(o.firm, o.trader);
      reserve_of(o, r_before, q_before);
      case (op.rpt)
        RPT_ACK_NEW:                        ;
        RPT_FILL: begin
          position_delta = (o.side == SIDE_E_BUY) ? position_t'(op.qty) : -position_t'(op.qty);
          if (op.qty > q_before) begin
            e.outcome = RPT_OUT_OVERFILL;
            remove    = 1;
          end else begin
            o.filled += op.qty;
            if (open_of(o.current_total, o.filled) == 0) remove = 1;
          end
        end
        RPT_ACK_REPLACE, RPT_REJECT_REPLACE: begin
          if (!o.replace_pending) begin
            e.outcome = RPT_OUT_UNMATCHED;
            return;
          end
          if (op.rpt == RPT_ACK_REPLACE) begin
            o.current_price    = o.pending_price;
            o.current_total    = o.pending_total;
            o.current_level    = o.pending_level;
            e.remove_current   = 1;
          end else begin
            e.remove_pending   = 1;
          end
          o.replace_pending = 0;
          o.pending_price   = 0;
          o.pending_total   = 0;
          if (open_of(o.current_total, o.filled) == 0) remove = 1;
        end
        RPT_REJECT_NEW, RPT_CANCEL_CONFIRM: remove = 1;
        RPT_REJECT_CANCEL: begin
          if (!o.cancel_pending) begin
            e.outcome = RPT_OUT_UNMATCHED;
            return;
          end
          o.cancel_pending = 0;
        end
        default:                            ;
      endcase
      if (remove) begin
        e.remove_current = 1;
        e.remove_pending = previous.replace_pending;
        r_after = 0;
        q_after = 0;
        orders.delete(id);
      end else begin
        reserve_of(o, r_after, q_after);
        orders[id] = o;
      end
      e.released = r_before - r_after;
      reserved[o.account] -= e.released;
      firm_reserved[o.firm] -= e.released;
      trader_reserved[o.trader] -= e.released;
      e.current_level = previous.current_level;
      e.pending_level = previous.pending_level;
      if (PAIR_LIMIT_EN) begin
        bit [79:0] pair_key;
        bit        sell;
        pair_key = pair_id(o.account, o.sym_key);
        sell     = o.side != SIDE_E_BUY;
        if (e.remove_current) level_remove(pair_key, sell, previous.current_level);
        if (e.remove_pending) level_remove(pair_key, sell, previous.pending_level);
        if (pairs.exists(pair_key)) begin
          pairs[pair_key].position += position_delta;
          if (o.side == SIDE_E_BUY) pairs[pair_key].open_buys -= position_t'(q_before - q_after);
          else pairs[pair_key].open_sells -= position_t'(q_before - q_after);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Control ops
    // -------------------------------------------------------------------------
    function void control_op(cg_item item, inout expect_t e);
      op_t        op;
      bit  [63:0] id;
      position_t position, buys, sells;

      op         = item.op;
      e.approve  = 1;
      e.fail     = 0;
      e.ctl_ok   = 0;
      e.ctl_data = '0;
      case (op.ctl)
        CTL_READ_ACCOUNT: begin
          e.ctl_ok = 1;
          {e.ctl_data[1], e.ctl_data[0]} = reserved[op.account];
        end
        CTL_READ_PAIR: begin
          if (PAIR_LIMIT_EN && pair_exists(op.account, op.sym_key)) begin
            pair_values(op.account, op.sym_key, position, buys, sells);
            e.ctl_ok      = 1;
            e.ctl_data[0] = 64'(position);
            e.ctl_data[1] = 64'(buys);
            e.ctl_data[2] = 64'(sells);
          end
        end
        CTL_LOAD_POSITION: begin
          if (PAIR_LIMIT_EN) begin
            bit [79:0] pair_key;
            pair_key = pair_id(op.account, op.sym_key);
            if (!pairs.exists(pair_key) && has_room(op.account, op.sym_key))
              allocate(op.account, op.sym_key);
            if (pairs.exists(pair_key)) begin
              e.ctl_ok = 1;
              pairs[pair_key].position = position_t'(op.position);
            end
          end
        end
        CTL_READ_ORDER: begin
          id = order_id(op);
          if (orders.exists(id)) begin
            order_t o;
            o             = orders[id];
            e.ctl_ok      = 1;
            e.ctl_data[0] = o.current_price;
            e.ctl_data[1] = {32'(o.filled), 32'(o.current_total)};
            e.ctl_data[2] = o.pending_price;
            e.ctl_data[3] = {30'd0, o.cancel_pending, o.replace_pending, 32'(o.pending_total)};
          end
        end
        CTL_READ_THROTTLE: begin
          e.ctl_ok = 1;
          if (THROTTLE_EN) begin
            e.ctl_data[0] = account_tat[op.account][0];
            e.ctl_data[1] = account_tat[op.account][1];
          end
        end
        CTL_READ_TRADER: begin
          e.ctl_ok = 1;
          {e.ctl_data[1], e.ctl_data[0]} = trader_reserved[op.trader];
        end
        CTL_READ_FIRM: begin
          e.ctl_ok = 1;
          {e.ctl_data[1], e.ctl_data[0]} = firm_reserved[op.firm];
        end
        default: ;
      endcase
      if (op.ctl inside {CTL_READ_ACCOUNT, CTL_READ_PAIR, CTL_LOAD_POSITION, CTL_READ_THROTTLE})
        touch(op.account, op.sym_key);
    endfunction

    // -------------------------------------------------------------------------
    // Pair key that an op carries into the window
    // -------------------------------------------------------------------------
    function bit pair_key_of(op_t op, output int unsigned account, output bit [63:0] sym_key);
      bit [63:0] id;
      account = op.account;
      sym_key = op.sym_key;
      case (op.kind)
        OP_NEW, OP_REPLACE, OP_CANCEL: return 1;
        OP_REPORT: begin
          id = order_id(op);
          if (!orders.exists(id)) return 0;
          account = orders[id].account;
          sym_key = orders[id].sym_key;
          return 1;
        end
        OP_CONTROL:
        return op.ctl inside {CTL_READ_ACCOUNT, CTL_READ_PAIR, CTL_LOAD_POSITION, CTL_READ_THROTTLE};
        default: return 0;
      endcase
    endfunction

    // Pair key that the last processed op wrote back
    bit                 touched;
    int unsigned        touched_account;
    bit          [63:0] touched_key;

    function void touch(int unsigned account, bit [63:0] sym_key);
      touched         = 1;
      touched_account = account;
      touched_key     = sym_key;
    endfunction

    // Firm and trader that the last processed op checked or changed
    bit          levels_touched;
    int unsigned touched_firm;
    int unsigned touched_trader;

    function void touch_levels(int unsigned firm, int unsigned trader);
      levels_touched = 1;
      touched_firm   = firm;
      touched_trader = trader;
    endfunction

    // -------------------------------------------------------------------------
    // Generated cancels
    // -------------------------------------------------------------------------
    // Kill kinds that hold for an order with the enables of the moment
    function kill_kind_map_t scope_of(order_t o);
      kill_kind_map_t killed;
      killed                    = '0;
      killed[KILL_KIND_GLOBAL]  = kill_global;
      killed[KILL_KIND_SESSION] = kill_session[o.session];
      killed[KILL_KIND_ACCOUNT] = account_kill[o.account];
      killed[KILL_KIND_FIRM]    = firm_kill[o.firm];
      killed[KILL_KIND_TRADER]  = trader_kill[o.trader];
      return killed & cancel_enable;
    endfunction

    // Only liveness, cancel-pending, scope and room decide, in that order
    function void generated_op(cg_item item, inout expect_t e);
      bit     [63:0] id;
      order_t        o;
      id            = order_id(item.op);
      e.fail        = '0;
      e.gen_outcome = GEN_NOT_LIVE;
      if (!orders.exists(id)) return;
      o              = orders[id];
      e.level_known  = 1;
      e.firm         = o.firm;
      e.trader       = o.trader;
      e.session      = o.session;
      e.account      = o.account;
      e.sym_key      = o.sym_key;
      e.side         = o.side;
      e.cancel_scope = scope_of(o);
      touch(o.account, o.sym_key);
      touch_levels(o.firm, o.trader);
      if (o.cancel_pending) e.gen_outcome = GEN_CANCEL_PENDING;
      else if (e.cancel_scope == '0) e.gen_outcome = GEN_OUT_OF_SCOPE;
      else if (credits[o.session] == 0) e.gen_outcome = GEN_NO_ROOM;
      else e.gen_outcome = GEN_SENT;
      if (e.gen_outcome == GEN_SENT) begin
        e.approve = 1;
        credits[o.session]--;
        o.cancel_pending = 1;
        orders[id] = o;
      end
    endfunction

    function void process(cg_item item, output expect_t e);
      e.approve        = 0;
      e.fail           = 0;
      e.rate           = 0;
      e.short_fail     = 0;
      e.outcome        = RPT_OUT_APPLIED;
      e.released       = 0;
      e.ctl_ok         = 0;
      e.ctl_data       = '0;
      e.check          = 0;
      e.stp_enable     = 0;
      e.self_trade     = 0;
      e.add            = 0;
      e.sell           = 0;
      e.add_level      = -1;
      e.remove_current = 0;
      e.remove_pending = 0;
      e.current_level  = 0;
      e.pending_level  = 0;
      e.credit_fail    = '0;
      e.kill_fail      = '0;
      e.firm           = 0;
      e.trader         = 0;
      e.level_known    = 0;
      e.gen_outcome    = GEN_SENT;
      e.cancel_scope   = '0;
      e.session        = 0;
      e.account        = 0;
      e.sym_key        = '0;
      e.side           = SIDE_E_BUY;
      touched = 0;
      levels_touched = 0;
      if (item.op.kind == OP_CANCEL && item.op.generated) begin
        generated_op(item, e);
        return;
      end
      case (item.op.kind)
        OP_REPORT:  report_op(item, e);
        OP_CONTROL: control_op(item, e);
        // A probe decides nothing and changes nothing
        OP_PROBE:   ;
        default:    order_op(item, e);
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Invariants inside the model
    // -------------------------------------------------------------------------
    function int check_invariants(int unsigned account);
      wide_t sum;
      int errors;
      position_t buys[bit [79:0]];
      position_t sells[bit [79:0]];
      int unsigned versions[bit [83:0]];
      errors = 0;
      sum = 0;
      foreach (orders[id]) begin
        wide_t r;
        longint unsigned q;
        bit [79:0] pair_key;
        reserve_of(orders[id], r, q);
        pair_key = pair_id(orders[id].account, orders[id].sym_key);
        if (orders[id].account == account) sum += r;
        if (orders[id].side == SIDE_E_BUY)
          buys[pair_key] = (buys.exists(pair_key) ? buys[pair_key] : 0) + q;
        else sells[pair_key] = (sells.exists(pair_key) ? sells[pair_key] : 0) + q;
        if (STP_EN) begin
          errors += tally(versions, pair_key, orders[id].side != SIDE_E_BUY,
                          orders[id].current_level, orders[id].current_price);
          if (orders[id].replace_pending)
            errors += tally(versions, pair_key, orders[id].side != SIDE_E_BUY,
                            orders[id].pending_level, orders[id].pending_price);
        end
      end
      if (sum != reserved[account]) begin
        $error("model: account %0d reserved %0h, sum over live orders %0h", account,
               reserved[account], sum);
        errors++;
      end
      if (PAIR_LIMIT_EN) begin
        foreach (pairs[pair_key]) begin
          if (pairs[pair_key].open_buys != (buys.exists(
                  pair_key
              ) ? buys[pair_key] : 0) || pairs[pair_key].open_sells != (sells.exists(
                  pair_key
              ) ? sells[pair_key] : 0)) begin
            $error("model: pair %h open %0d/%0d, live orders %0d/%0d", pair_key,
                   pairs[pair_key].open_buys, pairs[pair_key].open_sells, buys.exists(pair_key
                   ) ? buys[pair_key] : 0, sells.exists(pair_key) ? sells[pair_key] : 0);
            errors++;
          end
          if (STP_EN) errors += level_errors(pair_key, versions);
        end
      end
      return errors;
    endfunction

    // Reserved notional of one firm and one trader against their live orders
    function int check_levels(int unsigned firm, int unsigned trader);
      wide_t firm_sum, trader_sum;
      int errors;
      errors     = 0;
      firm_sum   = 0;
      trader_sum = 0;
      foreach (orders[id]) begin
        wide_t r;
        longint unsigned q;
        reserve_of(orders[id], r, q);
        if (orders[id].firm == firm) firm_sum += r;
        if (orders[id].trader == trader) trader_sum += r;
      end
      if (firm_sum != firm_reserved[firm]) begin
        $error("model: firm %0d reserved %0h, sum over live orders %0h", firm, firm_reserved[firm],
               firm_sum);
        errors++;
      end
      if (trader_sum != trader_reserved[trader]) begin
        $error("model: trader %0d reserved %0h, sum over live orders %0h", trader,
               trader_reserved[trader], trader_sum);
        errors++;
      end
      return errors;
    endfunction

    function int level_errors(bit [79:0] pair_key, ref int unsigned versions[bit [83:0]]);
      int errors;
      errors = 0;
      for (int side = 0; side < 2; side++) begin
        for (int l = 0; l < LEVELS; l++) begin
          bit [83:0] slot;
          int unsigned live;
          slot = {pair_key, 1'(side), 3'(l)};
          live = versions.exists(slot) ? versions[slot] : 0;
          if (pairs[pair_key].levels[side].count[l] != live) begin
            $error("model: pair %h side %0d level %0d counts %0d, live versions %0d", pair_key,
                   side, l, pairs[pair_key].levels[side].count[l], live);
            errors++;
          end
        end
      end
      return errors;
    endfunction

    // One live version counted against its level, whose price must be at
    // least as aggressive as the version's own
    function int tally(ref int unsigned versions[bit [83:0]], input bit [79:0] pair_key,
                       input bit sell, input int level, input longint price);
      bit [83:0] slot;
      longint level_price;
      slot = {pair_key, sell, 3'(level)};
      versions[slot] = (versions.exists(slot) ? versions[slot] : 0) + 1;
      if (!pairs.exists(pair_key) || level < 0 || level >= LEVELS) begin
        $error("model: version at level %0d of pair %h has no level", level, pair_key);
        return 1;
      end
      level_price = pairs[pair_key].levels[sell].price[level];
      if (sell ? (level_price > price) : (level_price < price)) begin
        $error("model: pair %h side %0d level %0d price %0d is less aggressive than %0d",
               pair_key, sell, level, level_price, price);
        return 1;
      end
      return 0;
    endfunction

  endclass

endpackage
