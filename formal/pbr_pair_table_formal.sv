// =============================================================================
// pbr_pair_table_formal.sv : pair table way ownership proof harness
// =============================================================================

module pbr_pair_table_formal
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,

    // Op entering c4
    input logic       op_valid,
    input logic       op_account,
    input logic [1:0] op_key,
    input logic       op_buy,
    input logic       op_load,

    // Free values of the op in c8
    input logic                    commit,
    input logic                    check,
    input logic                    need_pair,
    input logic                    quantity_any,
    input logic                    release_applied,
    input logic signed [POS_W-1:0] load_position,
    input wide_t                   long_bound,
    input wide_t                   short_bound,
    input logic        [POS_W-1:0] delta_position,
    input logic        [POS_W-1:0] delta_buys,
    input logic        [POS_W-1:0] delta_sells,
    input wide_t                   delta_long,
    input wide_t                   delta_short
);

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;
  localparam int unsigned SWEEP_CYCLES = PAIR_BUCKETS;

  // Eight pairs (one account bit, two key bits) over two buckets per bank
  typedef struct packed {
    logic       account;
    logic [1:0] key;
  } pair_t;

  function automatic logic [PAIR_BKT_W-1:0] bucket_of(input logic bank, input pair_t pair);
    return bank ? PAIR_BKT_W'(pair.key[1]) : PAIR_BKT_W'(pair.key[0] ^ pair.account);
  endfunction

  function automatic pair_t pair_of(input entry_t entry);
    pair_t pair;
    pair.account = entry.account[0];
    pair.key     = entry.sym_key[1:0];
    return pair;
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
  // Stage records from c4 to c8, as the exposure engine keeps them
  // ---------------------------------------------------------------------------
  logic  active[FIRST:LAST];
  pair_t pair  [FIRST:LAST];
  logic  buy   [FIRST:LAST];
  logic  load  [FIRST:LAST];

  always_comb begin
    active[FIRST] = armed & op_valid;
    pair[FIRST]   = '{account: op_account, key: op_key};
    buy[FIRST]    = op_buy;
    load[FIRST]   = op_load;
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      active[s] <= rst_n & active[s-1];
      pair[s]   <= pair[s-1];
      buy[s]    <= buy[s-1];
      load[s]   <= load[s-1];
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
  // Pair table
  // ---------------------------------------------------------------------------
  pbr_cfg_if cfg ();
  pbr_pair_if bus ();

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
    bus.op_buy         = buy[LAST];
    bus.op_load        = load[LAST];
    bus.op_position    = load_position;
    bus.op_release     = release_applied;
    bus.commit         = commit;
    bus.check          = check;
    bus.need_pair      = need_pair;
    bus.quantity_any   = quantity_any;
    bus.long_bound     = long_bound;
    bus.short_bound    = short_bound;
    bus.delta_position = delta_position;
    bus.delta_buys     = delta_buys;
    bus.delta_sells    = delta_sells;
    bus.delta_long     = delta_long;
    bus.delta_short    = delta_short;
  end

  // No op changes a self-trade level here, so the level table stays free
  // and the entries behave as without it
  cg_cost_t           cost;
  logic [LEVEL_W-1:0] stp_level;

  assign cost           = '0;
  assign bus.stp_enable = 1'b0;

  pbr_pair_table dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .bus      (bus),
      .cost     (cost),
      .stp_level(stp_level),
      .cfg      (cfg)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the ways, written where the RAMs are written
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    pair_t pair;
  } slot_t;

  slot_t  shadow  [2][PAIR_BUCKETS][PAIR_WAYS];
  slot_t  current [2][PAIR_BUCKETS][PAIR_WAYS];
  write_t write;
  pair_t  written;

  assign write   = dut.last_write;
  assign written = pair_of(write.entry);

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < PAIR_BUCKETS; i++) begin
        for (int w = 0; w < PAIR_WAYS; w++) begin
          if (sweeping && i == int'(phase) - 1) shadow[b][i][w] <= '0;
          else if (write.we && write.bank == 1'(b) && int'(write.bucket) == i &&
                   write.way == 2'(w)) begin
            shadow[b][i][w] <= '{valid: write.entry.valid, pair: written};
          end
        end
      end
    end
  end

  // The state that the op in c8 must see: the RAMs and the pending write
  always_comb begin
    current = shadow;
    if (write.we)
      current[write.bank][write.bucket][write.way] = '{valid: write.entry.valid, pair: written};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic  owner_kept;
  logic  single_way;
  logic  home_bucket;
  logic  free_empty;
  logic  found_right;
  logic  hit_right;
  logic  free_right;
  pair_t op_pair;
  logic  expect_found;

  assign op_pair = pair[LAST];

  always_comb begin
    slot_t target;
    target      = shadow[write.bank][write.bucket][write.way];
    owner_kept  = !(target.valid && target.pair != written);
    home_bucket = write.bucket == bucket_of(write.bank, written);
    single_way  = 1'b1;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < PAIR_WAYS; w++) begin
        slot_t other;
        other = shadow[b][bucket_of(1'(b), written)][w];
        if (!(b == int'(write.bank) && w == int'(write.way)) && other.valid &&
            other.pair == written) begin
          single_way = 1'b0;
        end
      end
    end
    free_empty = (write.entry.position == '0) && (write.entry.open_buys == '0) &&
        (write.entry.open_sells == '0);
  end

  always_comb begin
    expect_found = 1'b0;
    free_right   = 1'b1;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < PAIR_WAYS; w++) begin
        slot_t slot;
        slot = current[b][bucket_of(1'(b), op_pair)][w];
        if (slot.valid && slot.pair == op_pair) expect_found = 1'b1;
        if (dut.view.free[b][w] != !slot.valid) free_right = 1'b0;
      end
    end
    found_right = dut.view.hit == expect_found;
    hit_right = !dut.view.hit || (current[dut.view.bank][bucket_of(dut.view.bank, op_pair)][
                                  dut.view.way] == slot_t'{valid: 1'b1, pair: op_pair});
  end

  always_ff @(posedge clk) begin
    if (armed) begin
      // A write never takes a way that a live pair holds
      a_owner_kept : assert (!(write.we && write.entry.valid) || owner_kept);
      // A live pair sits in one way of its own buckets
      a_home_bucket : assert (!(write.we && write.entry.valid) || home_bucket);
      a_single_way : assert (!(write.we && write.entry.valid) || single_way);
      // An entry is freed only when empty
      a_free_empty : assert (!(write.we && !write.entry.valid) || free_empty);
      // The op in c8 finds its pair exactly when it is live, in the right way
      a_found : assert (!active[LAST] || found_right);
      a_hit_way : assert (!active[LAST] || hit_right);
      // and sees the free ways of its buckets as they are
      a_free_view : assert (!active[LAST] || free_right);

      // A way freed by one pair is taken by another
      c_reuse :
      cover (write.we && write.entry.valid && !shadow[write.bank][write.bucket][write.way].valid &&
                       shadow[write.bank][write.bucket][write.way].pair != written &&
                       shadow[write.bank][write.bucket][write.way].pair != '0);
      // An op meets the pending free of its own pair
      c_pending_free : cover (active[LAST] && write.we && !write.entry.valid && written == op_pair);
    end
  end

endmodule
