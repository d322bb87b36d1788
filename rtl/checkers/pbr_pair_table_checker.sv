// =============================================================================
// pbr_pair_table_checker.sv : pair table worst case and ownership assertions
// =============================================================================

module pbr_pair_table_checker
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Op in c5, after the bucket read
    input logic                   active_tag,
    input logic   [ACCOUNT_W-1:0] tag_account,
    input logic   [    KEY_W-1:0] tag_sym_key,
    input entry_t                 rdata      [2][PAIR_WAYS],

    // Init sweep of one bucket
    input logic                  sweep,
    input logic [PAIR_BKT_W-1:0] sweep_bucket,

    // Op in c8
    input logic                    op_active,
    input logic   [ ACCOUNT_W-1:0] op_account,
    input logic   [     KEY_W-1:0] op_sym_key,
    input logic   [PAIR_BKT_W-1:0] op_bucket0,
    input logic   [PAIR_BKT_W-1:0] op_bucket1,
    input logic                    op_release,
    input logic                    commit,
    // Records carry fields that these checks do not read
    /* verilator lint_off UNUSEDSIGNAL */
    input view_t                   view,
    input write_t                  pair_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input write_t                  last_write
);

  localparam int unsigned SLOTS = BANKS * PAIR_WAYS;

  // ---------------------------------------------------------------------------
  // Worst cases carried with each write
  // ---------------------------------------------------------------------------
  wide_t write_long;
  wide_t write_short;
  wide_t last_long;
  wide_t last_short;

  always_comb begin
    write_long = wide_t'(pair_write.entry.position) + wide_t'({1'b0, pair_write.entry.open_buys});
    write_short = wide_t'({1'b0, pair_write.entry.open_sells}) - wide_t'(pair_write.entry.position);
    last_long = wide_t'(last_write.entry.position) + wide_t'({1'b0, last_write.entry.open_buys});
    last_short = wide_t'({1'b0, last_write.entry.open_sells}) - wide_t'(last_write.entry.position);
  end

  a_write_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_write.we |-> pair_write.worst_long == write_long);

  a_write_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_write.we |-> pair_write.worst_short == write_short);

  a_last_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_write.we |-> last_write.worst_long == last_long);

  a_last_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_write.we |-> last_write.worst_short == last_short);

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  logic applied_release;

  assign applied_release = op_active & commit & op_release;

  a_release_hit :
  assert property (@(posedge clk) disable iff (!rst_n) applied_release |-> view.hit);

  a_release_buys :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_release && pair_write.we |-> pair_write.entry.open_buys <= view.open_buys);

  a_release_sells :
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_release && pair_write.we |-> pair_write.entry.open_sells <= view.open_sells);

  // ---------------------------------------------------------------------------
  // Ownership of ways
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] key_hits;
  logic             write_empty;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < PAIR_WAYS; w++) begin : g_way
      assign key_hits[b*PAIR_WAYS+w] = rdata[b][w].valid &
          (rdata[b][w].account == tag_account) & (rdata[b][w].sym_key == tag_sym_key);
    end
  end

  assign write_empty = (pair_write.entry.position == '0) & (pair_write.entry.open_buys == '0) &
      (pair_write.entry.open_sells == '0);

  // One way per pair key across both candidate buckets
  a_single_way :
  assert property (@(posedge clk) disable iff (!rst_n) active_tag |-> $onehot0(key_hits));

  // Entries are freed only when empty
  a_free_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_write.we && !pair_write.entry.valid |-> write_empty);

  // A forwarded hit never points at a free way
  a_hit_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) !(view.hit && view.free[view.bank][view.way]));

  // A new pair takes a free way
  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_write.we && !view.hit |-> view.free[pair_write.bank][pair_write.way]);

  // ---------------------------------------------------------------------------
  // Shadow of the ways, written where the RAMs are written
  // ---------------------------------------------------------------------------
  // A way is known once the sweep or a write has set it, so the checks below
  // skip ways whose RAM word is still the random start state.
  typedef struct packed {
    logic                 known;
    logic                 valid;
    logic [ACCOUNT_W-1:0] account;
    logic [KEY_W-1:0]     sym_key;
  } slot_t;

  slot_t                                  shadow       [BANKS][PAIR_BUCKETS][PAIR_WAYS];
  logic  [PAIR_BKT_W-1:0]                 other_bucket;
  logic  [     BANKS-1:0][PAIR_BKT_W-1:0] op_buckets;
  slot_t                                  written;

  assign op_buckets = {op_bucket1, op_bucket0};
  assign written = '{
          known: 1'b1,
          valid: last_write.entry.valid,
          account: last_write.entry.account,
          sym_key: last_write.entry.sym_key
      };

  // The other bank's bucket of the pair being written, taken from its op
  always_ff @(posedge clk) begin
    other_bucket <= pair_write.bank ? op_bucket0 : op_bucket1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < PAIR_BUCKETS; i++) begin
          for (int w = 0; w < PAIR_WAYS; w++) shadow[b][i][w].known <= 1'b0;
        end
      end
    end else if (sweep) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < PAIR_WAYS; w++)
        shadow[b][sweep_bucket][w] <= '{known: 1'b1, default: '0};
      end
    end else if (last_write.we) begin
      shadow[last_write.bank][last_write.bucket][last_write.way] <= written;
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership at the RAM write
  // ---------------------------------------------------------------------------
  slot_t target;
  logic  owner_kept;
  logic  single_way;

  function automatic logic same_pair(input slot_t slot, input logic [ACCOUNT_W-1:0] account,
                                     input logic [KEY_W-1:0] sym_key);
    return slot.known & slot.valid & (slot.account == account) & (slot.sym_key == sym_key);
  endfunction

  always_comb begin
    target = shadow[last_write.bank][last_write.bucket][last_write.way];
    owner_kept = !(target.known && target.valid &&
                   (target.account != written.account || target.sym_key != written.sym_key));
    single_way = 1'b1;
    for (int w = 0; w < PAIR_WAYS; w++) begin
      if (w != int'(last_write.way) && same_pair(
              shadow[last_write.bank][last_write.bucket][w], written.account, written.sym_key
          )) begin
        single_way = 1'b0;
      end
      if (same_pair(
              shadow[!last_write.bank][other_bucket][w], written.account, written.sym_key
          )) begin
        single_way = 1'b0;
      end
    end
  end

  // A write never takes a way that another live pair holds
  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_write.we && last_write.entry.valid |-> owner_kept);

  // A live pair sits in one way of its two buckets
  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_write.we && last_write.entry.valid |-> single_way);

  // ---------------------------------------------------------------------------
  // View of the op in c8 against the RAMs and the pending write
  // ---------------------------------------------------------------------------
  logic all_known;
  logic expect_found;
  logic free_right;
  logic hit_right;

  always_comb begin
    all_known    = 1'b1;
    expect_found = 1'b0;
    free_right   = 1'b1;
    hit_right    = !view.hit;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < PAIR_WAYS; w++) begin
        slot_t slot;
        slot = shadow[b][op_buckets[b]][w];
        if (last_write.we && last_write.bank == 1'(b) && last_write.bucket == op_buckets[b] &&
            last_write.way == 2'(w)) begin
          slot = written;
        end
        all_known = all_known & slot.known;
        if (same_pair(slot, op_account, op_sym_key)) begin
          expect_found = 1'b1;
          if (view.hit && view.bank == 1'(b) && view.way == 2'(w)) hit_right = 1'b1;
        end
        if (view.free[b][w] == (slot.known & slot.valid)) free_right = 1'b0;
      end
    end
  end

  // The op finds its pair exactly when it is live, in the way that holds it
  a_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_active && all_known |-> view.hit == expect_found);

  a_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) op_active && all_known |-> hit_right);

  // and sees the free ways of its buckets as they are
  a_free_view :
  assert property (@(posedge clk) disable iff (!rst_n) op_active && all_known |-> free_right);

  // Without the commit only a live entry is written back, and it is never
  // empty, because the op that empties an entry frees it
  a_hold_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_write.we && !commit |-> view.hit &&
      (view.position != '0 || view.open_buys != '0 || view.open_sells != '0));

endmodule

bind pbr_pair_table pbr_pair_table_checker u_pbr_pair_table_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .active_tag  (bus.tag_valid),
    .tag_account (bus.tag_account),
    .tag_sym_key (bus.tag_sym_key),
    .rdata       (rdata),
    .sweep       (sweep_pair),
    .sweep_bucket(sweep_bucket),
    .op_active   (bus.op_active),
    .op_account  (bus.op_account),
    .op_sym_key  (bus.op_sym_key),
    .op_bucket0  (bus.op_bucket0),
    .op_bucket1  (bus.op_bucket1),
    .op_release  (bus.op_release),
    .commit      (bus.commit),
    .view        (view),
    .pair_write  (pair_write),
    .last_write  (last_write)
);
