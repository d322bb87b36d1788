// =============================================================================
// pbr_tb_model.svh : transaction-level reference model of the gate
// =============================================================================

typedef logic [127:0] wide_t;
typedef logic signed [127:0] signed_wide_t;

// Report and generated cancel counters that depend on where reports were
// placed
typedef struct packed {
  longint applied;
  longint unmatched;
  longint overfill;
  longint generated;
} report_counts_t;

// Model-only keys of state that no COMMIT writes
localparam int unsigned TABLE_ACCOUNT_KILL = 'hA;
localparam int unsigned TABLE_GLOBAL_KILL = 'h10;
localparam int unsigned TABLE_SESSION_KILL = 'h11;
localparam int unsigned TABLE_KILL_PIN = 'h12;
localparam int unsigned TABLE_REFERENCE = 'h13;
localparam int unsigned TABLE_QUOTE = 'h14;
localparam int unsigned TABLE_FIRM_KILL = 'h15;
localparam int unsigned TABLE_TRADER_KILL = 'h16;
localparam int unsigned TABLE_CANCEL_ON_KILL = 'h17;

// A generated cancel issued this many cycles or more from a kill or enable
// change sees the side of it where it was issued
localparam longint SCOPE_SKEW = 4;

// Last cycle of effect of a write not yet answered
localparam longint WRITE_UNANSWERED = 64'h7FFF_FFFF_FFFF_0000;

// Stored quote: [0] seen, [1] restricted, [2] bid valid, bid and bid time
localparam int unsigned QUOTE_SEEN = 0;
localparam int unsigned QUOTE_RESTRICTED = 1;
localparam int unsigned QUOTE_BID_VALID = 2;
localparam int unsigned QUOTE_BID_LSB = 64;
localparam int unsigned QUOTE_TIME_LSB = 128;

localparam logic [7:0] AUDIT_SCOPE_GLOBAL = 8'd0;
localparam logic [7:0] AUDIT_SCOPE_SESSION = 8'd1;
localparam logic [7:0] AUDIT_SCOPE_ACCOUNT = 8'd2;
localparam logic [7:0] AUDIT_SCOPE_PIN = 8'd3;
localparam logic [7:0] AUDIT_SCOPE_FIRM = 8'd4;
localparam logic [7:0] AUDIT_SCOPE_TRADER = 8'd5;

function automatic wide_t max_value(int unsigned width);
  return (width >= 128) ? '1 : ((wide_t'(1) << width) - 1);
endfunction

function automatic wide_t saturate(wide_t value, int unsigned width);
  return (value > max_value(width)) ? max_value(width) : value;
endfunction

