// =============================================================================
// pbr_stp_table_formal.sv : self-trade level table pipeline proof harness
// =============================================================================

module pbr_stp_table_formal
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,

    // Op entering c4
    input logic               op_valid,
    input logic [        2:0] op_kind,
    input logic               op_order,
    input logic               op_account,
    input logic [        1:0] op_key,
    input logic               op_sell,
    input logic [PRICE_W-1:0] op_price,
    input logic               op_remove_new,

    // Free values of the op in c7 and c8
    input logic check,
    input logic commit,
    input logic stp_enable
);

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;
  localparam int unsigned SWEEP_CYCLES = PAIR_BUCKETS;
  localparam int unsigned ORDERS = 2;

  // Op kinds: a new order, a replace and the reports that end versions
  localparam logic [2:0] KIND_NEW = 3'd0;
  localparam logic [2:0] KIND_REPLACE = 3'd1;
  localparam logic [2:0] KIND_ACK_REPLACE = 3'd2;
  localparam logic [2:0] KIND_REJECT_REPLACE = 3'd3;
  localparam logic [2:0] KIND_REMOVE = 3'd4;

  // Eight pairs (one account bit, two key bits) over two buckets per bank
  typedef struct packed {
    logic       account;
    logic [1:0] key;
  } pair_t;

  function automatic logic [PAIR_BKT_W-1:0] bucket_of(input logic bank, input pair_t pair);
    return bank ? PAIR_BKT_W'(pair.key[1]) : PAIR_BKT_W'(pair.key[0] ^ pair.account);
  endfunction

  typedef struct packed {
    logic               live;
    pair_t              pair;
    logic               sell;
    logic [LEVEL_W-1:0] current_level;
    logic [PRICE_W-1:0] current_price;
    logic               pending;
    logic [LEVEL_W-1:0] pending_level;
    logic [PRICE_W-1:0] pending_price;
  } order_t;

  // At least as aggressive: priced at or above for a buy, at or below for a sell
  function automatic logic beyond(input logic sell, input logic [PRICE_W-1:0] level_price,
                                  input logic [PRICE_W-1:0] price);
    return sell ? level_price <= price : level_price >= price;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, then the init sweep, then ops
  // ---------------------------------------------------------------------------
  logic [2:0] phase = '0;
  logic       rst_n;
  logic       sweeping;
  logic       armed;

  always_ff @(posedge clk) begin
    if (phase != 3'(SWEEP_CYCLES + 1)) phase <= phase + 1'b1;
  end

  assign rst_n    = phase != '0;
  assign sweeping = (phase != '0) && (phase <= 3'(SWEEP_CYCLES));
  assign armed    = phase == 3'(SWEEP_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // Stage records from c4 to c8
  // ---------------------------------------------------------------------------
  logic                active    [FIRST:LAST];
  logic  [        2:0] kind      [FIRST:LAST];
  logic                order     [FIRST:LAST];
  pair_t               pair      [FIRST:LAST];
  logic                sell      [FIRST:LAST];
  logic  [PRICE_W-1:0] price     [FIRST:LAST];
  logic                remove_new[FIRST:LAST];

  always_comb begin
    active[FIRST]     = armed & op_valid;
    kind[FIRST]       = op_kind;
    order[FIRST]      = op_order;
    pair[FIRST]       = '{account: op_account, key: op_key};
    sell[FIRST]       = op_sell;
    price[FIRST]      = op_price;
    remove_new[FIRST] = op_remove_new;
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      active[s]     <= rst_n & active[s-1];
      kind[s]       <= kind[s-1];
      order[s]      <= order[s-1];
      pair[s]       <= pair[s-1];
      sell[s]       <= sell[s-1];
      price[s]      <= price[s-1];
      remove_new[s] <= remove_new[s-1];
    end
  end

  logic       same_pair  [FIRST+1:LAST];
  logic [1:0] same_bucket[FIRST+1:LAST];

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      same_pair[s] <= active[s-1] & active[LAST] & (pair[s-1] == pair[LAST]);
      for (int b = 0; b < 2; b++) begin
        same_bucket[s][b] <= active[s-1] & active[LAST] &
            (bucket_of(1'(b), pair[s-1]) == bucket_of(1'(b), pair[LAST]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Orders and their live versions
  // ---------------------------------------------------------------------------
  // Ops on one order are at least four slots apart, so an op finds its
  // order's state at c4 as it will be at c7.
  order_t orders[ORDERS];
  order_t target;
  logic in_flight;

  assign target = orders[op_order];

  always_comb begin
    in_flight = 1'b0;
    for (int s = FIRST + 1; s <= LAST; s++) begin
      if (active[s] && order[s] == op_order) in_flight = 1'b1;
    end
  end

  always_comb begin
    if (active[FIRST]) begin
      assume (!in_flight);
      assume (op_kind <= KIND_REMOVE);
      assume (!op_price[PRICE_W-1]);
      if (op_kind == KIND_NEW) begin
        assume (!target.live);
      end else begin
        assume (target.live);
        assume (pair[FIRST] == target.pair);
        assume (op_sell == target.sell);
      end
      if (op_kind == KIND_REPLACE) assume (!target.pending);
      if (op_kind == KIND_ACK_REPLACE || op_kind == KIND_REJECT_REPLACE) assume (target.pending);
    end
  end

  // ---------------------------------------------------------------------------
  // Level change at c7
  // ---------------------------------------------------------------------------
  cg_cost_t cost;
  order_t   changed;

  assign changed = orders[order[LAST-1]];

  always_comb begin
    cost = '0;
    cost.check = check;
    cost.stp.add = active[LAST-1] && (kind[LAST-1] == KIND_NEW || kind[LAST-1] == KIND_REPLACE);
    cost.stp.sell = sell[LAST-1];
    cost.stp.price = price[LAST-1];
    cost.stp.remove_current = active[LAST-1] &&
        (kind[LAST-1] == KIND_ACK_REPLACE || kind[LAST-1] == KIND_REMOVE);
    cost.stp.remove_pending = active[LAST-1] && (kind[LAST-1] == KIND_REJECT_REPLACE ||
        (kind[LAST-1] == KIND_ACK_REPLACE && remove_new[LAST-1]) ||
        (kind[LAST-1] == KIND_REMOVE && changed.pending));
    cost.stp.current_level = changed.current_level;
    cost.stp.pending_level = changed.pending_level;
  end

  // ---------------------------------------------------------------------------
  // Pair table with its level table
  // ---------------------------------------------------------------------------
  // Quantities stay 0, so an entry is held only by its level counts.
  pbr_cfg_if cfg ();
  pbr_pair_if bus ();

  logic [LEVEL_W-1:0] stp_level;
  logic               order_op;
  logic               reporting;

  assign order_op  = kind[LAST] == KIND_NEW || kind[LAST] == KIND_REPLACE;
  assign reporting = active[LAST] && !order_op;

  always_comb begin
    cfg.valid      = 1'b0;
    cfg.table_id   = CFG_NONE;
    cfg.index      = '0;
    cfg.data       = '0;
    cfg.sweep      = sweeping;
    cfg.sweep_addr = SWEEP_W'(phase - 1'b1);
  end

  always_comb begin
    bus.lookup         = active[FIRST];
    bus.lookup_account = ACCOUNT_W'(pair[FIRST].account);
    bus.lookup_sym_key = KEY_W'(pair[FIRST].key);
    bus.lookup_bucket0 = bucket_of(1'b0, pair[FIRST]);
    bus.lookup_bucket1 = bucket_of(1'b1, pair[FIRST]);
    bus.tag_valid      = active[FIRST+1];
    bus.tag_account    = ACCOUNT_W'(pair[FIRST+1].account);
    bus.tag_sym_key    = KEY_W'(pair[FIRST+1].key);
    for (int s = FIRST + 1; s <= LAST; s++) begin
      bus.same_pair[s]   = same_pair[s];
      bus.same_bucket[s] = same_bucket[s];
    end
    bus.op_active      = active[LAST];
    bus.op_account     = ACCOUNT_W'(pair[LAST].account);
    bus.op_sym_key     = KEY_W'(pair[LAST].key);
    bus.op_bucket0     = bucket_of(1'b0, pair[LAST]);
    bus.op_bucket1     = bucket_of(1'b1, pair[LAST]);
    bus.op_buy         = !sell[LAST];
    bus.op_load        = 1'b0;
    bus.op_position    = '0;
    bus.op_release     = 1'b0;
    bus.commit         = commit;
    bus.check          = 1'b0;
    bus.stp_enable     = stp_enable;
    bus.need_pair      = active[LAST] && kind[LAST] == KIND_NEW;
    bus.quantity_any   = 1'b0;
    bus.long_bound     = '0;
    bus.short_bound    = '0;
    bus.delta_position = '0;
    bus.delta_buys     = '0;
    bus.delta_sells    = '0;
    bus.delta_long     = '0;
    bus.delta_short    = '0;
  end

  // Reports always commit, and an order commits only with a pair entry
  always_comb begin
    if (reporting) assume (commit);
    if (bus.full) assume (!commit);
  end

  pbr_pair_table dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .cost     (cost),
      .stp_level(stp_level),
      .cfg      (cfg)
  );

  // ---------------------------------------------------------------------------
  // Order state after each op, at c8
  // ---------------------------------------------------------------------------
  logic   applied;
  order_t own;

  assign applied = active[LAST] & commit;
  assign own     = orders[order[LAST]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < ORDERS; o++) begin
        orders[o].live    <= 1'b0;
        orders[o].pending <= 1'b0;
      end
    end else if (applied) begin
      case (kind[LAST])
        KIND_NEW: begin
          orders[order[LAST]] <= '{
              live: 1'b1,
              pair: pair[LAST],
              sell: sell[LAST],
              current_level: stp_level,
              current_price: price[LAST],
              pending: 1'b0,
              pending_level: '0,
              pending_price: '0
          };
        end
        KIND_REPLACE: begin
          orders[order[LAST]].pending       <= 1'b1;
          orders[order[LAST]].pending_level <= stp_level;
          orders[order[LAST]].pending_price <= price[LAST];
        end
        KIND_ACK_REPLACE: begin
          orders[order[LAST]].pending       <= 1'b0;
          orders[order[LAST]].current_level <= own.pending_level;
          orders[order[LAST]].current_price <= own.pending_price;
          if (remove_new[LAST]) orders[order[LAST]].live <= 1'b0;
        end
        KIND_REJECT_REPLACE: orders[order[LAST]].pending <= 1'b0;
        default: begin
          orders[order[LAST]].live    <= 1'b0;
          orders[order[LAST]].pending <= 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The op in c8 sees the versions left by every older op. Its pair is
  // found while an order holds it, and a checked add crossing a live
  // version of another order is flagged.
  logic  pair_held;
  logic  cross_needed;
  logic  check_q;
  pair_t op_pair;

  assign op_pair = pair[LAST];

  always_ff @(posedge clk) check_q <= check;

  always_comb begin
    pair_held    = 1'b0;
    cross_needed = 1'b0;
    for (int o = 0; o < ORDERS; o++) begin
      if (orders[o].live && orders[o].pair == op_pair) begin
        pair_held = 1'b1;
        if (orders[o].sell != sell[LAST]) begin
          if (beyond(sell[LAST], price[LAST], orders[o].current_price)) cross_needed = 1'b1;
          if (orders[o].pending && beyond(sell[LAST], price[LAST], orders[o].pending_price)) begin
            cross_needed = 1'b1;
          end
        end
      end
    end
  end

  // At c9 the written record holds, for the pair of the op, a count of the
  // live versions per level and a price beyond each of them
  logic    written_we;
  levels_t written;
  pair_t   written_pair;
  logic    counts_right;
  logic    prices_right;
  logic    freed_right;

  assign written_we = dut.last_write.we;
  assign written    = dut.g_levels.u_levels.last_levels;

  always_ff @(posedge clk) written_pair <= op_pair;

  always_comb begin
    counts_right = 1'b1;
    prices_right = 1'b1;
    freed_right  = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < LEVELS; l++) begin
        logic [LEVEL_COUNT_W-1:0] members;
        members = '0;
        for (int o = 0; o < ORDERS; o++) begin
          if (orders[o].live && orders[o].pair == written_pair && orders[o].sell == 1'(s)) begin
            if (orders[o].current_level == LEVEL_W'(l)) begin
              members = members + 1'b1;
              if (!beyond(1'(s), written[s][l].price, orders[o].current_price)) begin
                prices_right = 1'b0;
              end
            end
            if (orders[o].pending && orders[o].pending_level == LEVEL_W'(l)) begin
              members = members + 1'b1;
              if (!beyond(1'(s), written[s][l].price, orders[o].pending_price)) begin
                prices_right = 1'b0;
              end
            end
          end
        end
        if (written[s][l].count != members) counts_right = 1'b0;
      end
    end
    for (int o = 0; o < ORDERS; o++) begin
      if (orders[o].live && orders[o].pair == written_pair && !dut.last_write.entry.valid) begin
        freed_right = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (armed) begin
      a_pair_found : assert (!(active[LAST] && pair_held) || dut.view.hit);
      a_cross_sound :
      assert (!(active[LAST] && stp_enable && check_q && order_op && cross_needed) ||
              bus.self_trade_fail);
      a_written_count : assert (!written_we || counts_right);
      a_written_price : assert (!written_we || prices_right);
      a_freed_empty : assert (!written_we || freed_right);
    end
  end

endmodule
