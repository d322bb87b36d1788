// =============================================================================
// pbr_stp_checker.sv : self-trade level table assertions
// =============================================================================

module pbr_stp_checker
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Op in c7
    input logic        check,
    input stp_change_t change,

    // Op in c8
    input logic               op_active,
    input logic               commit,
    input logic               crossing,
    input logic [LEVEL_W-1:0] level,
    input logic               empty,

    // Level record and pair entry written at c9
    input logic                     write_we,
    input logic                     write_bank,
    input logic    [           1:0] write_way,
    input logic    [PAIR_BKT_W-1:0] write_bucket,
    input levels_t                  written,
    input logic                     entry_valid
);

  // ---------------------------------------------------------------------------
  // Op carried to c9
  // ---------------------------------------------------------------------------
  logic                      check_q;
  stp_change_t               change_q;
  logic                      active_q;
  logic                      commit_q;
  logic                      check_qq;
  stp_change_t               change_qq;
  logic                      crossing_q;
  logic        [LEVEL_W-1:0] level_q;
  logic                      empty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= op_active;
    end
    check_q    <= check;
    change_q   <= change;
    commit_q   <= commit;
    check_qq   <= check_q;
    change_qq  <= change_q;
    crossing_q <= crossing;
    level_q    <= level;
    empty_q    <= empty;
  end

  // ---------------------------------------------------------------------------
  // Shadow of every slot's levels, updated in op order at c9
  // ---------------------------------------------------------------------------
  // Each level keeps, beside its count and price, the most aggressive price
  // added since it was last free. Removals name a level and not a version, so
  // that bound stands in for the prices of the members still counted. A slot
  // is all free until its first write after reset.
  typedef struct packed {
    logic [PRICE_W-1:0]       price;
    logic [PRICE_W-1:0]       bound;
    logic [LEVEL_COUNT_W-1:0] count;
  } shadow_level_t;

  typedef shadow_level_t [LEVELS-1:0] shadow_side_t;
  typedef shadow_side_t [1:0] shadow_record_t;

  shadow_record_t shadow[BANKS][PAIR_BUCKETS][PAIR_WAYS];
  logic           known [BANKS][PAIR_BUCKETS][PAIR_WAYS];

  // At least as aggressive: priced at or above for a buy, at or below for a sell
  function automatic logic beyond(input logic sell, input logic [PRICE_W-1:0] level_price,
                                  input logic [PRICE_W-1:0] price);
    return sell ? level_price <= price : level_price >= price;
  endfunction

  // An op that writes no pair entry holds no pair, and one that allocates
  // finds the freed slot all free
  logic                         op_sell;
  logic           [PRICE_W-1:0] op_price;
  shadow_record_t               old_record;
  shadow_side_t                 own;
  shadow_side_t                 other;

  assign op_sell  = change_qq.sell;
  assign op_price = change_qq.price;

  always_comb begin
    old_record = '0;
    if (write_we && known[write_bank][write_bucket][write_way]) begin
      old_record = shadow[write_bank][write_bucket][write_way];
    end
  end

  assign own   = old_record[op_sell];
  assign other = old_record[!op_sell];

  // ---------------------------------------------------------------------------
  // Level of the add, by the rule
  // ---------------------------------------------------------------------------
  logic               found_exact;
  logic               found_free;
  logic               found_join;
  logic [LEVEL_W-1:0] exact_level;
  logic [LEVEL_W-1:0] free_level;
  logic [LEVEL_W-1:0] join_level;
  logic [LEVEL_W-1:0] outer_level;
  logic [LEVEL_W-1:0] rule_level;
  logic               rule_sets_price;

  always_comb begin
    found_exact = 1'b0;
    found_free  = 1'b0;
    found_join  = 1'b0;
    exact_level = '0;
    free_level  = '0;
    join_level  = '0;
    outer_level = '0;

    // Exact price, else the lowest free level
    for (int l = LEVELS - 1; l >= 0; l--) begin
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
    for (int l = 0; l < LEVELS; l++) begin
      if (beyond(
              op_sell, own[l].price, op_price
          ) && (!found_join || !beyond(
              op_sell, own[l].price, own[join_level].price
          ))) begin
        found_join = 1'b1;
        join_level = LEVEL_W'(l);
      end
      if (!beyond(op_sell, own[outer_level].price, own[l].price)) outer_level = LEVEL_W'(l);
    end

    if (found_exact) begin
      rule_level      = exact_level;
      rule_sets_price = 1'b0;
    end else if (found_free) begin
      rule_level      = free_level;
      rule_sets_price = 1'b1;
    end else if (found_join) begin
      rule_level      = join_level;
      rule_sets_price = 1'b0;
    end else begin
      rule_level      = outer_level;
      rule_sets_price = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record after the op
  // ---------------------------------------------------------------------------
  // The add follows the level that the design gave, so the counts keep
  // matching the index that the book stores.
  logic           adding;
  logic           removing;
  logic           removal_counted;
  logic           new_free;
  logic           cross_expected;
  shadow_side_t   own_after;
  shadow_record_t new_record;

  assign adding   = active_q & commit_q & change_qq.add;
  assign removing = active_q & (change_qq.remove_current | change_qq.remove_pending);

  always_comb begin
    own_after = own;
    removal_counted = 1'b1;
    for (int l = 0; l < LEVELS; l++) begin
      logic [LEVEL_COUNT_W-1:0] removed;
      removed = LEVEL_COUNT_W'(change_qq.remove_current && change_qq.current_level == LEVEL_W'(l))
          + LEVEL_COUNT_W'(change_qq.remove_pending && change_qq.pending_level == LEVEL_W'(l));
      if (removed > own[l].count) removal_counted = 1'b0;
      if (removing) own_after[l].count = own[l].count - removed;
    end
    if (adding && 32'(level_q) < LEVELS) begin
      if (rule_sets_price) own_after[level_q].price = op_price;
      if (own[level_q].count == '0 || beyond(op_sell, op_price, own[level_q].bound)) begin
        own_after[level_q].bound = op_price;
      end
      own_after[level_q].count = own_after[level_q].count + 1'b1;
    end

    new_record          = old_record;
    new_record[op_sell] = own_after;

    new_free            = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (new_record[s][l].count != '0) new_free = 1'b0;
      end
    end

    // A buy at P crosses a sell level at Q <= P, and a sell a buy level at Q >= P
    cross_expected = 1'b0;
    for (int l = 0; l < LEVELS; l++) begin
      if (other[l].count != '0 && beyond(op_sell, op_price, other[l].price)) begin
        cross_expected = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < PAIR_BUCKETS; i++) begin
          for (int w = 0; w < PAIR_WAYS; w++) known[b][i][w] <= 1'b0;
        end
      end
    end else if (write_we) begin
      known[write_bank][write_bucket][write_way]  <= 1'b1;
      shadow[write_bank][write_bucket][write_way] <= new_record;
    end
  end

  // ---------------------------------------------------------------------------
  // Op checks
  // ---------------------------------------------------------------------------
  // A removal names a level that counts the version, on a pair that is written
  a_remove_written :
  assert property (@(posedge clk) disable iff (!rst_n) removing |-> write_we);

  a_remove_counted :
  assert property (@(posedge clk) disable iff (!rst_n) removing |-> removal_counted);

  // Every add lands in the level that the rule gives
  a_add_written :
  assert property (@(posedge clk) disable iff (!rst_n) adding |-> write_we);

  a_add_range :
  assert property (@(posedge clk) disable iff (!rst_n) adding |-> 32'(level_q) < LEVELS);

  a_add_level :
  assert property (@(posedge clk) disable iff (!rst_n) adding |-> level_q == rule_level);

  // The crossing test sees every level in use on the other side
  a_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && check_qq && change_qq.add |-> crossing_q == cross_expected);

  // The empty flag of the committed outcome that is written
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && commit_q && write_we |-> empty_q == new_free);

  // A pair entry is never freed while a level counts a version
  a_free_levels :
  assert property (@(posedge clk) disable iff (!rst_n) write_we && !entry_valid |-> new_free);

  // ---------------------------------------------------------------------------
  // Written record
  // ---------------------------------------------------------------------------
  logic counts_right;
  logic prices_right;
  logic bounds_right;

  always_comb begin
    counts_right = 1'b1;
    prices_right = 1'b1;
    bounds_right = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (written[s][l].count != new_record[s][l].count) counts_right = 1'b0;
        if (new_record[s][l].count != '0) begin
          if (written[s][l].price != new_record[s][l].price) prices_right = 1'b0;
          if (!beyond(1'(s), written[s][l].price, new_record[s][l].bound)) bounds_right = 1'b0;
        end
      end
    end
  end

  // Every level counts exactly the live versions that hold its index
  a_level_count :
  assert property (@(posedge clk) disable iff (!rst_n) write_we |-> counts_right);

  // and is at least as aggressive as each of them
  a_level_price :
  assert property (@(posedge clk) disable iff (!rst_n) write_we |-> bounds_right);

  a_level_rule_price :
  assert property (@(posedge clk) disable iff (!rst_n) write_we |-> prices_right);

endmodule

// The pair entry's valid bit is taken from the enclosing pair table, because
// the level table sees only the address of the write.
bind pbr_stp_levels pbr_stp_checker u_pbr_stp_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .check       (check),
    .change      (change),
    .op_active   (op_active),
    .commit      (commit),
    .crossing    (previous_commit ? crosses_q[1] : crosses_q[0]),
    .level       (stp_level),
    .empty       (commit_empty),
    .write_we    (write_we),
    .write_bank  (write_bank),
    .write_way   (write_way),
    .write_bucket(write_bucket),
    .written     (last_levels),
    .entry_valid (pbr_pair_table.last_write.entry.valid)
);
