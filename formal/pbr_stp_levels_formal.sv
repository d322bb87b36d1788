// =============================================================================
// pbr_stp_levels_formal.sv : self-trade level update proof harness
// =============================================================================

module pbr_stp_levels_formal
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 op_valid,
    input logic                 op_add,
    input logic                 op_commit,
    input logic                 op_check,
    input logic                 op_sell,
    input logic [  PRICE_W-1:0] op_price,
    input logic                 op_remove_current,
    input logic                 op_remove_pending,
    input logic [ORDER_IDX_W:0] op_add_slot,
    input logic [ORDER_IDX_W:0] op_current_slot,
    input logic [ORDER_IDX_W:0] op_pending_slot
);

  // Two versions of every order, as while a replace is pending
  localparam int unsigned VERSIONS = 2 * N_ORDERS;

  typedef struct packed {
    logic               live;
    logic               sell;
    logic [LEVEL_W-1:0] level;
    logic [PRICE_W-1:0] price;
  } version_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // An op adds one version or removes up to two versions of its own side,
  // each by the level index recorded when it was added, as the order book
  // reports them. Only live versions are removed. Prices of orders that can
  // commit are positive, because the field checks reject the others.
  levels_t     record;
  version_t    versions[VERSIONS];
  stp_change_t change;
  logic        adding;

  assign adding = op_valid & op_add & op_commit;

  always_comb begin
    change.add            = op_valid & op_add;
    change.sell           = op_sell;
    change.price          = op_price;
    change.remove_current = op_valid & op_remove_current;
    change.remove_pending = op_valid & op_remove_pending;
    change.current_level  = versions[op_current_slot].level;
    change.pending_level  = versions[op_pending_slot].level;
  end

  always_comb begin
    if (!rst_n) assume (!op_valid);
    assume (!op_price[PRICE_W-1]);
    if (change.add) assume (!change.remove_current && !change.remove_pending);
    if (change.add) assume (!versions[op_add_slot].live);
    if (change.remove_current) begin
      assume (versions[op_current_slot].live);
      assume (versions[op_current_slot].sell == op_sell);
    end
    if (change.remove_pending) begin
      assume (versions[op_pending_slot].live);
      assume (versions[op_pending_slot].sell == op_sell);
    end
    if (change.remove_current && change.remove_pending) begin
      assume (op_current_slot != op_pending_slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                  crossing;
  logic    [LEVEL_W-1:0] level;
  // Its effect is checked through the committed record
  logic                  set_price;
  levels_t               commit_record;
  levels_t               hold_record;
  logic                  commit_empty;
  levels_t               next_record;

  pbr_stp_level_update dut (
      .record       (record),
      .change       (change),
      .check        (op_check),
      .crosses      (crossing),
      .level        (level),
      .set_price    (set_price),
      .commit_record(commit_record),
      .hold_record  (hold_record),
      .commit_empty (commit_empty)
  );

  assign next_record = op_commit ? commit_record : hold_record;

  // ---------------------------------------------------------------------------
  // Record of one pair slot and its live versions
  // ---------------------------------------------------------------------------
  // Only the counts are reset, so free levels start at any price.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int l = 0; l < STP_LEVELS; l++) record[s][l].count <= '0;
      end
      for (int v = 0; v < VERSIONS; v++) versions[v].live <= 1'b0;
    end else begin
      record <= next_record;
      if (adding) begin
        versions[op_add_slot] <= '{live: 1'b1, sell: op_sell, level: level, price: op_price};
      end
      if (change.remove_current) versions[op_current_slot].live <= 1'b0;
      if (change.remove_pending) versions[op_pending_slot].live <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Level the rule gives an add, worked apart from the design
  // ---------------------------------------------------------------------------
  // Beyond means at least as aggressive: priced higher for a buy and lower
  // for a sell.
  function automatic logic beyond(input logic sell, input logic [PRICE_W-1:0] level_price,
                                  input logic [PRICE_W-1:0] price);
    return sell ? level_price <= price : level_price >= price;
  endfunction

  logic               found_exact;
  logic               found_free;
  logic               found_join;
  logic [LEVEL_W-1:0] rule_level;
  logic [PRICE_W-1:0] rule_price;

  always_comb begin
    side_levels_t               own;
    logic         [LEVEL_W-1:0] exact_level;
    logic         [LEVEL_W-1:0] free_level;
    logic         [LEVEL_W-1:0] join_level;
    logic         [LEVEL_W-1:0] outer_level;

    own         = record[op_sell];
    found_exact = 1'b0;
    found_free  = 1'b0;
    found_join  = 1'b0;
    exact_level = '0;
    free_level  = '0;
    join_level  = '0;
    outer_level = '0;

    // Exact price, else the lowest free level
    for (int l = STP_LEVELS - 1; l >= 0; l--) begin
      if (own[l].count != '0 && own[l].price == op_price) begin
        found_exact = 1'b1;
        exact_level = LEVEL_W'(l);
      end
      if (own[l].count == '0) begin
        found_free = 1'b1;
        free_level = LEVEL_W'(l);
      end
    end

    // Merge: the nearest level beyond the price, else the outermost level
    for (int l = 0; l < STP_LEVELS; l++) begin
      logic at_or_beyond;
      logic nearer;
      at_or_beyond = beyond(op_sell, own[l].price, op_price);
      nearer = !found_join || !beyond(op_sell, own[l].price, own[join_level].price);
      if (at_or_beyond && nearer) begin
        found_join = 1'b1;
        join_level = LEVEL_W'(l);
      end
      if (!beyond(op_sell, own[outer_level].price, own[l].price)) outer_level = LEVEL_W'(l);
    end

    if (found_exact) begin
      rule_level = exact_level;
      rule_price = op_price;
    end else if (found_free) begin
      rule_level = free_level;
      rule_price = op_price;
    end else if (found_join) begin
      rule_level = join_level;
      rule_price = own[join_level].price;
    end else begin
      rule_level = outer_level;
      rule_price = op_price;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks against the live versions
  // ---------------------------------------------------------------------------
  logic [              1:0][STP_LEVELS-1:0] count_right;
  logic [     VERSIONS-1:0]                 price_right;
  logic                                     cross_needed;
  logic [LEVEL_COUNT_W-1:0]                 other_prices;
  logic                                     cross_levels;
  logic [   STP_LEVELS-1:0]                 price_kept;
  logic                                     add_counted;
  logic                                     add_priced;
  logic                                     record_free;
  logic                                     commit_free;
  logic                                     empty_right;
  logic                                     used_positive;

  always_comb begin
    side_levels_t other;
    other = record[!op_sell];

    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < STP_LEVELS; l++) begin
        logic [LEVEL_COUNT_W-1:0] members;
        members = '0;
        for (int v = 0; v < VERSIONS; v++) begin
          version_t version;
          version = versions[v];
          if (version.live && version.sell == 1'(s) && version.level == LEVEL_W'(l)) begin
            members = members + 1'b1;
          end
        end
        count_right[s][l] = record[s][l].count == members;
      end
    end

    for (int v = 0; v < VERSIONS; v++) begin
      version_t version;
      version = versions[v];
      price_right[v] = !version.live ||
          ((32'(version.level) < STP_LEVELS) &&
           beyond(version.sell, record[version.sell][version.level].price, version.price));
    end

    // A buy at P crosses a sell at Q <= P, and a sell at P a buy at Q >= P
    cross_needed = 1'b0;
    for (int v = 0; v < VERSIONS; v++) begin
      version_t version;
      version = versions[v];
      if (version.live && version.sell != op_sell && beyond(op_sell, op_price, version.price)) begin
        cross_needed = 1'b1;
      end
    end

    // Distinct live prices on the other side
    other_prices = '0;
    for (int v = 0; v < VERSIONS; v++) begin
      logic repeated;
      repeated = 1'b0;
      for (int u = 0; u < v; u++) begin
        if (versions[u].live && versions[u].sell == versions[v].sell &&
            versions[u].price == versions[v].price) begin
          repeated = 1'b1;
        end
      end
      if (versions[v].live && versions[v].sell != op_sell && !repeated) begin
        other_prices = other_prices + 1'b1;
      end
    end

    cross_levels = 1'b0;
    for (int l = 0; l < STP_LEVELS; l++) begin
      if (other[l].count != '0 && beyond(op_sell, op_price, other[l].price)) cross_levels = 1'b1;
    end

    // Levels in use that the op does not add to keep their price
    for (int l = 0; l < STP_LEVELS; l++) begin
      price_kept[l] = (adding && LEVEL_W'(l) == level) || next_record[op_sell][l].count == '0 ||
          next_record[op_sell][l].price == record[op_sell][l].price;
    end
    add_counted = (32'(level) < STP_LEVELS) &&
        (next_record[op_sell][level].count == record[op_sell][level].count + 1'b1);
    add_priced = next_record[op_sell][level].price == rule_price;

    record_free = 1'b1;
    commit_free = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < STP_LEVELS; l++) begin
        if (record[s][l].count != '0) record_free = 1'b0;
        if (commit_record[s][l].count != '0) commit_free = 1'b0;
      end
    end
    empty_right   = commit_empty == commit_free;

    used_positive = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < STP_LEVELS; l++) begin
        if (record[s][l].count != '0 && record[s][l].price[PRICE_W-1]) used_positive = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Every level counts exactly the live versions that hold its index
      a_level_count : assert (&count_right);
      // and is at least as aggressive as each of them
      a_level_price : assert (&price_right);
      // Every committed add lands in a level, by the rule
      a_add_counted : assert (!adding || add_counted);
      a_add_level : assert (!adding || level == rule_level);
      a_add_price : assert (!adding || add_priced);
      a_price_kept : assert (!op_valid || &price_kept);
      // No crossing live version is missed
      a_cross_sound : assert (!(op_check && change.add && cross_needed) || crossing);
      a_cross_levels : assert (crossing == (op_check && change.add && cross_levels));
      a_empty : assert (empty_right);
      // Strengthening for induction: levels in use hold a positive price
      h_used_positive : assert (used_positive);

      // A merge into a level beyond the price and one that raises the
      // outermost level, two versions leaving one level, a cross, a cross
      // found only through a merged price, and a record emptied
      c_join : cover (adding && !found_exact && !found_free && found_join);
      c_raise : cover (adding && !found_exact && !found_free && !found_join);
      c_remove_two :
      cover (change.remove_current && change.remove_pending &&
             change.current_level == change.pending_level);
      c_cross : cover (op_check && change.add && crossing && cross_needed);
      c_cross_merged : cover (op_check && change.add && crossing && !cross_needed);
      // A merged level outlives the version that set its price, so a false
      // cross is possible while the other side holds no more than
      // STP_LEVELS distinct prices
      c_cross_merged_few :
      cover (op_check && change.add && crossing && !cross_needed &&
             32'(other_prices) <= STP_LEVELS);
      c_emptied : cover (op_valid && op_commit && !change.add && commit_empty && !record_free);
    end
  end

endmodule
