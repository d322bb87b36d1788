// =============================================================================
// pbr_hierarchy_formal.sv : firm and trader reserved notional proof harness
// =============================================================================

module pbr_hierarchy_formal
  import pbr_pkg::*;
(
    input logic clk,

    // Op at c2
    input logic                      op_valid,
    input op_kind_e                  kind,
    input ctl_kind_e                 ctl,
    input logic      [ACCOUNT_W-1:0] account,
    input logic      [ TRADER_W-1:0] trader,
    input logic      [   FIRM_W-1:0] firm,

    // Book key of the op in c4
    input logic                key_active,
    input logic [  FIRM_W-1:0] key_firm,
    input logic [TRADER_W-1:0] key_trader,

    // Cost record of the op in c7 and commit of the op in c8
    input logic                  check,
    input logic [NOTIONAL_W-1:0] cost_notional,
    input logic                  release_valid,
    input logic [NOTIONAL_W-1:0] release_notional,
    input logic                  commit,

    // Table commits
    input logic                        cfg_valid,
    input cfg_table_e                  cfg_table,
    input logic       [           1:0] cfg_index,
    input logic       [NOTIONAL_W-1:0] cfg_limit,
    input logic                        cfg_wide,
    input logic       [    FIRM_W-1:0] cfg_firm
);

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;
  localparam int unsigned SWEEP_CYCLES = 2;

  typedef logic [NOTIONAL_W-1:0] notional_t;

  // ---------------------------------------------------------------------------
  // Reset, then the init sweep, then ops
  // ---------------------------------------------------------------------------
  logic [1:0] phase = '0;
  logic       rst_n;
  logic       sweeping;
  logic       armed;

  always_ff @(posedge clk) begin
    if (phase != 2'(SWEEP_CYCLES + 1)) phase <= phase + 1'b1;
  end

  assign rst_n    = phase != '0;
  assign sweeping = (phase != '0) && (phase <= 2'(SWEEP_CYCLES));
  assign armed    = phase == 2'(SWEEP_CYCLES + 1);

  pbr_cfg_if cfg ();

  always_comb begin
    cfg.sweep                = sweeping;
    cfg.sweep_addr           = SWEEP_W'(phase - 1'b1);
    cfg.valid                = armed && cfg_valid;
    cfg.table_id             = cfg_table;
    cfg.index                = 32'(cfg_index);
    cfg.data                 = '0;
    cfg.data[NOTIONAL_W-1:0] = cfg_limit;
    cfg.data[NOTIONAL_W]     = cfg_wide;
    cfg.data[256+:FIRM_W]    = cfg_firm;
  end

  // ---------------------------------------------------------------------------
  // Ops
  // ---------------------------------------------------------------------------
  op_t op;

  always_comb begin
    op         = '0;
    op.kind    = kind;
    op.ctl     = ctl;
    op.account = account;
    op.trader  = trader;
    op.firm    = firm;
  end

  always_comb begin
    assume (kind inside {OP_NONE, OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED, OP_REPORT,
                         OP_CONTROL});
    assume (ctl inside {CTL_NONE, CTL_READ_ACCOUNT, CTL_READ_PAIR, CTL_LOAD_POSITION,
                        CTL_READ_ORDER, CTL_READ_THROTTLE, CTL_READ_TRADER, CTL_READ_FIRM});
    if (!armed) assume (!op_valid);
  end

  // Op fields carried from c2 to c4
  logic                     valid3;
  logic                     valid4;
  op_kind_e                 kind3;
  op_kind_e                 kind4;
  ctl_kind_e                ctl3;
  ctl_kind_e                ctl4;
  logic      [TRADER_W-1:0] trader3;
  logic      [TRADER_W-1:0] trader4;
  logic      [  FIRM_W-1:0] firm3;
  logic      [  FIRM_W-1:0] firm4;
  logic      [  FIRM_W-1:0] mapped3;
  logic      [  FIRM_W-1:0] mapped4;

  // Firm map as committed, read by a new order at c2
  logic      [  FIRM_W-1:0] firm_map[N_ACCOUNTS];

  always_ff @(posedge clk) begin
    if (sweeping && 32'(cfg.sweep_addr) < N_ACCOUNTS) begin
      firm_map[ACCOUNT_W'(cfg.sweep_addr)] <= '0;
    end else if (cfg.valid && cfg_table == CFG_ACCOUNT_FIRM && 32'(cfg_index) < N_ACCOUNTS) begin
      firm_map[ACCOUNT_W'(cfg_index)] <= cfg_firm;
    end
  end

  // Credit limits as committed, read at c4. A limit wider than the notional
  // saturates.
  notional_t trader_limit[N_TRADERS];
  notional_t firm_limit  [  N_FIRMS];
  notional_t cfg_value;

  assign cfg_value = cfg_wide ? '1 : cfg_limit;

  always_ff @(posedge clk) begin
    for (int t = 0; t < N_TRADERS; t++) begin
      if (sweeping && cfg.sweep_addr == SWEEP_W'(t)) trader_limit[t] <= '0;
      else if (cfg.valid && cfg_table == CFG_TRADER_RISK && 32'(cfg_index) == t)
        trader_limit[t] <= cfg_value;
    end
    for (int f = 0; f < N_FIRMS; f++) begin
      if (sweeping && cfg.sweep_addr == SWEEP_W'(f)) firm_limit[f] <= '0;
      else if (cfg.valid && cfg_table == CFG_FIRM_RISK && 32'(cfg_index) == f)
        firm_limit[f] <= cfg_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else begin
      valid3 <= op_valid;
      valid4 <= valid3;
    end
    kind3   <= kind;
    kind4   <= kind3;
    ctl3    <= ctl;
    ctl4    <= ctl3;
    trader3 <= trader;
    trader4 <= trader3;
    firm3   <= firm;
    firm4   <= firm3;
    mapped3 <= firm_map[account];
    mapped4 <= mapped3;
  end

  // ---------------------------------------------------------------------------
  // Book key at c4
  // ---------------------------------------------------------------------------
  // The book marks no control op active, and the verdict decodes the
  // control kind from its own copy of the op.
  cg_key_t   key;
  ctl_kind_e key_ctl;
  logic      key_control;

  always_comb begin
    key        = '0;
    key.active = key_active;
    key.firm   = key_firm;
    key.trader = key_trader;
    if (valid4 && kind4 == OP_CONTROL) assume (!key_active);
  end

  assign key_ctl     = (kind4 == OP_CONTROL) ? ctl4 : CTL_NONE;
  assign key_control = valid4 && kind4 == OP_CONTROL;

  // Levels that the op names, as the specification chooses them
  logic                read_trader4;
  logic                read_firm4;
  logic [  FIRM_W-1:0] chosen_firm4;
  logic [TRADER_W-1:0] chosen_trader4;
  logic                names_firm4;
  logic                names_trader4;

  always_comb begin
    read_trader4 = kind4 == OP_CONTROL && ctl4 == CTL_READ_TRADER;
    read_firm4   = kind4 == OP_CONTROL && ctl4 == CTL_READ_FIRM;
    if (kind4 == OP_NEW) begin
      chosen_firm4   = mapped4;
      chosen_trader4 = trader4;
    end else if (read_trader4 || read_firm4) begin
      chosen_firm4   = firm4;
      chosen_trader4 = trader4;
    end else begin
      chosen_firm4   = key_firm;
      chosen_trader4 = key_trader;
    end
    names_firm4   = valid4 && (key_active || read_firm4) && 32'(chosen_firm4) < N_FIRMS;
    names_trader4 = valid4 && (key_active || read_trader4) && 32'(chosen_trader4) < N_TRADERS;
  end

  // ---------------------------------------------------------------------------
  // Cost record at c7
  // ---------------------------------------------------------------------------
  cg_cost_t cost;

  always_comb begin
    cost                  = '0;
    cost.check            = check;
    cost.cost             = cost_notional;
    cost.release_valid    = release_valid;
    cost.release_notional = release_notional;
  end

  // ---------------------------------------------------------------------------
  // Hierarchy engine
  // ---------------------------------------------------------------------------
  logic           [    FIRM_W-1:0]                                 level_firm;
  logic           [  TRADER_W-1:0]                                 level_trader;
  hier_map_t                                                       level_credit_fail;
  hier_map_t                                                       level_kill_fail;
  notional_t                                                       level_reserved;
  logic           [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room;
  kill_kind_map_t                                                  cancel_scope;
  logic                                                            room_pass;

  // No op here is a generated cancel, so the scope and room stay idle
  pbr_hierarchy dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (op_valid),
      .op               (op),
      .key_valid        (valid4),
      .key              (key),
      .key_control      (key_control),
      .key_ctl          (key_ctl),
      .cost             (cost),
      .commit           (commit),
      .level_firm       (level_firm),
      .level_trader     (level_trader),
      .level_credit_fail(level_credit_fail),
      .level_kill_fail  (level_kill_fail),
      .level_reserved   (level_reserved),
      .kill_global      (1'b0),
      .kill_session     ('0),
      .cancel_enable    ('0),
      .gen_credit       ('0),
      .cancel_room      (cancel_room),
      .cancel_scope     (cancel_scope),
      .room_pass        (room_pass),
      .cfg              (cfg)
  );

  // ---------------------------------------------------------------------------
  // Ops from c5 to c8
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

  logic      valid_at [FIRST+1:LAST];
  stage_t    stage_at [FIRST+1:LAST];
  notional_t cost8;
  notional_t release8;
  logic      check8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = FIRST + 1; s <= LAST; s++) valid_at[s] <= 1'b0;
    end else begin
      valid_at[FIRST+1] <= valid4;
      for (int s = FIRST + 2; s <= LAST; s++) valid_at[s] <= valid_at[s-1];
    end
    stage_at[FIRST+1] <= '{
        read_trader: read_trader4,
        read_firm: read_firm4,
        names_firm: names_firm4,
        names_trader: names_trader4,
        firm: chosen_firm4,
        trader: chosen_trader4,
        firm_limit: firm_limit[chosen_firm4],
        trader_limit: trader_limit[chosen_trader4]
    };
    for (int s = FIRST + 2; s <= LAST; s++) stage_at[s] <= stage_at[s-1];
    cost8    <= cost_notional;
    check8   <= check;
    release8 <= release_valid ? release_notional : '0;
  end

  // ---------------------------------------------------------------------------
  // Abstract reserved notional per level
  // ---------------------------------------------------------------------------
  // Each counter adds the cost and takes off the release of every committed
  // op that named its level, at the commit.
  notional_t trader_total[N_TRADERS];
  notional_t firm_total  [  N_FIRMS];
  logic      commit8;
  stage_t    op8;

  assign op8     = stage_at[LAST];
  assign commit8 = valid_at[LAST] && commit;

  always_ff @(posedge clk) begin
    for (int t = 0; t < N_TRADERS; t++) begin
      if (!rst_n) trader_total[t] <= '0;
      else if (commit8 && op8.names_trader && op8.trader == TRADER_W'(t))
        trader_total[t] <= trader_total[t] + cost8 - release8;
    end
    for (int f = 0; f < N_FIRMS; f++) begin
      if (!rst_n) firm_total[f] <= '0;
      else if (commit8 && op8.names_firm && op8.firm == FIRM_W'(f))
        firm_total[f] <= firm_total[f] + cost8 - release8;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every op in c8 sees the sum of the older ops that committed at its levels,
  // and each stored word after the write holds it too.
  function automatic logic over(input notional_t reserved, input notional_t limit);
    return cost8 != '0 && ({1'b0, reserved} + {1'b0, cost8} > {1'b0, limit});
  endfunction

  notional_t trader_stored[N_TRADERS];
  notional_t firm_stored  [  N_FIRMS];

  for (genvar t = 0; t < N_TRADERS; t++) begin : g_trader_stored
    assign trader_stored[t] = (dut.u_trader.last_we && dut.u_trader.last_index == TRADER_W'(t)) ?
        dut.u_trader.last_reserved : dut.u_trader.g_ram.u_state.g_flops.mem[t];
  end

  for (genvar f = 0; f < N_FIRMS; f++) begin : g_firm_stored
    assign firm_stored[f] = (dut.u_firm.last_we && dut.u_firm.last_index == FIRM_W'(f)) ?
        dut.u_firm.last_reserved : dut.u_firm.g_flops.u_state.g_flops.mem[f];
  end

  always_comb begin
    if (armed) begin
      p_level_firm : assert (!valid_at[FIRST+1] || level_firm == stage_at[FIRST+1].firm);
      p_level_trader : assert (!valid_at[FIRST+1] || level_trader == stage_at[FIRST+1].trader);

      p_trader_seen :
      assert (!(valid_at[LAST] && op8.names_trader) ||
              dut.u_trader.reserved == trader_total[op8.trader]);
      p_firm_seen :
      assert (!(valid_at[LAST] && op8.names_firm) || dut.u_firm.reserved == firm_total[op8.firm]);

      p_trader_credit :
      assert (level_credit_fail[HIER_TRADER] == (valid_at[LAST] && op8.names_trader && check8 &&
                                                 over(
          trader_total[op8.trader], op8.trader_limit
      )));
      p_firm_credit :
      assert (level_credit_fail[HIER_FIRM] == (valid_at[LAST] && op8.names_firm && check8 && over(
          firm_total[op8.firm], op8.firm_limit
      )));

      p_trader_read :
      assert (!(valid_at[LAST] && op8.read_trader && op8.names_trader) ||
              level_reserved == trader_total[op8.trader]);
      p_firm_read :
      assert (!(valid_at[LAST] && op8.read_firm && op8.names_firm) ||
              level_reserved == firm_total[op8.firm]);
    end
  end

  for (genvar a = 0; a < N_ACCOUNTS; a++) begin : g_map_state
    always_comb begin
      if (armed) p_map_state : assert (dut.u_firm_map.g_flops.mem[a] == firm_map[a]);
    end
  end

  for (genvar t = 0; t < N_TRADERS; t++) begin : g_trader_state
    always_comb begin
      if (armed) begin
        p_trader_state : assert (trader_stored[t] == trader_total[t]);
        p_trader_limit_state :
        assert (dut.u_trader.g_ram.u_limits.g_flops.mem[t] == trader_limit[t]);
      end
    end
  end

  for (genvar f = 0; f < N_FIRMS; f++) begin : g_firm_state
    always_comb begin
      if (armed) begin
        p_firm_state : assert (firm_stored[f] == firm_total[f]);
        p_firm_limit_state : assert (dut.u_firm.g_flops.u_limits.g_flops.mem[f] == firm_limit[f]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding distances
  // ---------------------------------------------------------------------------
  // An op in c8 whose level an op one to five slots ahead changed, the fifth
  // being read in the cycle of that op's late write.
  typedef struct packed {
    logic                changed_firm;
    logic                changed_trader;
    logic [FIRM_W-1:0]   firm;
    logic [TRADER_W-1:0] trader;
  } change_t;

  change_t change_history[1:5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 1; d <= 5; d++) change_history[d] <= '0;
    end else begin
      change_history[1] <= '{
          changed_firm: commit8 && op8.names_firm && cost8 != release8,
          changed_trader: commit8 && op8.names_trader && cost8 != release8,
          firm: op8.firm,
          trader: op8.trader
      };
      for (int d = 2; d <= 5; d++) change_history[d] <= change_history[d-1];
    end
  end

  for (genvar d = 1; d <= 5; d++) begin : g_distance
    always_comb begin
      if (armed) begin
        c_trader_forwarded :
        cover (valid_at[LAST] && op8.names_trader && change_history[d].changed_trader &&
               change_history[d].trader == op8.trader && trader_total[op8.trader] != '0);
        c_firm_forwarded :
        cover (valid_at[LAST] && op8.names_firm && change_history[d].changed_firm &&
               change_history[d].firm == op8.firm && firm_total[op8.firm] != '0);
      end
    end
  end

endmodule