// -----------------------------------------------------------------------------
// One write that orders may or may not see yet
// -----------------------------------------------------------------------------
class pbr_tb_change;
  int unsigned         table_id;
  int unsigned         index;
  logic        [511:0] data;

  // Audit record that names the first op to see it
  bit                  expect_audit;
  logic        [  7:0] audit_kind;
  logic        [  7:0] audit_sub_kind;
  longint              seq_first       = -1;
  logic        [ 63:0] audit_value;
  bit                  check_words;
  logic        [255:0] audit_words;

  // Not seen by ops before this sequence number
  longint              seq_not_before  = -1;

  // May be seen or not at any distance, as a quote that raced an insert's clear
  bit                  optional;

  longint              issue_cycle;
  longint              response_cycle  = -1;

  // Cycles between which the write takes effect, and whether the model has
  // applied it for good
  longint              effect_first;
  longint              effect_last;
  bit                  applied;

  // Value replaced while trying it out
  bit                  had_old;
  logic        [511:0] old_data;

  // Order in which changes were made, from 0 after each reset
  longint unsigned     serial;

  function string describe();
    return $sformatf(
        "table %0h index %0d response cycle %0d seq_first %0d",
        table_id,
        index,
        response_cycle,
        seq_first
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// Self-trade price levels of one pair
// -----------------------------------------------------------------------------
localparam int unsigned LEVEL_SIDE_BUY = 0;
localparam int unsigned LEVEL_SIDE_SELL = 1;

class pbr_tb_levels;

  // Level l of side s is entry s * depth + l. The depth is held in a
  // variable, because lint flags the loops as constant in a build without
  // levels.
  int unsigned depth;
  longint      price         [];
  longint      count         [];
  bit          merged        [];

  // Live versions by side and price, kept beside the levels to judge them
  longint      versions[logic    [64:0]];

  function new();
    depth  = STP_LEVELS;
    price  = new[2 * depth];
    count  = new[2 * depth];
    merged = new[2 * depth];
    foreach (price[i]) begin
      price[i]  = 0;
      count[i]  = 0;
      merged[i] = 0;
    end
  endfunction

  static function int unsigned side_of(logic [7:0] side);
    return (side == SIDE_BUY) ? LEVEL_SIDE_BUY : LEVEL_SIDE_SELL;
  endfunction

  function longint level_price(int unsigned side, int unsigned level);
    return price[side*depth+level];
  endfunction

  function longint level_count(int unsigned side, int unsigned level);
    return count[side*depth+level];
  endfunction

  function int unsigned levels_in_use(int unsigned side);
    int unsigned used = 0;
    for (int l = 0; l < depth; l++) if (level_count(side, l) != 0) used++;
    return used;
  endfunction

  function int unsigned distinct_prices(int unsigned side);
    int unsigned prices = 0;
    foreach (versions[v]) if (v[64] == side[0]) prices++;
    return prices;
  endfunction

  // A level that took a version of another price may stand above its own
  function bit merged_in_use(int unsigned side);
    for (int l = 0; l < depth; l++) if (count[side*depth+l] != 0 && merged[side*depth+l]) return 1;
    return 0;
  endfunction

  function bit empty();
    foreach (count[i]) if (count[i] != 0) return 0;
    return 1;
  endfunction

  // Adds one version and returns the index of the level that counts it
  function int unsigned add(int unsigned side, longint value, output level_add_e how);
    int unsigned base = side * depth;
    logic [64:0] name = {side[0], value};
    int chosen = -1;
    versions[name] = versions.exists(name) ? versions[name] + 1 : 1;

    // Level of the same price
    for (int l = 0; l < depth; l++)
    if (chosen < 0 && count[base+l] != 0 && price[base+l] == value) chosen = l;
    if (chosen >= 0) begin
      count[base+chosen]++;
      how = LEVEL_ADD_EXACT;
      return chosen;
    end

    // Lowest free level
    for (int l = 0; l < depth; l++) if (chosen < 0 && count[base+l] == 0) chosen = l;
    if (chosen >= 0) begin
      price[base+chosen] = value;
      count[base+chosen] = 1;
      how = LEVEL_ADD_FREE;
      return chosen;
    end

    // Every level in use: join the nearest more aggressive level
    for (int l = 0; l < depth; l++) begin
      longint level = price[base+l];
      if (side == LEVEL_SIDE_BUY) begin
        if (level >= value && (chosen < 0 || level < price[base+chosen])) chosen = l;
      end else begin
        if (level <= value && (chosen < 0 || level > price[base+chosen])) chosen = l;
      end
    end
    if (chosen >= 0) begin
      count[base+chosen]++;
      merged[base+chosen] = 1;
      how = LEVEL_ADD_JOIN;
      return chosen;
    end

    // None: the most aggressive level takes the price
    chosen = 0;
    for (int l = 1; l < depth; l++) begin
      longint level = price[base+l];
      if (side == LEVEL_SIDE_BUY ? level > price[base+chosen] : level < price[base+chosen])
        chosen = l;
    end
    price[base+chosen] = value;
    count[base+chosen]++;
    merged[base+chosen] = 1;
    how = LEVEL_ADD_RAISE;
    return chosen;
  endfunction

  // Removes one version by its level index, and returns 0 when the level
  // held no version
  function bit remove(int unsigned side, int unsigned level, longint value);
    int unsigned slot = side * depth + level;
    logic [64:0] name = {side[0], value};
    if (versions.exists(name)) begin
      versions[name]--;
      if (versions[name] == 0) versions.delete(name);
    end
    if (level >= depth || count[slot] == 0) return 0;
    count[slot]--;
    if (count[slot] == 0) merged[slot] = 0;
    return 1;
  endfunction

  // Crossing test of an order at value against the other side's levels
  function bit level_cross(logic [7:0] side, longint value);
    int unsigned base = (side_of(side) == LEVEL_SIDE_BUY) ? depth : 0;
    for (int l = 0; l < depth; l++)
    if (count[base+l] != 0 && (side == SIDE_BUY ? price[base+l] <= value : price[base+l] >= value))
      return 1;
    return 0;
  endfunction

  // The same test against the live versions themselves
  function bit exact_cross(logic [7:0] side, longint value);
    bit other = side_of(side) == LEVEL_SIDE_BUY;
    foreach (versions[v]) begin
      longint version_price = longint'(v[63:0]);
      if (v[64] == other && (side == SIDE_BUY ? version_price <= value : version_price >= value))
        return 1;
    end
    return 0;
  endfunction

  function string describe();
    string text = "";
    for (int s = 0; s < 2; s++) begin
      text = {text, (s == LEVEL_SIDE_BUY) ? "buy" : " sell"};
      for (int l = 0; l < depth; l++)
      text = {text, $sformatf(" %0d:%0d", level_price(s, l), level_count(s, l))};
    end
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Live order and pair records
// -----------------------------------------------------------------------------
class pbr_tb_order;
  int unsigned        port;
  int unsigned        session;
  int unsigned        account;
  int unsigned        firm;
  int unsigned        trader;
  logic        [ 7:0] side;
  logic        [63:0] key;
  logic        [31:0] client_order_id;
  longint             price;
  longint             total;
  longint             filled;
  bit                 replace_pending;
  longint             new_price;
  longint             new_total;
  bit                 cancel_pending;

  // Without audit: a generated cancel inferred from a decision, whose
  // message is still owed, and the last cycle the order was seen in a
  // killed scope
  bit                 generated_owed;
  longint             scope_cycle     = -1;
  int unsigned        current_level;
  int unsigned        pending_level;

  static function longint open_of(longint total, longint filled);
    return (total > filled) ? total - filled : 0;
  endfunction

  function longint current_open();
    return open_of(total, filled);
  endfunction

  function wide_t reserve();
    wide_t value = wide_t'(price) * wide_t'(current_open());
    wide_t pending;
    if (replace_pending) begin
      pending = wide_t'(new_price) * wide_t'(open_of(new_total, filled));
      if (pending > value) value = pending;
    end
    return value;
  endfunction

  function longint open_quantity();
    longint value = current_open();
    if (replace_pending && open_of(new_total, filled) > value) value = open_of(new_total, filled);
    return value;
  endfunction

  function pbr_tb_order duplicate();
    pbr_tb_order copy = new();
    copy.port            = port;
    copy.session         = session;
    copy.account         = account;
    copy.firm            = firm;
    copy.trader          = trader;
    copy.side            = side;
    copy.key             = key;
    copy.client_order_id = client_order_id;
    copy.generated_owed  = generated_owed;
    copy.scope_cycle     = scope_cycle;
    copy.restore(this);
    return copy;
  endfunction

  // Fields that a report can change
  function void restore(pbr_tb_order saved);
    price           = saved.price;
    total           = saved.total;
    filled          = saved.filled;
    replace_pending = saved.replace_pending;
    new_price       = saved.new_price;
    new_total       = saved.new_total;
    cancel_pending  = saved.cancel_pending;
    generated_owed  = saved.generated_owed;
    current_level   = saved.current_level;
    pending_level   = saved.pending_level;
  endfunction

  function bit same_state(pbr_tb_order other);
    return same_apart_from_levels(other) && current_level == other.current_level &&
        pending_level == other.pending_level;
  endfunction

  function bit same_apart_from_levels(pbr_tb_order other);
    return price == other.price && total == other.total && filled == other.filled &&
        replace_pending == other.replace_pending && new_price == other.new_price &&
        new_total == other.new_total && cancel_pending == other.cancel_pending &&
        generated_owed == other.generated_owed;
  endfunction
endclass

class pbr_tb_pair;
  longint       position;
  longint       open_buys;
  longint       open_sells;
  pbr_tb_levels levels;

  function new();
    if (STP_EN) levels = new();
  endfunction

  function pbr_tb_pair duplicate();
    pbr_tb_pair copy = new();
    copy.position   = position;
    copy.open_buys  = open_buys;
    copy.open_sells = open_sells;
    if (STP_EN) begin
      copy.levels.price    = levels.price;
      copy.levels.count    = levels.count;
      copy.levels.merged   = levels.merged;
      copy.levels.versions = levels.versions;
    end
    return copy;
  endfunction
endclass

// -----------------------------------------------------------------------------
// State that one report can change, kept to undo a trial of it
// -----------------------------------------------------------------------------
class pbr_tb_report_undo;
  longint                         order_id;
  pbr_tb_order                    order;
  pbr_tb_order                    saved;
  int unsigned                    levels[3];
  bit                             had_reserved[3];
  wide_t                          reserved[3];
  string                          pair_name;
  pbr_tb_pair                     pair;
  longint                         pair_values[3];
  longint                         level_price[];
  longint                         level_count[];
  bit                             level_merged[];
  longint                         level_versions[logic [64:0]];
  bit                             had_live;
  int unsigned                    live;
  longint unsigned                counters[4];
  longint unsigned                generated;
  int unsigned                    removed;
endclass

// -----------------------------------------------------------------------------
// Another state of a merged placement, as offsets from its model
// -----------------------------------------------------------------------------
// Alternatives are shared between copies of a model and never changed.
class pbr_tb_alternative;
  report_counts_t counts;
  longint         positions[string];

  function bit empty();
    return counts == '0 && positions.size() == 0;
  endfunction

  function bit same(pbr_tb_alternative other);
    if (counts != other.counts || positions.size() != other.positions.size()) return 0;
    foreach (positions[name])
    if (!other.positions.exists(name) || other.positions[name] != positions[name]) return 0;
    return 1;
  endfunction

  function longint position_of(string name);
    return positions.exists(name) ? positions[name] : 0;
  endfunction

  // Offsets of this and another added (sign 1) or the other's taken away
  // (sign -1)
  function pbr_tb_alternative combined(pbr_tb_alternative other, longint sign);
    pbr_tb_alternative result = new();
    result.counts.applied = counts.applied + sign * other.counts.applied;
    result.counts.unmatched = counts.unmatched + sign * other.counts.unmatched;
    result.counts.overfill = counts.overfill + sign * other.counts.overfill;
    result.counts.generated = counts.generated + sign * other.counts.generated;
    result.positions = positions;
    foreach (other.positions[name]) begin
      longint value = position_of(name) + sign * other.positions[name];
      if (value == 0) result.positions.delete(name);
      else result.positions[name] = value;
    end
    return result;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Result of evaluating one order op
// -----------------------------------------------------------------------------
// Pending changes that an op can see together
class pbr_tb_choice;
  pbr_tb_change changes[$];
endclass

class pbr_tb_evaluation;
  logic      [31:0] fail;
  logic      [31:0] free;
  bit               found;
  bit               impossible;
  wide_t            cost;
  longint           dq;
  wide_t            notional;
  rate_map_t        rate_fail;

  // Firm and trader the op was checked against, and the levels behind
  // CREDIT and KILL_ACCOUNT
  int unsigned      firm;
  int unsigned      trader;
  hier_map_t        credit_fail;
  hier_map_t        kill_fail;

  // Crossing test, when the account has STP enabled and it was evaluated
  bit               stp_tested;
  bit               stp_cross;

  // Short-sale test of a sell short, when it was evaluated
  bit               short_tested;
  short_map_t       short_fail;
  bit               short_restricted;
  bit               short_flag;
  bit               short_permitted;
  bit               short_usable;

  // Buckets named by the decision record, which is zero without RATE
  function rate_map_t audit_rate();
    return fail[CHK_RATE] ? rate_fail : '0;
  endfunction

  function short_map_t audit_short();
    return fail[CHK_SHORT_SALE] ? short_fail : '0;
  endfunction

  function hier_map_t audit_credit();
    return fail[CHK_CREDIT] ? credit_fail : '0;
  endfunction

  function hier_map_t audit_kill();
    return fail[CHK_KILL_ACCOUNT] ? kill_fail : '0;
  endfunction

  function bit approve();
    return fail == 0;
  endfunction

  // Bits that the model leaves free take the observed value. The short-sale
  // parts and the hierarchy fields are compared too when the audit record
  // gives them.
  function bit accept(logic [31:0] observed, pbr_tb_audit record = null);
    if (impossible) return 0;
    if (((fail ^ observed) & ~free) != 0) return 0;
    if (record != null) begin
      if (!free[CHK_SHORT_SALE] && audit_short() != record.short_fail()) return 0;
      if (audit_credit() != record.credit_fail() || audit_kill() != record.kill_fail()) return 0;
      if (32'(record.firm()) != firm || 32'(record.trader()) != trader) return 0;
    end
    fail = observed;
    return 1;
  endfunction

  function logic [4:0] reason();
    for (int b = 0; b < 32; b++) if (fail[b]) return 5'(b);
    return 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
class pbr_tb_model;

  // Order of writes broken by an op, for the scoreboard to report
  string                   violations                   [$];

  // Other times of day at which the op may have been issued
  logic            [ 63:0] other_issue_times            [$];

  // Configuration, raw shadow entries by table and index
  logic            [511:0] config_entries[longint];
  pbr_tb_change            pending                      [$];

  // Symbol directory
  int unsigned             symbol_index[logic                [63:0]];
  int unsigned             symbol_tick_class[logic           [63:0]];
  int unsigned             symbol_lot_class[logic            [63:0]];
  logic            [ 63:0] symbol_key_of[int unsigned];

  // Committed state
  pbr_tb_order             orders[longint];
  wide_t                   reserved[int unsigned];
  wide_t                   firm_reserved[int unsigned];
  wide_t                   trader_reserved[int unsigned];

  // Live orders by account and kept firm
  int unsigned             live_by_firm[int unsigned][int unsigned];
  pbr_tb_pair              pairs[string];

  // Pairs whose position load was refused, so their buckets are full
  bit                      pair_refused[string];
  logic            [ 63:0] tat[string];

  // Set once the environment has given firm 0 and trader 0 their default
  // limits after a reset
  bit                      levels_defaulted;

  // Counters
  longint unsigned         port_approvals[int unsigned];
  longint unsigned         port_rejects[int unsigned];
  longint unsigned         reason_rejects[int unsigned];
  longint unsigned         reports_applied;
  longint unsigned         reports_unmatched;
  longint unsigned         reports_overfill;
  longint unsigned         reports_malformed;
  longint unsigned         references_dropped;

  // Other states of a placement merged with others that differ only in
  // report and generated cancel counters and pair positions
  pbr_tb_alternative       alternatives                 [$];

  function new();
    reset();
  endfunction

  function void reset();
    config_entries.delete();
    pending.delete();
    violations.delete();
    symbol_index.delete();
    symbol_tick_class.delete();
    symbol_lot_class.delete();
    symbol_key_of.delete();
    orders.delete();
    reserved.delete();
    firm_reserved.delete();
    trader_reserved.delete();
    live_by_firm.delete();
    levels_defaulted = 0;
    pairs.delete();
    pair_refused.delete();
    tat.delete();
    for (int p = 0; p < N_PORTS; p++) begin
      port_approvals[p] = 0;
      port_rejects[p]   = 0;
    end
    for (int r = 0; r < 32; r++) reason_rejects[r] = 0;
    reports_applied = 0;
    reports_unmatched = 0;
    reports_overfill = 0;
    reports_malformed = 0;
    references_dropped = 0;
    changes_taken = 0;
    alternatives.delete();
    generated_cancels = 0;
    removed_orders.delete();
    removed_records.delete();
    cancelled_orders.delete();
    walk_removed.delete();
    scope_history.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration access
  // ---------------------------------------------------------------------------
  static function longint entry_key(int unsigned table_id, int unsigned index);
    return (longint'(table_id) << 40) | longint'(index);
  endfunction

  function logic [511:0] entry(int unsigned table_id, int unsigned index);
    longint key = entry_key(table_id, index);
    return config_entries.exists(key) ? config_entries[key] : '0;
  endfunction

  function logic [31:0] word(int unsigned table_id, int unsigned index, int unsigned w);
    logic [511:0] data = entry(table_id, index);
    return data[32*w+:32];
  endfunction

  function void write_entry(int unsigned table_id, int unsigned index, logic [511:0] data);
    config_entries[entry_key(table_id, index)] = data;
  endfunction

  // Bumped whenever a kill or CANCEL_ON_KILL change is applied for good
  longint unsigned scope_epoch;

  static function bit scope_table(int unsigned table_id);
    return table_id inside {TABLE_GLOBAL_KILL, TABLE_KILL_PIN, TABLE_SESSION_KILL,
                            TABLE_ACCOUNT_KILL, TABLE_FIRM_KILL, TABLE_TRADER_KILL,
                            TABLE_CANCEL_ON_KILL};
  endfunction

  // Another placement's model keeps the replaced value itself, because the
  // change's own copy serves the kill scope of the primary model
  function void apply_change(pbr_tb_change change);
    longint key = entry_key(change.table_id, change.index);
    if (shadow) begin
      shadow_had[change.serial] = config_entries.exists(key);
      if (shadow_had[change.serial]) shadow_old[change.serial] = config_entries[key];
    end else begin
      change.had_old = config_entries.exists(key);
      if (change.had_old) change.old_data = config_entries[key];
    end
    config_entries[key] = change.data;
  endfunction

  function void undo_change(pbr_tb_change change);
    longint key = entry_key(change.table_id, change.index);
    if (shadow) begin
      if (shadow_had[change.serial]) config_entries[key] = shadow_old[change.serial];
      else config_entries.delete(key);
    end else if (change.had_old) config_entries[key] = change.old_data;
    else config_entries.delete(key);
  endfunction

  function void add_change(pbr_tb_change change);
    scope_cache_cycle = -1;
    if (scope_table(change.table_id)) scope_epoch++;
    change.serial = change_count++;
    change_log.push_back(change);
    changes_taken = change_count;
    pending.push_back(change);
  endfunction

  // An invalidate discards every update of its index accepted before it
  function void discard_overtaken(pbr_tb_change change);
    pbr_tb_change keep[$];
    if (change.table_id != TABLE_REFERENCE || change.data[0]) return;
    foreach (pending[i]) begin
      if (pending[i].table_id == TABLE_REFERENCE && pending[i].data[0] &&
          pending[i].index == change.index && pending[i].issue_cycle < change.issue_cycle)
        continue;
      keep.push_back(pending[i]);
    end
    pending = keep;
  endfunction

  // Latest value written to an entry, answered or not
  function logic [511:0] latest(int unsigned table_id, int unsigned index);
    for (int i = pending.size() - 1; i >= 0; i--)
    if (pending[i].table_id == table_id && pending[i].index == index) return pending[i].data;
    return entry(table_id, index);
  endfunction

  // Writes seen at once, with no traffic in flight
  function void apply_now(int unsigned table_id, int unsigned index, logic [511:0] data);
    write_entry(table_id, index, data);
  endfunction

  // ---------------------------------------------------------------------------
  // Decoded limits
  // ---------------------------------------------------------------------------
  function wide_t max_quantity(int unsigned account);
    return saturate(wide_t'(word(TABLE_ACCOUNT_ORDER, account, 0)), QTY_W);
  endfunction

  function wide_t max_notional(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_ORDER, account);
    return saturate(wide_t'(data[32+:96]), NOTIONAL_W);
  endfunction

  function wide_t credit_limit(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_RISK, account);
    return saturate(wide_t'(data[0+:96]), NOTIONAL_W);
  endfunction

  function wide_t long_limit(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_RISK, account);
    return saturate(wide_t'(data[128+:64]), POS_W);
  endfunction

  function wide_t short_limit(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_RISK, account);
    return saturate(wide_t'(data[192+:64]), POS_W);
  endfunction

  function int unsigned firm_of(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_RISK, account);
    return 32'(data[32*ACCOUNT_FIRM_WORD+:16]);
  endfunction

  function wide_t trader_credit_limit(int unsigned trader);
    logic [511:0] data = entry(TABLE_TRADER_RISK, trader);
    return saturate(wide_t'(data[0+:96]), NOTIONAL_W);
  endfunction

  function wide_t firm_credit_limit(int unsigned firm);
    logic [511:0] data = entry(TABLE_FIRM_RISK, firm);
    return saturate(wide_t'(data[0+:96]), NOTIONAL_W);
  endfunction

  function bit stp_enable(int unsigned account);
    logic [511:0] data = entry(TABLE_ACCOUNT_RISK, account);
    return data[96];
  endfunction

  function wide_t tick_size(int unsigned tick_class);
    logic [511:0] data = entry(TABLE_TICK_CLASS, tick_class);
    return (data[63:0] == 0) ? 1 : wide_t'(data[63:0]);
  endfunction

  function wide_t lot_size(int unsigned lot_class);
    logic [511:0] data = entry(TABLE_LOT_CLASS, lot_class);
    return (data[31:0] == 0) ? 1 : wide_t'(data[31:0]);
  endfunction

  function bit global_kill();
    return word(TABLE_GLOBAL_KILL, 0, 0) [0] | word(TABLE_KILL_PIN, 0, 0) [0];
  endfunction

  function bit session_kill(int unsigned session);
    return word(TABLE_SESSION_KILL, 0, 0) [session];
  endfunction

  function bit account_kill(int unsigned account);
    return word(TABLE_ACCOUNT_KILL, account, 0) [0];
  endfunction

  function bit firm_kill(int unsigned firm);
    return word(TABLE_FIRM_KILL, firm, 0) [0];
  endfunction

  function bit trader_kill(int unsigned trader);
    return word(TABLE_TRADER_KILL, trader, 0) [0];
  endfunction

  // ---------------------------------------------------------------------------
  // Mass cancel scope
  // ---------------------------------------------------------------------------
  function logic [CANCEL_ENABLES-1:0] cancel_enables();
    logic [31:0] value = word(TABLE_CANCEL_ON_KILL, 0, 0);
    return value[CANCEL_ENABLES-1:0];
  endfunction

  // Kinds of kill, enabled for cancel, that hold a live order in a killed
  // scope. The firm and trader are those kept with the order.
  function logic [CANCEL_ENABLES-1:0] killed_kinds(pbr_tb_order order);
    logic [CANCEL_ENABLES-1:0] kinds = '0;
    logic [CANCEL_ENABLES-1:0] enables = cancel_enables();
    kinds[CANCEL_ENABLE_GLOBAL]  = enables[CANCEL_ENABLE_GLOBAL] && global_kill();
    kinds[CANCEL_ENABLE_SESSION] = enables[CANCEL_ENABLE_SESSION] && session_kill(order.session);
    kinds[CANCEL_ENABLE_ACCOUNT] = enables[CANCEL_ENABLE_ACCOUNT] && account_kill(order.account);
    kinds[CANCEL_ENABLE_FIRM]    = enables[CANCEL_ENABLE_FIRM] && firm_kill(order.firm);
    kinds[CANCEL_ENABLE_TRADER]  = enables[CANCEL_ENABLE_TRADER] && trader_kill(order.trader);
    return kinds;
  endfunction

  // Kill and enable writes applied for good, newest last, so that their
  // values can be looked up by cycle after they have been applied
  pbr_tb_change scope_history[$];

  function void scope_applied(pbr_tb_change change);
    if (!scope_table(change.table_id)) return;
    scope_epoch++;
    scope_cache_cycle = -1;
    scope_history.push_back(change);
    if (scope_history.size() > 256) void'(scope_history.pop_front());
  endfunction

  // Writes of one kill or enable entry in order: those applied and still
  // remembered, then those pending
  function void entry_changes(int unsigned table_id, int unsigned index,
                              ref pbr_tb_change changes[$]);
    changes.delete();
    foreach (scope_history[i])
    if (scope_history[i].table_id == table_id && scope_history[i].index == index)
      changes.push_back(scope_history[i]);
    foreach (pending[i])
    if (pending[i].table_id == table_id && pending[i].index == index) changes.push_back(pending[i]);
  endfunction

  // Earliest and latest value an op reading the entry in a cycle can see.
  // A write within SCOPE_SKEW cycles of its effect may be seen or not.
  // Lookups of one cycle are kept, because a walk judges every live order
  // against the same few entries
  longint      scope_cache_cycle = -1;
  logic [63:0] scope_cache[longint];

  function void entry_at(int unsigned table_id, int unsigned index, longint cycle,
                         output logic [31:0] earliest, output logic [31:0] latest);
    pbr_tb_change changes[$];
    logic [511:0] value;
    longint key = entry_key(table_id, index);
    if (cycle != scope_cache_cycle) begin
      scope_cache.delete();
      scope_cache_cycle = cycle;
    end
    if (scope_cache.exists(key)) begin
      {latest, earliest} = scope_cache[key];
      return;
    end
    entry_changes(table_id, index, changes);
    if (changes.size() > 0 && changes[0].applied)
      value = changes[0].had_old ? changes[0].old_data : '0;
    else value = entry(table_id, index);
    earliest = value[31:0];
    latest   = value[31:0];
    foreach (changes[i]) begin
      if (cycle >= changes[i].effect_last + SCOPE_SKEW) earliest = changes[i].data[31:0];
      if (cycle > changes[i].effect_first - SCOPE_SKEW) latest = changes[i].data[31:0];
    end
    scope_cache[key] = {latest, earliest};
  endfunction

  // Whether a kill or enable write is near enough to a cycle to read
  // either way then
  function bit scope_unsettled(longint cycle);
    foreach (pending[i])
    if (scope_table(pending[i].table_id) && pending[i].effect_last + SCOPE_SKEW > cycle) return 1;
    foreach (scope_history[i]) if (scope_history[i].effect_last + SCOPE_SKEW > cycle) return 1;
    return 0;
  endfunction

  // Kill kinds of an order that may be set (may) and that are set in every
  // reading (must) for an op reading the scope in a cycle
  function void scope_bits(pbr_tb_order order, longint cycle, output logic [CANCEL_ENABLES-1:0] may,
                           output logic [CANCEL_ENABLES-1:0] must);
    logic [31:0] enable_early, enable_late, early, late, pin_early, pin_late;
    logic [CANCEL_ENABLES-1:0] kill_may, kill_must;
    entry_at(TABLE_CANCEL_ON_KILL, 0, cycle, enable_early, enable_late);
    entry_at(TABLE_GLOBAL_KILL, 0, cycle, early, late);
    entry_at(TABLE_KILL_PIN, 0, cycle, pin_early, pin_late);
    kill_may[CANCEL_ENABLE_GLOBAL]  = early[0] | late[0] | pin_early[0] | pin_late[0];
    kill_must[CANCEL_ENABLE_GLOBAL] = (early[0] & late[0]) | (pin_early[0] & pin_late[0]);
    entry_at(TABLE_SESSION_KILL, 0, cycle, early, late);
    kill_may[CANCEL_ENABLE_SESSION]  = early[order.session] | late[order.session];
    kill_must[CANCEL_ENABLE_SESSION] = early[order.session] & late[order.session];
    entry_at(TABLE_ACCOUNT_KILL, order.account, cycle, early, late);
    kill_may[CANCEL_ENABLE_ACCOUNT]  = early[0] | late[0];
    kill_must[CANCEL_ENABLE_ACCOUNT] = early[0] & late[0];
    entry_at(TABLE_FIRM_KILL, order.firm, cycle, early, late);
    kill_may[CANCEL_ENABLE_FIRM]  = early[0] | late[0];
    kill_must[CANCEL_ENABLE_FIRM] = early[0] & late[0];
    entry_at(TABLE_TRADER_KILL, order.trader, cycle, early, late);
    kill_may[CANCEL_ENABLE_TRADER]  = early[0] | late[0];
    kill_must[CANCEL_ENABLE_TRADER] = early[0] & late[0];
    may  = kill_may & (enable_early[CANCEL_ENABLES-1:0] | enable_late[CANCEL_ENABLES-1:0]);
    must = kill_must & enable_early[CANCEL_ENABLES-1:0] & enable_late[CANCEL_ENABLES-1:0];
  endfunction

  // Orders removed, and orders made cancel-pending by a strategy cancel,
  // since the walk checks last looked
  longint removed_orders[$];
  pbr_tb_order removed_records[longint];
  longint cancelled_orders[$];

  // Without audit, in another placement: orders removed while a walk can
  // be active
  pbr_tb_order walk_removed[longint];

  // Every change made since reset, by serial, for other placements to take
  // up, the number of them this model has taken, and whether this is
  // another placement's model
  static pbr_tb_change change_log[$];
  static longint unsigned change_count;
  longint unsigned changes_taken;
  bit shadow;
  logic [511:0] shadow_old[longint unsigned];
  bit shadow_had[longint unsigned];

  // Without audit: for each order with a generated cancel seen on its
  // session and not yet judged, the first beat of the earliest such
  // message. Shared by every placement's model.
  static longint generated_waiting[longint];

  // Generated cancels applied, as the GEN_CANCELS counter counts them
  longint unsigned generated_cancels;

  function void apply_generated(pbr_tb_order order);
    order.cancel_pending = 1;
    generated_cancels++;
  endfunction

  // ---------------------------------------------------------------------------
  // Symbols and references
  // ---------------------------------------------------------------------------
  // The clear of an insert falls between the SYM_CMD response (command_cycle)
  // and the done status. Writes of the index answered before the response
  // are discarded. A last sale or quote accepted after it may have been
  // discarded or stored, and other writes after it wait for the clear. With
  // no command cycle every write answered before the done status is
  // discarded. Writes of other entries stay open, because ops in flight may
  // still be decided without them.
  function void insert_symbol(logic [63:0] key, int unsigned index, int unsigned tick_class,
                              int unsigned lot_class, longint command_cycle = -1);
    pbr_tb_change keep[$];
    foreach (pending[i]) begin
      pbr_tb_change change = pending[i];
      bit cleared = change.index == index && change.table_id inside {TABLE_QUOTE, TABLE_REFERENCE,
                                                                      TABLE_SYMBOL_ATTR};
      bit stream = change.table_id == TABLE_QUOTE ||
          (change.table_id == TABLE_REFERENCE && change.data[0]);
      if (cleared && change.response_cycle >= 0 &&
          (command_cycle < 0 || change.response_cycle <= command_cycle))
        continue;
      if (cleared && stream) change.optional = 1;
      keep.push_back(change);
    end
    pending = keep;
    symbol_index[key] = index;
    symbol_tick_class[key] = tick_class;
    symbol_lot_class[key] = lot_class;
    symbol_key_of[index] = key;
    write_entry(TABLE_REFERENCE, index, '0);
    write_entry(TABLE_SYMBOL_ATTR, index, '0);
    write_entry(TABLE_QUOTE, index, '0);
  endfunction

  function void set_classes(logic [63:0] key, int unsigned tick_class, int unsigned lot_class);
    if (!symbol_index.exists(key)) return;
    symbol_tick_class[key] = tick_class;
    symbol_lot_class[key]  = lot_class;
  endfunction

  function void delete_symbol(logic [63:0] key);
    if (!symbol_index.exists(key)) return;
    symbol_key_of.delete(symbol_index[key]);
    symbol_index.delete(key);
    symbol_tick_class.delete(key);
    symbol_lot_class.delete(key);
  endfunction

  // Reference record as a change by its kind, or null when it is dropped
  function pbr_tb_change reference_change(pbr_tb_ref_update update);
    logic [127:0] record = update.pack();
    logic [REF_KIND_W-1:0] kind = record[REF_KIND_LSB+:REF_KIND_W];
    if (kind == REF_KIND_QUOTE) return quote_change(record, update);
    if (kind != REF_KIND_LAST_SALE) begin
      references_dropped++;
      return null;
    end
    return last_sale_change(record, update);
  endfunction

  function pbr_tb_change last_sale_change(logic [127:0] record, pbr_tb_ref_update update);
    pbr_tb_change change;
    wide_t price, bps, delta;
    logic signed [63:0] signed_price = record[127:64];
    if (record[31:0] >= N_SYMBOLS || signed_price <= 0 ||
        (PRICE_W < 64 && signed_price > (64'sd1 <<< (PRICE_W - 1)) - 1)) begin
      references_dropped++;
      return null;
    end
    price = wide_t'(record[127:64]);
    bps = (record[47:32] > 10000) ? 10000 : wide_t'(record[47:32]);
    delta = (price * bps) / 10000;
    change = new();
    change.table_id = TABLE_REFERENCE;
    change.index = record[31:0];
    change.data = '0;
    change.data[0] = 1'b1;
    change.data[64+:128] = price + delta;
    change.data[192+:128] = price - delta;
    change.data[320+:64] = update.accept_tod;
    change.issue_cycle = update.accept_cycle;
    change.response_cycle = update.accept_cycle;
    return change;
  endfunction

  // A quote replaces the stored quote of its index, with the bid clamped
  // into the price range
  static function logic [63:0] clamp_bid(logic signed [63:0] bid);
    logic signed [63:0] top = (PRICE_W < 64) ? (64'sd1 <<< (PRICE_W - 1)) - 1 : 64'h7FFF_FFFF_FFFF_FFFF;
    if (bid <= 0) return '0;
    if (bid > top) return top;
    return bid;
  endfunction

  static function bit bid_clamped(logic signed [63:0] bid);
    return bid > 0 && clamp_bid(bid) != bid;
  endfunction

  function pbr_tb_change quote_change(logic [127:0] record, pbr_tb_ref_update update);
    pbr_tb_change change;
    logic signed [63:0] bid = record[127:64];
    if (record[31:0] >= N_SYMBOLS) begin
      references_dropped++;
      return null;
    end
    change = new();
    change.table_id = TABLE_QUOTE;
    change.index = record[31:0];
    change.data = '0;
    change.data[QUOTE_SEEN] = 1'b1;
    change.data[QUOTE_RESTRICTED] = record[REF_RESTRICT_BIT];
    change.data[QUOTE_BID_VALID] = bid > 0;
    change.data[QUOTE_BID_LSB+:64] = clamp_bid(bid);
    change.data[QUOTE_TIME_LSB+:64] = update.accept_tod;
    change.issue_cycle = update.accept_cycle;
    change.response_cycle = update.accept_cycle;
    return change;
  endfunction

  // Stored quote of an index, as the price test reads it
  function logic [511:0] quote_of(int unsigned index);
    return entry(TABLE_QUOTE, index);
  endfunction

  function bit short_exempt_permission(int unsigned account);
    logic [31:0] permission = word(TABLE_ACCOUNT_ORDER, account, 4);
    return permission[0];
  endfunction

  // Locate and price parts of SHORT_SALE for a sell short. A bid whose use
  // depends on where in a contended window the op was issued leaves the bit
  // free.
  function bit short_sale(pbr_tb_frame frame, int unsigned index, logic [31:0] attributes,
                           logic [63:0] now, logic [63:0] stale_limit,
                           pbr_tb_evaluation result);
    logic [511:0] quote = quote_of(index);
    logic signed [63:0] price = frame.price();
    logic signed [63:0] bid = quote[QUOTE_BID_LSB+:64];
    logic [63:0] bid_time = quote[QUOTE_TIME_LSB+:64];
    bit price_fail, other_fail;
    result.short_tested = 1;
    result.short_fail = '0;
    result.short_flag = frame.short_exempt();
    result.short_permitted = short_exempt_permission(frame.account());
    result.short_restricted = !quote[QUOTE_SEEN] || quote[QUOTE_RESTRICTED];
    result.short_usable = quote[QUOTE_SEEN] && quote[QUOTE_BID_VALID] && (now - bid_time) <= stale_limit;
    result.short_fail[SHORT_LOCATE] = attributes[1] && !frame.locate();
    price_fail = result.short_restricted && !(result.short_flag && result.short_permitted) &&
        (!result.short_usable || price <= bid);
    if (price_fail) begin
      if (result.short_usable) result.short_fail[SHORT_AT_BID] = 1;
      else result.short_fail[SHORT_NO_BID] = 1;
    end
    foreach (other_issue_times[t]) begin
      bit usable = quote[QUOTE_SEEN] && quote[QUOTE_BID_VALID] &&
          (other_issue_times[t] - bid_time) <= stale_limit;
      other_fail = result.short_restricted && !(result.short_flag && result.short_permitted) &&
          (!usable || price <= bid);
      if (other_fail != price_fail && !result.short_fail[SHORT_LOCATE])
        result.free[CHK_SHORT_SALE] = 1;
    end
    return result.short_fail != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------
  static function longint order_key(int unsigned port, logic [31:0] client_order_id);
    return (longint'(port) << 32) | longint'(client_order_id);
  endfunction

  static function string pair_key(int unsigned account, logic [63:0] key);
    return $sformatf("%0d:%016h", account, key);
  endfunction

  function pbr_tb_pair pair_of(int unsigned account, logic [63:0] key);
    string name = pair_key(account, key);
    if (pairs.exists(name)) return pairs[name];
    return null;
  endfunction

  function pbr_tb_pair pair_allocate(int unsigned account, logic [63:0] key);
    string name = pair_key(account, key);
    if (!pairs.exists(name)) begin
      pairs[name] = new();
    end
    return pairs[name];
  endfunction

  function void pair_free_check(int unsigned account, logic [63:0] key);
    string name = pair_key(account, key);
    if (pairs.exists(
            name
        ) && pairs[name].position == 0 && pairs[name].open_buys == 0 &&
            pairs[name].open_sells == 0) begin
      if (STP_EN && !pairs[name].levels.empty())
        violations.push_back(
            $sformatf("model: pair %s freed with levels %s", name, pairs[name].levels.describe()));
      pairs.delete(name);
    end
  endfunction

  // Level record of a pair for tests, or null when the pair has no entry
  function pbr_tb_levels levels_of(int unsigned account, logic [63:0] key);
    pbr_tb_pair pair = pair_of(account, key);
    return (pair != null) ? pair.levels : null;
  endfunction

  function wide_t reserved_of(int unsigned account);
    return reserved.exists(account) ? reserved[account] : 0;
  endfunction

  function wide_t firm_reserved_of(int unsigned firm);
    return firm_reserved.exists(firm) ? firm_reserved[firm] : 0;
  endfunction

  function wide_t trader_reserved_of(int unsigned trader);
    return trader_reserved.exists(trader) ? trader_reserved[trader] : 0;
  endfunction

  // Live orders of an account kept with a firm other than its current one
  function int unsigned orders_away(int unsigned account);
    int unsigned count = 0;
    int unsigned firm = firm_of(account);
    if (!live_by_firm.exists(account)) return 0;
    foreach (live_by_firm[account][f]) if (f != firm) count += live_by_firm[account][f];
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Throttles
  // ---------------------------------------------------------------------------
  function logic [63:0] tat_of(string name);
    return tat.exists(name) ? tat[name] : 0;
  endfunction

  // Pass test of one bucket: max(TAT, now) + cost - now <= T, exact
  function bit bucket_pass(string name, logic [63:0] now, wide_t cost, logic [31:0] tolerance);
    wide_t start = (tat_of(name) > now) ? wide_t'(tat_of(name)) : wide_t'(now);
    return (start + cost - wide_t'(now)) <= wide_t'(tolerance);
  endfunction

  function void bucket_take(string name, logic [63:0] now, wide_t cost);
    wide_t start = (tat_of(name) > now) ? wide_t'(tat_of(name)) : wide_t'(now);
    wide_t next = start + cost;
    tat[name] = next[63:0];
  endfunction

  function wide_t notional_cost(wide_t cost, logic [31:0] shift_word);
    wide_t value = cost >> shift_word[6:0];
    return (value > max_value(64)) ? max_value(64) : value;
  endfunction

  // Message and notional results of the four buckets, and their update
  function void throttle(int unsigned session, int unsigned account, logic [63:0] now, wide_t cost,
                         bit take, output rate_map_t rate_fail);
    string names[2];
    int unsigned tables[2];
    int unsigned indexes[2];
    rate_fail  = '0;
    names[0]   = $sformatf("s%0d", session);
    names[1]   = $sformatf("a%0d", account);
    tables[0]  = TABLE_SESSION_THROTTLE;
    tables[1]  = TABLE_ACCOUNT_THROTTLE;
    indexes[0] = session;
    indexes[1] = account;
    for (int b = 0; b < 2; b++) begin
      logic [31:0] interval = word(tables[b], indexes[b], 0);
      logic [31:0] message_tolerance = word(tables[b], indexes[b], 1);
      logic [31:0] shift = word(tables[b], indexes[b], 2);
      logic [31:0] notional_tolerance = word(tables[b], indexes[b], 3);
      logic [31:0] enables = word(tables[b], indexes[b], 4);
      wide_t bucket_cost = notional_cost(cost, shift);
      int unsigned message_bit = (b == 0) ? RATE_SESSION_MESSAGE : RATE_ACCOUNT_MESSAGE;
      int unsigned notional_bit = (b == 0) ? RATE_SESSION_NOTIONAL : RATE_ACCOUNT_NOTIONAL;
      if (take) begin
        if (enables[0]) bucket_take({names[b], "m"}, now, wide_t'(interval));
        if (enables[1]) bucket_take({names[b], "n"}, now, bucket_cost);
      end else begin
        if (enables[0] && !bucket_pass({names[b], "m"}, now, wide_t'(interval), message_tolerance))
          rate_fail[message_bit] = 1;
        if (enables[1] && !bucket_pass({names[b], "n"}, now, bucket_cost, notional_tolerance))
          rate_fail[notional_bit] = 1;
      end
    end
  endfunction

  // A decision never reads an update stamped after its own time of day
  function logic [63:0] latest_issue_time(logic [63:0] now);
    logic [63:0] latest = now;
    foreach (other_issue_times[t]) if (other_issue_times[t] > latest) latest = other_issue_times[t];
    return latest;
  endfunction

  // ---------------------------------------------------------------------------
  // Order evaluation, with no change of state
  // ---------------------------------------------------------------------------
  function pbr_tb_evaluation evaluate(pbr_tb_frame frame, logic [63:0] now);
    pbr_tb_evaluation result = new();
    logic [31:0] fail = 0;
    logic [7:0] message_type = frame.message_type();
    int unsigned session = frame.session();
    int unsigned account = frame.account();
    logic [7:0] side = frame.side();
    logic [63:0] key = frame.key();
    logic signed [63:0] price = frame.price();
    wide_t quantity = wide_t'(frame.quantity());
    longint order_id = order_key(frame.port, frame.client_order_id());
    pbr_tb_order order;
    bit skip_commit_checks = 0;
    result.free = 0;
    result.cost = 0;
    result.dq = 0;
    result.rate_fail = '0;
    result.firm = 0;
    result.trader = 0;
    result.credit_fail = '0;
    result.kill_fail = '0;
    result.found = orders.exists(order_id);
    if (result.found) order = orders[order_id];

    // Framing and fields
    if (frame.malformed()) begin
      result.fail = 32'h1;
      return result;
    end
    if (session >= N_SESSIONS) fail[CHK_BAD_SESSION] = 1;
    if (account >= N_ACCOUNTS) fail[CHK_BAD_ACCOUNT] = 1;
    if (message_type == MSG_NEW && frame.trader() >= N_TRADERS) fail[CHK_BAD_ACCOUNT] = 1;
    if (side > 2) fail[CHK_BAD_SIDE] = 1;
    if (message_type != MSG_CANCEL) begin
      if (quantity == 0 || (QTY_W < 32 && quantity >= (wide_t'(1) << QTY_W)))
        fail[CHK_BAD_QUANTITY] = 1;
      if (price <= 0 || (PRICE_W < 64 && price > (64'sd1 <<< (PRICE_W - 1)) - 1))
        fail[CHK_BAD_PRICE] = 1;
    end
    if (fail != 0) begin
      result.fail = fail;
      return result;
    end

    // Firm and trader: the account's map entry and the message for a new
    // order, the kept pair for any op on a live order
    if (message_type == MSG_NEW) begin
      result.firm   = firm_of(account);
      result.trader = frame.trader();
    end else if (result.found) begin
      result.firm   = order.firm;
      result.trader = order.trader;
    end

    // Cancels check the book only
    if (message_type == MSG_CANCEL) begin
      if (!result.found) fail[CHK_UNKNOWN_ID] = 1;
      else if (order.session != session || order.account != account || order.key != key ||
               order.side != side)
        fail[CHK_MISMATCH] = 1;
      result.fail = fail;
      return result;
    end

    // Kill
    if (global_kill()) fail[CHK_KILL_GLOBAL] = 1;
    if (session_kill(session)) fail[CHK_KILL_SESSION] = 1;
    result.kill_fail[HIER_ACCOUNT] = account_kill(account);
    if (message_type == MSG_NEW || result.found) begin
      result.kill_fail[HIER_FIRM]   = firm_kill(result.firm);
      result.kill_fail[HIER_TRADER] = trader_kill(result.trader);
    end
    if (result.kill_fail != 0) fail[CHK_KILL_ACCOUNT] = 1;

    // Symbol, attributes, reference, tick and lot
    if (!symbol_index.exists(key)) begin
      fail[CHK_UNKNOWN_SYMBOL] = 1;
    end else begin
      int unsigned index = symbol_index[key];
      logic [31:0] attributes = word(TABLE_SYMBOL_ATTR, index, 0);
      logic [511:0] reference = entry(TABLE_REFERENCE, index);
      logic [63:0] stale_limit = {word(TABLE_STALE_LIMIT, 0, 1), word(TABLE_STALE_LIMIT, 0, 0)};
      if (attributes[2]) fail[CHK_HALTED] = 1;
      if (attributes[0]) fail[CHK_RESTRICTED] = 1;
      if (side == SIDE_SHORT && short_sale(frame, index, attributes, now, stale_limit, result))
        fail[CHK_SHORT_SALE] = 1;
      if (!reference[0]) begin
        fail[CHK_NO_REFERENCE] = 1;
      end else begin
        // Without audit the issue cycle is known only to a range when the
        // decision was contended, so STALE is left free where times in that
        // range disagree.
        fail[CHK_STALE] = (now - reference[320+:64]) > stale_limit;
        if (reference[320+:64] > latest_issue_time(now)) result.impossible = 1;
        foreach (other_issue_times[t])
        if (((other_issue_times[t] - reference[320+:64]) > stale_limit) != fail[CHK_STALE])
          result.free[CHK_STALE] = 1;
        if (wide_t'(price) > reference[64+:128]) fail[CHK_ABOVE_BAND] = 1;
        if (wide_t'(price) < reference[192+:128]) fail[CHK_BELOW_BAND] = 1;
      end
      if ((wide_t'(price) % tick_size(symbol_tick_class[key])) != 0) fail[CHK_TICK] = 1;
      if ((quantity % lot_size(symbol_lot_class[key])) != 0) fail[CHK_LOT] = 1;
    end

    // Per-order limits
    result.notional = wide_t'(price) * quantity;
    if (quantity > max_quantity(account)) fail[CHK_MAX_QUANTITY] = 1;
    if (result.notional > max_notional(account)) fail[CHK_MAX_NOTIONAL] = 1;

    // Book
    if (message_type == MSG_NEW) begin
      if (result.found) fail[CHK_DUPLICATE_ID] = 1;
      if (orders.size() >= N_ORDERS) fail[CHK_BOOK_FULL] = 1;
      if (PAIR_LIMIT_EN && pair_of(
              account, key
          ) == null && pair_refused.exists(
              pair_key(account, key)
          ))
        fail[CHK_PAIR_FULL] = 1;
      result.cost = result.notional;
      result.dq   = longint'(quantity);
    end else begin
      if (!result.found) begin
        fail[CHK_UNKNOWN_ID] = 1;
        skip_commit_checks   = 1;
      end else begin
        if (order.session != session || order.account != account || order.key != key ||
            order.side != side)
          fail[CHK_MISMATCH] = 1;
        if (order.replace_pending || order.cancel_pending) fail[CHK_PENDING] = 1;
        if (fail[CHK_MISMATCH] || fail[CHK_PENDING]) skip_commit_checks = 1;
        else begin
          longint open_new = pbr_tb_order::open_of(longint'(quantity), order.filled);
          wide_t  n_new = wide_t'(price) * wide_t'(open_new);
          wide_t  n_old = order.reserve();
          longint open_old = order.open_quantity();
          result.cost = (n_new > n_old) ? n_new - n_old : 0;
          result.dq   = (open_new > open_old) ? open_new - open_old : 0;
        end
      end
    end

    // Exposure and throttles
    if (!skip_commit_checks) begin
      if (result.cost > 0) begin
        result.credit_fail[HIER_ACCOUNT] = reserved_of(account) + result.cost >
            credit_limit(account);
        result.credit_fail[HIER_FIRM] = firm_reserved_of(result.firm) + result.cost >
            firm_credit_limit(result.firm);
        result.credit_fail[HIER_TRADER] = trader_reserved_of(result.trader) + result.cost >
            trader_credit_limit(result.trader);
      end
      if (result.credit_fail != 0) fail[CHK_CREDIT] = 1;
      if (PAIR_LIMIT_EN && result.dq > 0) begin
        pbr_tb_pair   pair = pair_of(account, key);
        signed_wide_t position = (pair != null) ? signed_wide_t'(pair.position) : 0;
        signed_wide_t buys = (pair != null) ? signed_wide_t'(pair.open_buys) : 0;
        signed_wide_t sells = (pair != null) ? signed_wide_t'(pair.open_sells) : 0;
        if (side == SIDE_BUY) begin
          if (position + buys + signed_wide_t'(result.dq) > signed_wide_t'(long_limit(account)))
            fail[CHK_LONG_LIMIT] = 1;
        end else begin
          if (sells - position + signed_wide_t'(result.dq) > signed_wide_t'(short_limit(account)))
            fail[CHK_SHORT_LIMIT] = 1;
        end
      end
      if (THROTTLE_EN) begin
        throttle(session, account, now, result.cost, 0, result.rate_fail);
        if (result.rate_fail != 0) fail[CHK_RATE] = 1;
      end

      // Self-trade: the other side's levels of the pair
      if (STP_EN && PAIR_LIMIT_EN && stp_enable(account)) begin
        pbr_tb_pair pair = pair_of(account, key);
        result.stp_tested = 1;
        if (pair != null) result.stp_cross = pair.levels.level_cross(side, price);
        if (result.stp_cross) fail[CHK_SELF_TRADE] = 1;
      end
    end
    result.fail = fail;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Order commit
  // ---------------------------------------------------------------------------
  function void commit(pbr_tb_frame frame, pbr_tb_evaluation result, logic [63:0] now);
    logic [7:0] message_type = frame.message_type();
    longint order_id = order_key(frame.port, frame.client_order_id());
    int unsigned account = frame.account();
    pbr_tb_order order;
    pbr_tb_pair pair;
    rate_map_t rate_fail;
    int unsigned reason = 32'(result.reason());

    if (result.stp_tested) check_levels(frame, result);
    last_add = -1;
    if (!result.approve()) begin
      port_rejects[frame.port]++;
      reason_rejects[reason]++;
      return;
    end
    port_approvals[frame.port]++;

    case (message_type)
      MSG_NEW: begin
        order = new();
        order.port = frame.port;
        order.session = frame.session();
        order.account = account;
        order.firm = result.firm;
        order.trader = result.trader;
        order.side = frame.side();
        order.key = frame.key();
        order.client_order_id = frame.client_order_id();
        order.price = longint'(frame.price());
        order.total = longint'(frame.quantity());
        order.filled = 0;
        orders[order_id] = order;
        if (live_by_firm.exists(account) && live_by_firm[account].exists(order.firm))
          live_by_firm[account][order.firm]++;
        else live_by_firm[account][order.firm] = 1;
      end
      MSG_REPLACE: begin
        order = orders[order_id];
        order.replace_pending = 1;
        order.new_price = longint'(frame.price());
        order.new_total = longint'(frame.quantity());
      end
      default: begin
        if (!orders[order_id].cancel_pending) cancelled_orders.push_back(order_id);
        orders[order_id].cancel_pending = 1;
        return;
      end
    endcase

    reserved[account] = reserved_of(account) + result.cost;
    firm_reserved[order.firm] = firm_reserved_of(order.firm) + result.cost;
    trader_reserved[order.trader] = trader_reserved_of(order.trader) + result.cost;
    pair = pair_allocate(account, frame.key());
    if (frame.side() == SIDE_BUY) pair.open_buys += result.dq;
    else pair.open_sells += result.dq;
    if (THROTTLE_EN) throttle(frame.session(), account, now, result.cost, 1, rate_fail);

    // New version on its side's levels
    if (STP_EN && PAIR_LIMIT_EN) begin
      level_add_e how;
      int unsigned level = pair.levels.add(
          pbr_tb_levels::side_of(frame.side()), longint'(frame.price()), how
      );
      last_add = int'(how);
      if (message_type == MSG_NEW) order.current_level = level;
      else order.pending_level = level;
    end
  endfunction

  // Levels give the exact crossing result unless a merged level is in use,
  // and never miss a cross
  function void check_levels(pbr_tb_frame frame, pbr_tb_evaluation result);
    pbr_tb_pair pair = pair_of(frame.account(), frame.key());
    int unsigned other;
    bit exact;
    if (pair == null) return;
    other = (frame.side() == SIDE_BUY) ? LEVEL_SIDE_SELL : LEVEL_SIDE_BUY;
    exact = pair.levels.exact_cross(frame.side(), longint'(frame.price()));
    if (exact && !result.stp_cross)
      violations.push_back(
          $sformatf("model levels miss a cross of %s: %s", frame.describe(), pair.levels.describe()
          ));
    if (!exact && result.stp_cross && !pair.levels.merged_in_use(other))
      violations.push_back(
          $sformatf(
          "model levels cross %s with no merged level: %s", frame.describe(), pair.levels.describe()
          ));
  endfunction

  // ---------------------------------------------------------------------------
  // Pending writes: which ones an op sees
  // ---------------------------------------------------------------------------
  // Applies every write the op must see, and returns those it may or may not
  // see. Latest_cycle is the last cycle in which the op can have been issued
  // (-1 when not known).
  function void settle(longint seq, longint first_cycle, longint latest_cycle,
                       ref pbr_tb_change open_changes[$]);
    pbr_tb_change keep[$];
    pbr_tb_change invalidates[$];
    pbr_tb_change candidates[$];
    open_changes.delete();
    foreach (pending[i]) begin
      pbr_tb_change change = pending[i];
      bit must_see = 0;
      bit must_not = 0;
      bit late = change.response_cycle >= 0 && first_cycle >= change.response_cycle + 16;
      if (change.seq_first >= 0) begin
        must_see = (seq >= change.seq_first);
        must_not = !must_see;
        if (must_not && late)
          violations.push_back(
              $sformatf(
              "seq %0d arrived 16 cycles after %s but does not see it", seq, change.describe()));
        if (must_see && latest_cycle >= 0 && change.issue_cycle >= latest_cycle)
          violations.push_back(
              $sformatf("seq %0d answered before %s was made but sees it", seq, change.describe()));
      end else if (seq < change.seq_not_before) begin
        must_not = 1;
      end else if (late && !change.optional) begin
        must_see = 1;
      end else if (latest_cycle >= 0 && change.issue_cycle >= latest_cycle) begin
        must_not = 1;
      end
      if (must_see) begin
        apply_change(change);
        if (!shadow) begin
          change.applied = 1;
          scope_applied(change);
        end
        if (change.table_id == TABLE_REFERENCE && !change.data[0]) invalidates.push_back(change);
        drop_older(keep, change);
      end else begin
        keep.push_back(change);
        if (!must_not) candidates.push_back(change);
      end
    end
    pending = keep;
    foreach (invalidates[i]) discard_overtaken(invalidates[i]);
    foreach (candidates[i]) begin
      foreach (pending[k]) if (pending[k] == candidates[i]) open_changes.push_back(candidates[i]);
    end
  endfunction

  // A write that is seen replaces every older write of its entry
  static function void drop_older(ref pbr_tb_change changes[$], input pbr_tb_change newer);
    pbr_tb_change kept[$];
    foreach (changes[i])
    if (changes[i].table_id != newer.table_id || changes[i].index != newer.index)
      kept.push_back(changes[i]);
    changes = kept;
  endfunction

  // Evaluates an op, choosing among the writes it may see the set that
  // matches the observed bitmap. Writes of one entry are seen in order, so
  // each entry contributes a prefix of its open writes.
  function pbr_tb_evaluation decide(pbr_tb_frame frame, longint seq, longint latest_cycle,
                                    logic [63:0] now, logic [31:0] observed_fail,
                                    output bit ambiguous, input pbr_tb_audit record = null);
    pbr_tb_change open_changes[$];
    int unsigned group_of[$];
    int unsigned rank[$];
    int unsigned group_size[$];
    int unsigned choice[$];
    longint combinations = 1;
    pbr_tb_evaluation result, first;
    settle(seq, frame.first_cycle, latest_cycle, open_changes);

    // Writes of entries that the op never reads stay open for later ops.
    // Trying them would only multiply the combinations.
    begin
      pbr_tb_change read_by_op[$];
      foreach (open_changes[i]) if (reads(frame, open_changes[i])) read_by_op.push_back(open_changes[i]);
      open_changes = read_by_op;
    end
    ambiguous = open_changes.size() > 0;
    if (!ambiguous) begin
      result = evaluate(frame, now);
      void'(result.accept(observed_fail, record));
      return result;
    end

    // Open writes grouped by entry, oldest first
    foreach (open_changes[i]) begin
      int found = -1;
      for (int g = 0; g < i; g++)
      if (found < 0 && open_changes[g].table_id == open_changes[i].table_id &&
          open_changes[g].index == open_changes[i].index)
        found = group_of[g];
      if (found < 0) begin
        found = group_size.size();
        group_size.push_back(0);
        choice.push_back(0);
      end
      group_of.push_back(found);
      rank.push_back(group_size[found]);
      group_size[found]++;
    end
    foreach (group_size[g]) combinations *= longint'(group_size[g]) + 1;
    if (combinations > 65536) begin
      violations.push_back($sformatf(
                           "seq %0d: %0d open writes, too many to try", seq, open_changes.size()));
      combinations = 65536;
    end

    for (longint step = 0; step < combinations; step++) begin
      foreach (open_changes[i]) if (rank[i] < choice[group_of[i]]) apply_change(open_changes[i]);
      result = evaluate(frame, now);
      if (step == 0) first = result;
      if (result.accept(observed_fail, record)) begin
        foreach (open_changes[i])
        if (rank[i] < choice[group_of[i]]) begin
          if (!shadow) begin
            open_changes[i].applied = 1;
            scope_applied(open_changes[i]);
          end
          drop_change(open_changes[i]);
          discard_overtaken(open_changes[i]);
        end
        return result;
      end
      for (int i = open_changes.size() - 1; i >= 0; i--)
      if (rank[i] < choice[group_of[i]]) undo_change(open_changes[i]);

      // Next combination of prefix lengths
      for (int g = 0; g < group_size.size(); g++) begin
        if (choice[g] < group_size[g]) begin
          choice[g]++;
          break;
        end
        choice[g] = 0;
      end
    end
    return first;
  endfunction

  // Every set of open changes with which an op would give the observed
  // result, in the order that decide tries them, without applying any.
  // Changes that must be seen are applied as decide applies them.
  function void accepting_choices(pbr_tb_frame frame, longint seq, longint latest_cycle,
                                  logic [63:0] now, logic [31:0] observed_fail,
                                  ref pbr_tb_choice choices[$]);
    pbr_tb_change open_changes[$];
    pbr_tb_change read_by_op[$];
    int unsigned group_of[$];
    int unsigned rank[$];
    int unsigned group_size[$];
    int unsigned choice[$];
    longint combinations = 1;
    choices.delete();
    settle(seq, frame.first_cycle, latest_cycle, open_changes);
    foreach (open_changes[i]) if (reads(frame, open_changes[i])) read_by_op.push_back(open_changes[i]);
    open_changes = read_by_op;
    foreach (open_changes[i]) begin
      int found = -1;
      for (int g = 0; g < i; g++)
      if (found < 0 && open_changes[g].table_id == open_changes[i].table_id &&
          open_changes[g].index == open_changes[i].index)
        found = group_of[g];
      if (found < 0) begin
        found = group_size.size();
        group_size.push_back(0);
        choice.push_back(0);
      end
      group_of.push_back(found);
      rank.push_back(group_size[found]);
      group_size[found]++;
    end
    foreach (group_size[g]) combinations *= longint'(group_size[g]) + 1;
    if (combinations > 65536) combinations = 65536;
    for (longint step = 0; step < combinations; step++) begin
      pbr_tb_evaluation result;
      pbr_tb_choice taken = new();
      foreach (open_changes[i])
      if (rank[i] < choice[group_of[i]]) begin
        apply_change(open_changes[i]);
        taken.changes.push_back(open_changes[i]);
      end
      result = evaluate(frame, now);
      if (result.accept(observed_fail)) choices.push_back(taken);
      for (int i = open_changes.size() - 1; i >= 0; i--)
      if (rank[i] < choice[group_of[i]]) undo_change(open_changes[i]);
      for (int g = 0; g < group_size.size(); g++) begin
        if (choice[g] < group_size[g]) begin
          choice[g]++;
          break;
        end
        choice[g] = 0;
      end
    end
  endfunction

  // Decides an op with the given open changes seen, as decide does for the
  // set it finds first
  function pbr_tb_evaluation decide_choice(pbr_tb_frame frame, pbr_tb_choice taken,
                                           logic [63:0] now, logic [31:0] observed_fail);
    pbr_tb_evaluation result;
    foreach (taken.changes[i]) apply_change(taken.changes[i]);
    result = evaluate(frame, now);
    void'(result.accept(observed_fail));
    foreach (taken.changes[i]) begin
      if (!shadow) begin
        taken.changes[i].applied = 1;
        scope_applied(taken.changes[i]);
      end
      drop_change(taken.changes[i]);
      discard_overtaken(taken.changes[i]);
    end
    return result;
  endfunction

  // Whether evaluating the frame can read the entry of a write
  function bit reads(pbr_tb_frame frame, pbr_tb_change change);
    case (change.table_id)
      TABLE_QUOTE, TABLE_REFERENCE, TABLE_SYMBOL_ATTR:
      return symbol_index.exists(frame.key()) && symbol_index[frame.key()] == change.index;
      TABLE_ACCOUNT_ORDER, TABLE_ACCOUNT_RISK, TABLE_ACCOUNT_THROTTLE, TABLE_ACCOUNT_KILL:
      return change.index == frame.account();
      TABLE_SESSION_THROTTLE: return change.index == frame.session();
      TABLE_TRADER_RISK, TABLE_TRADER_KILL: return change.index == trader_read(frame);
      TABLE_FIRM_RISK, TABLE_FIRM_KILL: return firm_read(frame, change.index);
      default: return 1;
    endcase
  endfunction

  // Trader that an op checks, with no change of state
  function int unsigned trader_read(pbr_tb_frame frame);
    longint order_id = order_key(frame.port, frame.client_order_id());
    if (frame.message_type() == MSG_NEW) return frame.trader();
    return orders.exists(order_id) ? orders[order_id].trader : 0;
  endfunction

  // A new order may check the firm of its account's entry before or after
  // any of the entry's open writes
  function bit firm_read(pbr_tb_frame frame, int unsigned firm);
    longint order_id = order_key(frame.port, frame.client_order_id());
    if (frame.message_type() != MSG_NEW)
      return orders.exists(order_id) && orders[order_id].firm == firm;
    if (firm_of(frame.account()) == firm) return 1;
    foreach (pending[i]) begin
      logic [511:0] data = pending[i].data;
      if (pending[i].table_id == TABLE_ACCOUNT_RISK && pending[i].index == frame.account() &&
          32'(data[32*ACCOUNT_FIRM_WORD+:16]) == firm)
        return 1;
    end
    return 0;
  endfunction

  function void drop_change(pbr_tb_change change);
    pbr_tb_change kept[$];
    foreach (pending[i]) if (pending[i] != change) kept.push_back(pending[i]);
    pending = kept;
  endfunction

  // Reports and control ops see every write made before them
  function void settle_all_before(longint seq, longint cycle);
    pbr_tb_change open_changes[$];
    settle(seq, cycle, -1, open_changes);
  endfunction

  // ---------------------------------------------------------------------------
  // Control operations at their place in sequence
  // ---------------------------------------------------------------------------
  // Gives the result the op must return from the state left by every op
  // before it, and applies a position load. The load into a pair table with
  // room is expected to succeed.
  function void control_expect(pbr_tb_control op);
    pbr_tb_pair pair;
    longint order_id;
    pbr_tb_order order;
    foreach (op.expected[r]) begin
      op.expected[r] = '0;
      op.compare_mask[r] = '0;
    end
    op.expect_ok = 0;
    op.check_ok  = 1;
    case (op.kind)
      CTL_OP_READ_ACCOUNT: begin
        wide_t value = reserved_of(op.account);
        op.expected[0] = value[63:0];
        op.expected[1] = {32'h0, value[95:64]};
        op.compare_mask[0] = '1;
        op.compare_mask[1] = 64'hFFFF_FFFF;

        // The ok flag of an account read is not specified
        op.check_ok = 0;
      end
      CTL_OP_READ_PAIR: begin
        pair = PAIR_LIMIT_EN ? pair_of(op.account, op.key) : null;
        op.expect_ok = (pair != null);
        if (pair != null) begin
          op.expected[0] = 64'(pair.position);
          op.expected[1] = 64'(pair.open_buys);
          op.expected[2] = 64'(pair.open_sells);
          for (int r = 0; r < 3; r++) op.compare_mask[r] = '1;
        end
      end
      CTL_OP_READ_ORDER: begin
        order_id = order_key(op.port, op.client_order_id);
        op.expect_ok = orders.exists(order_id);
        if (op.expect_ok) begin
          order = orders[order_id];
          op.expected[0] = 64'(order.price);
          op.expected[1] = {32'(order.filled), 32'(order.total)};
          op.expected[3] = {30'h0, order.cancel_pending, order.replace_pending, 32'h0};
          op.compare_mask[0] = '1;
          op.compare_mask[1] = '1;
          op.compare_mask[3] = 64'h3_0000_0000;
          if (order.replace_pending) begin
            op.expected[2] = 64'(order.new_price);
            op.expected[3][31:0] = 32'(order.new_total);
            op.compare_mask[2] = '1;
            op.compare_mask[3] = 64'h3_FFFF_FFFF;
          end
        end
      end
      CTL_OP_READ_TRADER, CTL_OP_READ_FIRM: begin
        wide_t value = (op.kind == CTL_OP_READ_TRADER) ? trader_reserved_of(op.account) :
            firm_reserved_of(op.account);
        op.expected[0] = value[63:0];
        op.expected[1] = {32'h0, value[95:64]};
        op.compare_mask[0] = '1;
        op.compare_mask[1] = 64'hFFFF_FFFF;
        op.expect_ok = 1;
      end
      CTL_OP_READ_THROTTLE: begin
        op.expected[0] = tat_of($sformatf("a%0dm", op.account));
        op.expected[1] = tat_of($sformatf("a%0dn", op.account));
        op.compare_mask[0] = '1;
        op.compare_mask[1] = '1;
        op.check_ok = 0;
      end
      CTL_OP_LOAD_POSITION: begin
        op.expect_ok = PAIR_LIMIT_EN;
        if (PAIR_LIMIT_EN) begin
          pair = pair_allocate(op.account, op.key);
          pair.position = op.position;
          pair_free_check(op.account, op.key);
        end
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Execution reports
  // ---------------------------------------------------------------------------
  // Versions that stopped being live in the last report, and whether two
  // of them shared one level
  int unsigned removed_versions;
  bit          removed_shared;
  int unsigned removed_level;

  // How the last approved new order or replace took its level, or -1
  int          last_add;

  function void remove_version(pbr_tb_order order, bit pending_version);
    pbr_tb_pair pair;
    int unsigned level = pending_version ? order.pending_level : order.current_level;
    longint price = pending_version ? order.new_price : order.price;
    if (!STP_EN || !PAIR_LIMIT_EN) return;
    pair = pair_of(order.account, order.key);
    if (pair == null) begin
      violations.push_back(
          $sformatf("model: live order %0d/%0d has no pair", order.port, order.client_order_id));
      return;
    end
    if (!pair.levels.remove(pbr_tb_levels::side_of(order.side), level, price))
      violations.push_back($sformatf(
                           "model: order %0d/%0d leaves level %0d that counts nothing",
                           order.port,
                           order.client_order_id,
                           level
                           ));
    if (removed_versions == 1 && level == removed_level) removed_shared = 1;
    removed_level = level;
    removed_versions++;
  endfunction

  function void release_order(pbr_tb_order order, wide_t reserve_before, longint open_before,
                              bit remove);
    wide_t reserve_after = remove ? 0 : order.reserve();
    longint open_after = remove ? 0 : order.open_quantity();
    pbr_tb_pair pair = pair_allocate(order.account, order.key);
    if (remove) begin
      remove_version(order, 0);
      if (order.replace_pending) remove_version(order, 1);
    end
    reserved[order.account] = reserved_of(order.account) - (reserve_before - reserve_after);
    firm_reserved[order.firm] = firm_reserved_of(order.firm) - (reserve_before - reserve_after);
    trader_reserved[order.trader] = trader_reserved_of(order.trader) -
        (reserve_before - reserve_after);
    released += reserve_before - reserve_after;
    if (order.side == SIDE_BUY) pair.open_buys -= (open_before - open_after);
    else pair.open_sells -= (open_before - open_after);
    if (remove) begin
      removed_orders.push_back(order_key(order.port, order.client_order_id));
      removed_records[order_key(order.port, order.client_order_id)] = order;
      orders.delete(order_key(order.port, order.client_order_id));
      live_by_firm[order.account][order.firm]--;
      if (live_by_firm[order.account][order.firm] == 0)
        live_by_firm[order.account].delete(order.firm);
    end
    pair_free_check(order.account, order.key);
  endfunction

  // Notional released by the last report
  wide_t released;

  // ---------------------------------------------------------------------------
  // Copies for other placements of held reports
  // ---------------------------------------------------------------------------
  // Writes, symbols and kill state do not depend on where a report was
  // placed, so a copy takes them from the model it follows before each op
  function void take_config(pbr_tb_model from);
    config_entries     = from.config_entries;
    pending            = from.pending;
    changes_taken      = from.changes_taken;
    take_shared(from);
  endfunction

  // Another placement keeps its own configuration entries and open
  // changes, because which op first saw a change can differ between
  // placements. It takes the changes made since it last looked and the
  // rest of the configuration from the model it follows.
  function void take_shared(pbr_tb_model from);
    while (changes_taken < change_count) begin
      pending.push_back(change_log[changes_taken]);
      changes_taken++;
    end
    symbol_index       = from.symbol_index;
    symbol_tick_class  = from.symbol_tick_class;
    symbol_lot_class   = from.symbol_lot_class;
    symbol_key_of      = from.symbol_key_of;
    pair_refused       = from.pair_refused;
    levels_defaulted   = from.levels_defaulted;
    scope_epoch        = from.scope_epoch;
    scope_history      = from.scope_history;
    scope_cache_cycle  = -1;
    references_dropped = from.references_dropped;
  endfunction

  // Orders, sums, pairs, buckets and counters, which depend on it
  function void take_risk(pbr_tb_model from);
    orders.delete();
    foreach (from.orders[id]) orders[id] = from.orders[id].duplicate();
    pairs.delete();
    foreach (from.pairs[name]) pairs[name] = from.pairs[name].duplicate();
    reserved          = from.reserved;
    firm_reserved     = from.firm_reserved;
    trader_reserved   = from.trader_reserved;
    live_by_firm      = from.live_by_firm;
    tat               = from.tat;
    port_approvals    = from.port_approvals;
    port_rejects      = from.port_rejects;
    reason_rejects    = from.reason_rejects;
    reports_applied   = from.reports_applied;
    reports_unmatched = from.reports_unmatched;
    reports_overfill  = from.reports_overfill;
    reports_malformed = from.reports_malformed;
    alternatives      = from.alternatives;
    generated_cancels = from.generated_cancels;
  endfunction

  function pbr_tb_model duplicate();
    pbr_tb_model copy = new();
    copy.shadow = 1;
    copy.take_config(this);
    copy.shadow_old = shadow_old;
    copy.shadow_had = shadow_had;
    copy.take_risk(this);
    return copy;
  endfunction

  // Whether this placement's configuration is another's with some of the
  // other's seen changes still open here. An open change can still be
  // seen by the next op that reads it, so this placement allows every
  // later outcome that the other allows.
  function bit config_covers(pbr_tb_model narrow);
    logic [511:0] entries[longint] = config_entries;
    bit open[longint unsigned];
    foreach (narrow.pending[i]) open[narrow.pending[i].serial] = 1;
    foreach (pending[i]) begin
      if (open.exists(pending[i].serial)) open.delete(pending[i].serial);
      else entries[entry_key(pending[i].table_id, pending[i].index)] = pending[i].data;
    end
    if (open.size() != 0 || entries.size() != narrow.config_entries.size()) return 0;
    foreach (entries[key])
    if (!narrow.config_entries.exists(key) || narrow.config_entries[key] != entries[key]) return 0;
    return 1;
  endfunction

  // Whether two placements hold the same configuration and open changes
  function bit same_config(pbr_tb_model other);
    if (pending.size() != other.pending.size() ||
        config_entries.size() != other.config_entries.size())
      return 0;
    foreach (pending[i]) if (pending[i] != other.pending[i]) return 0;
    foreach (config_entries[key])
    if (!other.config_entries.exists(key) || other.config_entries[key] != config_entries[key])
      return 0;
    return 1;
  endfunction

  static function bit same_sums(wide_t mine[int unsigned], wide_t theirs[int unsigned]);
    foreach (mine[i]) if (mine[i] != 0 && (!theirs.exists(i) || theirs[i] != mine[i])) return 0;
    foreach (theirs[i]) if (theirs[i] != 0 && !mine.exists(i)) return 0;
    return 1;
  endfunction

  // Whether two placements have come to the same state. The report and
  // generated cancel counters and pair positions are left out, because
  // they are kept as alternatives when placements merge. Without the pair
  // table no check or control read shows a pair, so pairs are left out too.
  function bit same_risk(pbr_tb_model other);
    if (orders.size() != other.orders.size() ||
        !same_sums(reserved, other.reserved) ||
        !same_sums(firm_reserved, other.firm_reserved) ||
        !same_sums(trader_reserved, other.trader_reserved))
      return 0;
    foreach (orders[id]) begin
      pbr_tb_order mine;
      pbr_tb_order theirs;
      if (!other.orders.exists(id)) return 0;
      mine = orders[id];
      theirs = other.orders[id];
      if (!mine.same_apart_from_levels(theirs) ||
          !same_level(mine, mine.current_level, other, theirs.current_level) ||
          (mine.replace_pending &&
           !same_level(mine, mine.pending_level, other, theirs.pending_level)))
        return 0;
    end
    if (!PAIR_LIMIT_EN) return 1;
    if (pairs.size() != other.pairs.size()) return 0;
    foreach (pairs[name]) begin
      pbr_tb_pair mine = pairs[name];
      pbr_tb_pair theirs;
      if (!other.pairs.exists(name)) return 0;
      theirs = other.pairs[name];
      if (mine.open_buys != theirs.open_buys || mine.open_sells != theirs.open_sells) return 0;
      if (STP_EN && !same_levels(mine.levels, theirs.levels)) return 0;
    end
    return 1;
  endfunction

  // Levels in use are compared by price, not by index. Every level choice
  // depends on prices and counts alone, so two placements that filled the
  // same levels in another order behave alike.
  static function bit same_levels(pbr_tb_levels mine, pbr_tb_levels theirs);
    for (int side = 0; side < 2; side++) begin
      int unsigned base = side * mine.depth;
      if (mine.levels_in_use(side) != theirs.levels_in_use(side)) return 0;
      for (int l = 0; l < mine.depth; l++) begin
        bit found = 0;
        if (mine.count[base+l] == 0) continue;
        for (int k = 0; k < theirs.depth; k++)
        if (theirs.count[base+k] != 0 && theirs.price[base+k] == mine.price[base+l] &&
            theirs.count[base+k] == mine.count[base+l])
          found = 1;
        if (!found) return 0;
      end
    end
    return 1;
  endfunction

  // Whether an order's level in this model is its level in another, by
  // price when both are in use
  function bit same_level(pbr_tb_order order, int unsigned level, pbr_tb_model other,
                          int unsigned other_level);
    string name = pair_key(order.account, order.key);
    pbr_tb_levels mine;
    pbr_tb_levels theirs;
    int unsigned side;
    if (!STP_EN || !pairs.exists(name) || !other.pairs.exists(name) ||
        level >= STP_LEVELS || other_level >= STP_LEVELS)
      return level == other_level;
    mine = pairs[name].levels;
    theirs = other.pairs[name].levels;
    side = pbr_tb_levels::side_of(order.side);
    if (mine.level_count(side, level) == 0 || theirs.level_count(side, other_level) == 0)
      return level == other_level;
    return mine.level_price(side, level) == theirs.level_price(side, other_level);
  endfunction

  // Offsets from this model to another in the same state otherwise
  function pbr_tb_alternative offset_to(pbr_tb_model other);
    pbr_tb_alternative result = new();
    result.counts.applied = longint'(other.reports_applied - reports_applied);
    result.counts.unmatched = longint'(other.reports_unmatched - reports_unmatched);
    result.counts.overfill = longint'(other.reports_overfill - reports_overfill);
    result.counts.generated = longint'(other.generated_cancels - generated_cancels);
    if (PAIR_LIMIT_EN)
      foreach (other.pairs[name])
      if (pairs.exists(name) && other.pairs[name].position != pairs[name].position)
        result.positions[name] = other.pairs[name].position - pairs[name].position;
    return result;
  endfunction

  function void add_alternative(pbr_tb_alternative alternative);
    if (alternative.empty()) return;
    foreach (alternatives[i]) if (alternatives[i].same(alternative)) return;
    alternatives.push_back(alternative);
  endfunction

  // Takes the states of another placement with the same state otherwise
  function void merge_alternatives(pbr_tb_model other);
    pbr_tb_alternative offset = offset_to(other);
    add_alternative(offset);
    foreach (other.alternatives[i]) add_alternative(offset.combined(other.alternatives[i], 1));
  endfunction

  function void shift(pbr_tb_alternative alternative);
    reports_applied += alternative.counts.applied;
    reports_unmatched += alternative.counts.unmatched;
    reports_overfill += alternative.counts.overfill;
    generated_cancels += alternative.counts.generated;
    foreach (alternative.positions[name])
    if (pairs.exists(name)) pairs[name].position += alternative.positions[name];
  endfunction

  // Makes an alternative the model's own state, and the model's state one
  // of the alternatives
  function void rebase(pbr_tb_alternative alternative);
    pbr_tb_alternative others[$] = alternatives;
    pbr_tb_alternative zero = new();
    shift(alternative);
    alternatives.delete();
    add_alternative(zero.combined(alternative, -1));
    foreach (others[i]) add_alternative(others[i].combined(alternative, -1));
  endfunction

  // Whether the alternatives differ in the position of a pair
  function bit position_varies(string name);
    foreach (alternatives[i]) if (alternatives[i].positions.exists(name)) return 1;
    return 0;
  endfunction

  // Drops the alternatives whose position of one of the pairs differs
  function void keep_positions(string names[$]);
    pbr_tb_alternative kept[$];
    foreach (alternatives[i]) begin
      bit same = 1;
      foreach (names[n]) if (alternatives[i].positions.exists(names[n])) same = 0;
      if (same) kept.push_back(alternatives[i]);
    end
    alternatives = kept;
  endfunction

  // Whether the model or one of its alternatives has the given report
  // counters, 32 bits each as the registers hold them, and the first that
  // does becomes the model's state
  function bit settle_counts(logic [31:0] applied, logic [31:0] unmatched, logic [31:0] overfill,
                             logic [31:0] generated);
    pbr_tb_alternative kept[$];
    if (applied == 32'(reports_applied) && unmatched == 32'(reports_unmatched) &&
        overfill == 32'(reports_overfill) && generated == 32'(generated_cancels))
      kept.push_back(null);
    foreach (alternatives[i])
    if (applied == 32'(reports_applied + alternatives[i].counts.applied) &&
        unmatched == 32'(reports_unmatched + alternatives[i].counts.unmatched) &&
        overfill == 32'(reports_overfill + alternatives[i].counts.overfill) &&
        generated == 32'(generated_cancels + alternatives[i].counts.generated))
      kept.push_back(alternatives[i]);
    return settle_to(kept);
  endfunction

  // Same for the position of a pair that exists
  function bit settle_position(string name, longint position);
    pbr_tb_alternative kept[$];
    if (!pairs.exists(name)) return 0;
    if (pairs[name].position == position) kept.push_back(null);
    foreach (alternatives[i])
    if (pairs[name].position + alternatives[i].position_of(name) == position)
      kept.push_back(alternatives[i]);
    return settle_to(kept);
  endfunction

  // Keeps the given states (null for the model's own), the first as the
  // model's
  function bit settle_to(pbr_tb_alternative kept[$]);
    pbr_tb_alternative zero = new();
    pbr_tb_alternative states[$];
    if (kept.size() == 0) return 0;
    foreach (kept[i]) states.push_back((kept[i] == null) ? zero : kept[i]);
    shift(states[0]);
    alternatives.delete();
    for (int i = 1; i < states.size(); i++) add_alternative(states[i].combined(states[0], -1));
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reports on trial
  // ---------------------------------------------------------------------------
  // Applies a report so that undo_report can take it back exactly, to try
  // the places a report may have taken before a decision
  function pbr_tb_report_undo try_report(pbr_tb_report report);
    pbr_tb_report_undo undo = new();
    undo.counters = '{reports_applied, reports_unmatched, reports_overfill, reports_malformed};
    undo.generated = generated_cancels;
    undo.removed = removed_orders.size();
    undo.order_id = order_key(report.port, report.client_order_id);
    if (!report.malformed() && orders.exists(undo.order_id)) begin
      pbr_tb_order order = orders[undo.order_id];
      undo.order = order;
      undo.saved = order.duplicate();
      undo.levels = '{order.account, order.firm, order.trader};
      undo.had_reserved = '{reserved.exists(order.account), firm_reserved.exists(order.firm),
                            trader_reserved.exists(order.trader)};
      undo.reserved = '{reserved_of(order.account), firm_reserved_of(order.firm),
                        trader_reserved_of(order.trader)};
      undo.pair_name = pair_key(order.account, order.key);
      if (pairs.exists(undo.pair_name)) begin
        pbr_tb_pair pair = pairs[undo.pair_name];
        undo.pair = pair;
        undo.pair_values = '{pair.position, pair.open_buys, pair.open_sells};
        if (STP_EN) begin
          undo.level_price = pair.levels.price;
          undo.level_count = pair.levels.count;
          undo.level_merged = pair.levels.merged;
          undo.level_versions = pair.levels.versions;
        end
      end
      undo.had_live = live_by_firm.exists(order.account) &&
          live_by_firm[order.account].exists(order.firm);
      if (undo.had_live) undo.live = live_by_firm[order.account][order.firm];
    end
    void'(apply_report(report));
    return undo;
  endfunction

  function void undo_report(pbr_tb_report_undo undo);
    {reports_applied, reports_unmatched, reports_overfill, reports_malformed} = {
      undo.counters[0], undo.counters[1], undo.counters[2], undo.counters[3]
    };
    generated_cancels = undo.generated;
    while (removed_orders.size() > undo.removed) begin
      removed_records.delete(removed_orders[$]);
      void'(removed_orders.pop_back());
    end
    if (undo.order == null) return;
    undo.order.restore(undo.saved);
    orders[undo.order_id] = undo.order;

    // Sums of the account, firm and trader
    if (undo.had_reserved[0]) reserved[undo.levels[0]] = undo.reserved[0];
    else reserved.delete(undo.levels[0]);
    if (undo.had_reserved[1]) firm_reserved[undo.levels[1]] = undo.reserved[1];
    else firm_reserved.delete(undo.levels[1]);
    if (undo.had_reserved[2]) trader_reserved[undo.levels[2]] = undo.reserved[2];
    else trader_reserved.delete(undo.levels[2]);

    // Pair and its levels
    if (undo.pair == null) pairs.delete(undo.pair_name);
    else begin
      pairs[undo.pair_name] = undo.pair;
      {undo.pair.position, undo.pair.open_buys, undo.pair.open_sells} = {
        undo.pair_values[0], undo.pair_values[1], undo.pair_values[2]
      };
      if (STP_EN) begin
        undo.pair.levels.price = undo.level_price;
        undo.pair.levels.count = undo.level_count;
        undo.pair.levels.merged = undo.level_merged;
        undo.pair.levels.versions = undo.level_versions;
      end
    end

    // Live orders by account and kept firm
    if (undo.had_live) live_by_firm[undo.levels[0]][undo.levels[1]] = undo.live;
    else if (live_by_firm.exists(undo.levels[0])) live_by_firm[undo.levels[0]].delete(undo.levels[1]);
  endfunction

  function int unsigned apply_report(pbr_tb_report report);
    longint order_id;
    pbr_tb_order order;
    wide_t reserve_before;
    longint open_before;
    int unsigned outcome = REPORT_OUTCOME_APPLIED;

    released = 0;
    removed_versions = 0;
    removed_shared = 0;
    if (report.malformed()) begin
      reports_malformed++;
      return REPORT_OUTCOME_MALFORMED;
    end
    order_id = order_key(report.port, report.client_order_id);
    if (!orders.exists(order_id)) begin
      reports_unmatched++;
      return REPORT_OUTCOME_UNMATCHED;
    end
    order = orders[order_id];

    // A report accepted after the first beat of a generated cancel of its
    // order follows that cancel, whose message can still wait to be judged
    if (!AUDIT_EN && generated_waiting.exists(order_id) &&
        report.accept_cycle > generated_waiting[order_id] && !order.cancel_pending &&
        !order.generated_owed) begin
      apply_generated(order);
      order.generated_owed = 1;
    end
    reserve_before = order.reserve();
    open_before = order.open_quantity();

    case (report.kind)
      REPORT_ACK_NEW: ;
      REPORT_FILL: begin
        longint quantity = longint'(report.quantity);
        pbr_tb_pair pair = pair_allocate(order.account, order.key);
        if (order.side == SIDE_BUY) pair.position += quantity;
        else pair.position -= quantity;
        order.filled += quantity;
        if (quantity > open_before) begin
          outcome = REPORT_OUTCOME_OVERFILL;
          release_order(order, reserve_before, open_before, 1);
        end else begin
          release_order(order, reserve_before, open_before, order.current_open() == 0);
        end
      end
      REPORT_ACK_REPLACE: begin
        if (!order.replace_pending) outcome = REPORT_OUTCOME_UNMATCHED;
        else begin
          remove_version(order, 0);
          order.replace_pending = 0;
          order.price = order.new_price;
          order.total = order.new_total;
          order.current_level = order.pending_level;
          release_order(order, reserve_before, open_before, order.current_open() == 0);
        end
      end
      REPORT_REJECT_REPLACE: begin
        if (!order.replace_pending) outcome = REPORT_OUTCOME_UNMATCHED;
        else begin
          remove_version(order, 1);
          order.replace_pending = 0;
          release_order(order, reserve_before, open_before, order.current_open() == 0);
        end
      end
      REPORT_REJECT_CANCEL: begin
        if (!order.cancel_pending) outcome = REPORT_OUTCOME_UNMATCHED;
        else order.cancel_pending = 0;
      end
      default: release_order(order, reserve_before, open_before, 1);
    endcase

    case (outcome)
      REPORT_OUTCOME_APPLIED:   reports_applied++;
      REPORT_OUTCOME_UNMATCHED: reports_unmatched++;
      REPORT_OUTCOME_OVERFILL:  reports_overfill++;
      default:                  reports_malformed++;
    endcase
    return outcome;
  endfunction

  // Audit record of the last report applied. A malformed report has report
  // type 0, whatever type it carried, and keeps its client order ID and the
  // low port bits of the gate.
  function logic [511:0] report_record(pbr_tb_report report, int unsigned outcome, longint seq,
                                       logic [63:0] time_of_day);
    logic [511:0] record      = '0;
    logic [  7:0] report_type = report.malformed() ? 8'h00 : 8'(report.kind);
    int unsigned  port_bits   = (N_PORTS > 1) ? $clog2(N_PORTS) : 1;
    logic [ 31:0] quantity    = '0;
    quantity[QTY_W-1:0] = report.quantity[QTY_W-1:0];

    // Header and time
    record[7:0]     = AUD_REPORT;
    record[15:8]    = report_type;
    record[23:16]   = 8'(report.port % (1 << port_bits));
    record[63:32]   = 32'(seq);
    record[64+:64]  = time_of_day;

    // Order and release
    record[256+:32] = report.client_order_id;
    record[288+:32] = quantity;
    record[384+:96] = released[95:0];
    record[480+:8]  = report_type;
    record[488+:2]  = 2'(outcome);
    return record;
  endfunction

endclass
