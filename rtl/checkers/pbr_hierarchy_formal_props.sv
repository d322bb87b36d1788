// =============================================================================
// pbr_hierarchy_formal_props.sv : firm and trader reserved notional twins
// =============================================================================

module pbr_hierarchy_formal_props
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Whole records come in, and only the fields that choose the levels and
    // change them are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      op_valid,
    input op_t       op,
    input logic      key_valid,
    input cg_key_t   key,
    input ctl_kind_e key_ctl,
    input cg_cost_t  cost,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      commit,

    input logic      [    FIRM_W-1:0] level_firm,
    input logic      [  TRADER_W-1:0] level_trader,
    input hier_map_t                  level_credit_fail,
    input logic      [NOTIONAL_W-1:0] level_reserved,

    input logic                        cfg_sweep,
    input logic       [   SWEEP_W-1:0] cfg_sweep_addr,
    input logic                        cfg_valid,
    input cfg_table_e                  cfg_table_id,
    input logic       [          31:0] cfg_index,
    // Only the limit and firm fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [CFG_DATA_W-1:0] cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Reserved notional seen by the op in c8, and the last write of each level
    input logic [NOTIONAL_W-1:0] trader_reserved,
    input logic [NOTIONAL_W-1:0] firm_reserved,
    input logic                  trader_last_we,
    input logic [  TRADER_W-1:0] trader_last_index,
    input logic [NOTIONAL_W-1:0] trader_last_reserved,
    input logic                  firm_last_we,
    input logic [    FIRM_W-1:0] firm_last_index,
    input logic [NOTIONAL_W-1:0] firm_last_reserved
);

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;
  localparam logic [96:0] NOTIONAL_MAX = (97'(1) << NOTIONAL_W) - 97'(1);

  typedef logic [NOTIONAL_W-1:0] notional_t;

  // ---------------------------------------------------------------------------
  // Tables as committed
  // ---------------------------------------------------------------------------
  // Armed once the init sweep after reset has ended
  logic      swept;
  notional_t cfg_value;
  logic      [FIRM_W-1:0] firm_map     [N_ACCOUNTS];
  notional_t              trader_limit [ N_TRADERS];
  notional_t              firm_limit   [   N_FIRMS];

  assign cfg_value = ({1'b0, cfg_data[95:0]} > NOTIONAL_MAX) ? '1 : cfg_data[NOTIONAL_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) swept <= 1'b0;
    else if ($fell(cfg_sweep)) swept <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (cfg_sweep) begin
      if (32'(cfg_sweep_addr) < N_ACCOUNTS) firm_map[ACCOUNT_W'(cfg_sweep_addr)] <= '0;
      if (32'(cfg_sweep_addr) < N_TRADERS) trader_limit[TRADER_W'(cfg_sweep_addr)] <= '0;
      if (32'(cfg_sweep_addr) < N_FIRMS) firm_limit[FIRM_W'(cfg_sweep_addr)] <= '0;
    end else if (cfg_valid) begin
      if (cfg_table_id == CFG_ACCOUNT_FIRM && cfg_index < N_ACCOUNTS)
        firm_map[ACCOUNT_W'(cfg_index)] <= cfg_data[256+:FIRM_W];
      if (cfg_table_id == CFG_TRADER_RISK && cfg_index < N_TRADERS)
        trader_limit[TRADER_W'(cfg_index)] <= cfg_value;
      if (cfg_table_id == CFG_FIRM_RISK && cfg_index < N_FIRMS)
        firm_limit[FIRM_W'(cfg_index)] <= cfg_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Levels that the op names, from c2 to c8
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                read_trader;
    logic                read_firm;
    logic                names_firm;
    logic                names_trader;
    logic [FIRM_W-1:0]   firm;
    logic [TRADER_W-1:0] trader;
    notional_t           firm_limit;
    notional_t           trader_limit;
  } stage_t;

  logic                     valid3;
  logic                     valid4;
  logic      [  TRADER_W-1:0] trader3;
  logic      [  TRADER_W-1:0] trader4;
  logic      [    FIRM_W-1:0] firm3;
  logic      [    FIRM_W-1:0] firm4;
  logic      [    FIRM_W-1:0] mapped3;
  logic      [    FIRM_W-1:0] mapped4;
  logic                       new3;
  logic                       new4;
  stage_t                     chosen4;
  logic                       valid_at     [FIRST+1:LAST];
  stage_t                     stage_at     [FIRST+1:LAST];
  notional_t                  cost8;
  notional_t                  release8;
  logic                       check8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else begin
      valid3 <= op_valid;
      valid4 <= valid3;
    end
    new3    <= op.kind == OP_NEW;
    new4    <= new3;
    trader3 <= op.trader;
    trader4 <= trader3;
    firm3   <= op.firm;
    firm4   <= firm3;
    mapped3 <= firm_map[op.account];
    mapped4 <= mapped3;
  end

  always_comb begin
    chosen4             = '0;
    chosen4.read_trader = key_ctl == CTL_READ_TRADER;
    chosen4.read_firm   = key_ctl == CTL_READ_FIRM;
    if (new4) begin
      chosen4.firm   = mapped4;
      chosen4.trader = trader4;
    end else if (chosen4.read_trader || chosen4.read_firm) begin
      chosen4.firm   = firm4;
      chosen4.trader = trader4;
    end else begin
      chosen4.firm   = key.firm;
      chosen4.trader = key.trader;
    end
    chosen4.names_firm = key_valid && (key.active || chosen4.read_firm) &&
        32'(chosen4.firm) < N_FIRMS;
    chosen4.names_trader = key_valid && (key.active || chosen4.read_trader) &&
        32'(chosen4.trader) < N_TRADERS;
    if (chosen4.names_firm) chosen4.firm_limit = firm_limit[chosen4.firm];
    if (chosen4.names_trader) chosen4.trader_limit = trader_limit[chosen4.trader];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = FIRST + 1; s <= LAST; s++) valid_at[s] <= 1'b0;
    end else begin
      valid_at[FIRST+1] <= key_valid;
      for (int s = FIRST + 2; s <= LAST; s++) valid_at[s] <= valid_at[s-1];
    end
    stage_at[FIRST+1] <= chosen4;
    for (int s = FIRST + 2; s <= LAST; s++) stage_at[s] <= stage_at[s-1];
    cost8    <= cost.cost;
    check8   <= cost.check;
    release8 <= cost.release_valid ? cost.release_notional : '0;
  end

  // ---------------------------------------------------------------------------
  // Abstract reserved notional per level
  // ---------------------------------------------------------------------------
  notional_t trader_total[N_TRADERS];
  notional_t firm_total  [  N_FIRMS];
  stage_t    op8;
  logic      commit8;

  assign op8     = stage_at[LAST];
  assign commit8 = valid_at[LAST] && commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < N_TRADERS; t++) trader_total[t] <= '0;
      for (int f = 0; f < N_FIRMS; f++) firm_total[f] <= '0;
    end else begin
      if (commit8 && op8.names_trader)
        trader_total[op8.trader] <= trader_total[op8.trader] + cost8 - release8;
      if (commit8 && op8.names_firm) firm_total[op8.firm] <= firm_total[op8.firm] + cost8 - release8;
    end
  end

  function automatic logic over(input notional_t reserved, input notional_t limit);
    return cost8 != '0 && ({1'b0, reserved} + {1'b0, cost8} > {1'b0, limit});
  endfunction

  logic trader_over;
  logic firm_over;

  assign trader_over = over(trader_total[op8.trader], op8.trader_limit);
  assign firm_over   = over(firm_total[op8.firm], op8.firm_limit);

  // ---------------------------------------------------------------------------
  // Entries that the op and the last writes touch
  // ---------------------------------------------------------------------------
  // The totals at the op's levels and at the last written indices are
  // registered with the values compared with them, and the twins that read
  // them are asserted a cycle later, because Verilator copies every array
  // that an assertion reads at each clock edge
  logic      swept9;
  logic      valid9;
  stage_t    op9;
  logic      check9;
  logic      trader_over9;
  logic      firm_over9;
  notional_t trader_total9;
  notional_t firm_total9;
  notional_t trader_reserved9;
  notional_t firm_reserved9;
  notional_t level_reserved9;
  hier_map_t credit_fail9;
  logic      trader_last_we9;
  logic      firm_last_we9;
  notional_t trader_last_reserved9;
  notional_t firm_last_reserved9;
  notional_t trader_last_total9;
  notional_t firm_last_total9;

  always_ff @(posedge clk) begin
    swept9                <= rst_n && swept;
    valid9                <= valid_at[LAST];
    op9                   <= op8;
    check9                <= check8;
    trader_over9          <= trader_over;
    firm_over9            <= firm_over;
    trader_total9         <= trader_total[op8.trader];
    firm_total9           <= firm_total[op8.firm];
    trader_reserved9      <= trader_reserved;
    firm_reserved9        <= firm_reserved;
    level_reserved9       <= level_reserved;
    credit_fail9          <= level_credit_fail;
    trader_last_we9       <= trader_last_we;
    firm_last_we9         <= firm_last_we;
    trader_last_reserved9 <= trader_last_reserved;
    firm_last_reserved9   <= firm_last_reserved;
    trader_last_total9    <= trader_total[trader_last_index];
    firm_last_total9      <= firm_total[firm_last_index];
  end

  // ---------------------------------------------------------------------------
  // Twins of the proved properties
  // ---------------------------------------------------------------------------
  a_level_firm :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && valid_at[FIRST+1] |-> level_firm == stage_at[FIRST+1].firm);

  a_level_trader :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && valid_at[FIRST+1] |-> level_trader == stage_at[FIRST+1].trader);

  a_trader_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && valid9 && op9.names_trader |-> trader_reserved9 == trader_total9);

  a_firm_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && valid9 && op9.names_firm |-> firm_reserved9 == firm_total9);

  a_trader_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 |-> credit_fail9[HIER_TRADER] ==
      (valid9 && op9.names_trader && check9 && trader_over9));

  a_firm_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 |-> credit_fail9[HIER_FIRM] ==
      (valid9 && op9.names_firm && check9 && firm_over9));

  a_trader_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && valid9 && op9.read_trader && op9.names_trader |-> level_reserved9 == trader_total9);

  a_firm_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && valid9 && op9.read_firm && op9.names_firm |-> level_reserved9 == firm_total9);

  // The proof compares every stored word, which the last write stands for here
  a_trader_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && trader_last_we9 |-> trader_last_reserved9 == trader_last_total9);

  a_firm_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept9 && firm_last_we9 |-> firm_last_reserved9 == firm_last_total9);

endmodule

bind pbr_hierarchy pbr_hierarchy_formal_props u_pbr_hierarchy_formal_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .op_valid            (op_valid),
    .op                  (op),
    .key_valid           (key_valid),
    .key                 (key),
    .key_ctl             (key_ctl),
    .cost                (cost),
    .commit              (commit),
    .level_firm          (level_firm),
    .level_trader        (level_trader),
    .level_credit_fail   (level_credit_fail),
    .level_reserved      (level_reserved),
    .cfg_sweep           (cfg.sweep),
    .cfg_sweep_addr      (cfg.sweep_addr),
    .cfg_valid           (cfg.valid),
    .cfg_table_id        (cfg.table_id),
    .cfg_index           (cfg.index),
    .cfg_data            (cfg.data),
    .trader_reserved     (u_trader.reserved),
    .firm_reserved       (u_firm.reserved),
    .trader_last_we      (u_trader.last_we),
    .trader_last_index   (u_trader.last_index),
    .trader_last_reserved(u_trader.last_reserved),
    .firm_last_we        (u_firm.last_we),
    .firm_last_index     (u_firm.last_index),
    .firm_last_reserved  (u_firm.last_reserved)
);
