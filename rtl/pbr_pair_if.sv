// =============================================================================
// pbr_pair_if.sv : exposure engine to pair table stage bus
// =============================================================================

interface pbr_pair_if;

  import pbr_pkg::*;

  localparam int unsigned WIDE_W = POS_W + 2;
  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  // Bucket read at c4
  logic                              lookup;
  logic        [ ACCOUNT_W-1:0]      lookup_account;
  logic        [     KEY_W-1:0]      lookup_sym_key;
  logic        [PAIR_BKT_W-1:0]      lookup_bucket0;
  logic        [PAIR_BKT_W-1:0]      lookup_bucket1;

  // Tag compare at c5, its valid read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ ACCOUNT_W-1:0]      tag_account;
  logic        [     KEY_W-1:0]      tag_sym_key;

  // Matches against the op in c8, registered in each stage
  logic        [  LAST:FIRST+1]      same_pair;
  logic        [  LAST:FIRST+1][1:0] same_bucket;

  // Op in c8
  logic                              op_active;
  logic        [ ACCOUNT_W-1:0]      op_account;
  logic        [     KEY_W-1:0]      op_sym_key;
  logic        [PAIR_BKT_W-1:0]      op_bucket0;
  logic        [PAIR_BKT_W-1:0]      op_bucket1;
  logic                              op_buy;
  logic                              op_load;
  logic signed [     POS_W-1:0]      op_position;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              op_release;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              commit;

  // Bounds and deltas made at c7
  logic                              check;
  logic                              stp_enable;
  logic                              need_pair;
  logic                              quantity_any;
  logic signed [    WIDE_W-1:0]      long_bound;
  logic signed [    WIDE_W-1:0]      short_bound;
  logic        [     POS_W-1:0]      delta_position;
  logic        [     POS_W-1:0]      delta_buys;
  logic        [     POS_W-1:0]      delta_sells;
  logic signed [    WIDE_W-1:0]      delta_long;
  logic signed [    WIDE_W-1:0]      delta_short;

  // Results for the op in c8
  logic                              long_fail;
  logic                              short_fail;
  logic                              full;
  logic                              found;
  logic signed [     POS_W-1:0]      position;
  logic        [     POS_W-1:0]      open_buys;
  logic        [     POS_W-1:0]      open_sells;
  logic                              load_ok;
  logic                              self_trade_fail;

  modport exposure(
      output lookup,
      output lookup_account,
      output lookup_sym_key,
      output lookup_bucket0,
      output lookup_bucket1,
      output tag_valid,
      output tag_account,
      output tag_sym_key,
      output same_pair,
      output same_bucket,
      output op_active,
      output op_account,
      output op_sym_key,
      output op_bucket0,
      output op_bucket1,
      output op_buy,
      output op_load,
      output op_position,
      output op_release,
      output commit,
      output check,
      output stp_enable,
      output need_pair,
      output quantity_any,
      output long_bound,
      output short_bound,
      output delta_position,
      output delta_buys,
      output delta_sells,
      output delta_long,
      output delta_short,
      input long_fail,
      input short_fail,
      input full,
      input found,
      input position,
      input open_buys,
      input open_sells,
      input load_ok,
      input self_trade_fail
  );

  modport pair_table(
      input lookup,
      input lookup_account,
      input lookup_sym_key,
      input lookup_bucket0,
      input lookup_bucket1,
      input tag_valid,
      input tag_account,
      input tag_sym_key,
      input same_pair,
      input same_bucket,
      input op_active,
      input op_account,
      input op_sym_key,
      input op_bucket0,
      input op_bucket1,
      input op_buy,
      input op_load,
      input op_position,
      input op_release,
      input commit,
      input check,
      input stp_enable,
      input need_pair,
      input quantity_any,
      input long_bound,
      input short_bound,
      input delta_position,
      input delta_buys,
      input delta_sells,
      input delta_long,
      input delta_short,
      output long_fail,
      output short_fail,
      output full,
      output found,
      output position,
      output open_buys,
      output open_sells,
      output load_ok,
      output self_trade_fail
  );

endinterface
