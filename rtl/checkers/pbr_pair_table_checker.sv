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

    // Op in c8
    input logic   op_active,
    input logic   op_release,
    input logic   commit,
    input view_t  view,
    input write_t pair_write,
    input write_t last_write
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

endmodule

bind pbr_pair_table pbr_pair_table_checker u_pbr_pair_table_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .active_tag (bus.tag_valid),
    .tag_account(bus.tag_account),
    .tag_sym_key(bus.tag_sym_key),
    .rdata      (rdata),
    .op_active  (bus.op_active),
    .op_release (bus.op_release),
    .commit     (bus.commit),
    .view       (view),
    .pair_write (pair_write),
    .last_write (last_write)
);
