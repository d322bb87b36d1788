// =============================================================================
// pbr_hierarchy.sv : firm and trader credit limits and kills
// =============================================================================

module pbr_hierarchy
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage records carry fields that this unit does not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Op at c2
    input logic op_valid,
    input op_t  op,

    // Op at c4. The control flag marks account-level reads only, so the
    // level reads are decoded from the control kind.
    input logic      key_valid,
    input cg_key_t   key,
    input logic      key_control,
    input ctl_kind_e key_ctl,

    // Reservation and release at c7
    input cg_cost_t cost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit of the op in c8
    input logic commit,

    // Firm and trader of the op at c5
    output logic [  FIRM_W-1:0] level_firm,
    output logic [TRADER_W-1:0] level_trader,

    // Level checks and reserved notional seen by the op in c8
    output hier_map_t                  level_credit_fail,
    output hier_map_t                  level_kill_fail,
    output logic      [NOTIONAL_W-1:0] level_reserved,

    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Widths and records
  // ---------------------------------------------------------------------------
  localparam int unsigned CREDIT_WORD_W = 96;
  localparam int unsigned FIRM_LSB = 256;

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  typedef struct packed {
    logic                new_order;
    logic                replace;
    logic [TRADER_W-1:0] trader;
    logic [FIRM_W-1:0]   firm;
  } early_t;

  typedef struct packed {
    logic                read_firm;
    logic                firm_killed;
    logic                trader_killed;
    logic [FIRM_W-1:0]   firm;
    logic [TRADER_W-1:0] trader;
  } stage_t;

  // ---------------------------------------------------------------------------
  // Sweep and config writes
  // ---------------------------------------------------------------------------
  localparam logic [CREDIT_WORD_W-1:0] NOTIONAL_MAX = CREDIT_WORD_W'((97'(1) << NOTIONAL_W) - 97'(1));

  function automatic logic [NOTIONAL_W-1:0] saturate_notional(
      input logic [CREDIT_WORD_W-1:0] value);
    if ((value & ~NOTIONAL_MAX) != '0) return '1;
    return value[NOTIONAL_W-1:0];
  endfunction

  logic                  sweep_account;
  logic                  sweep_trader;
  logic                  sweep_firm;
  logic                  map_we;
  logic                  trader_limit_we;
  logic                  firm_limit_we;
  logic                  trader_kill_we;
  logic                  firm_kill_we;
  logic [NOTIONAL_W-1:0] cfg_limit;

  always_comb begin
    sweep_account   = cfg.sweep & (32'(cfg.sweep_addr) < N_ACCOUNTS);
    sweep_trader    = cfg.sweep & (32'(cfg.sweep_addr) < N_TRADERS);
    sweep_firm      = cfg.sweep & (32'(cfg.sweep_addr) < N_FIRMS);
    map_we          = cfg.valid & (cfg.table_id == CFG_ACCOUNT_FIRM) & (cfg.index < N_ACCOUNTS);
    trader_limit_we = cfg.valid & (cfg.table_id == CFG_TRADER_RISK) & (cfg.index < N_TRADERS);
    firm_limit_we   = cfg.valid & (cfg.table_id == CFG_FIRM_RISK) & (cfg.index < N_FIRMS);
    trader_kill_we  = cfg.valid & (cfg.table_id == CFG_TRADER_KILL) & (cfg.index < N_TRADERS);
    firm_kill_we    = cfg.valid & (cfg.table_id == CFG_FIRM_KILL) & (cfg.index < N_FIRMS);
    cfg_limit       = saturate_notional(cfg.data[CREDIT_WORD_W-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Firm map, read at c2
  // ---------------------------------------------------------------------------
  logic              map_read;
  logic [FIRM_W-1:0] map_rdata;

  assign map_read = op_valid & (op.kind == OP_NEW) & (32'(op.account) < N_ACCOUNTS);

  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(FIRM_W)
  ) u_firm_map (
      .clk  (clk),
      .we   (sweep_account | map_we),
      .waddr(sweep_account ? ACCOUNT_W'(cfg.sweep_addr) : ACCOUNT_W'(cfg.index)),
      .wdata(sweep_account ? FIRM_W'(0) : cfg.data[FIRM_LSB+:FIRM_W]),
      .re   (map_read),
      .raddr(op.account),
      .rdata(map_rdata)
  );

  // ---------------------------------------------------------------------------
  // Op fields, c3 and c4
  // ---------------------------------------------------------------------------
  early_t              early3;
  early_t              early4;
  logic   [FIRM_W-1:0] map_firm4;

  always_ff @(posedge clk) begin
    early3.new_order <= op.kind == OP_NEW;
    early3.replace   <= op.kind == OP_REPLACE;
    early3.trader    <= op.trader;
    early3.firm      <= op.firm;
    early4           <= early3;
    map_firm4        <= map_rdata;
  end

  // ---------------------------------------------------------------------------
  // Firm and trader of the op at c4
  // ---------------------------------------------------------------------------
  // A new order takes the firm map and its message trader, a control read its
  // argument, and every other op the pair recorded with its order.
  logic                       read_trader4;
  logic                       read_firm4;
  logic [         FIRM_W-1:0] firm4;
  logic [       TRADER_W-1:0] trader4;
  logic                       kill_check4;

  // The kill vectors cover every index value, so the c4 select needs no
  // range test. Control refuses a firm or trader past the range, so the
  // entries above N_FIRMS and N_TRADERS are never written and stay 0.
  logic [  (1 << FIRM_W)-1:0] firm_kill;
  logic [(1 << TRADER_W)-1:0] trader_kill;

  always_comb begin
    read_trader4 = key_ctl == CTL_READ_TRADER;
    read_firm4   = key_ctl == CTL_READ_FIRM;
    if (early4.new_order) begin
      firm4   = map_firm4;
      trader4 = early4.trader;
    end else if (read_trader4 || read_firm4) begin
      firm4   = early4.firm;
      trader4 = early4.trader;
    end else begin
      firm4   = key.firm;
      trader4 = key.trader;
    end
    kill_check4 = key.active & (early4.new_order | early4.replace);
  end

  // ---------------------------------------------------------------------------
  // Stage records, c4 to c8
  // ---------------------------------------------------------------------------
  stage_t stage_in;
  stage_t stage    [FIRST:LAST];
  logic   active   [FIRST:LAST];

  always_comb begin
    stage_in.read_firm     = read_firm4;
    stage_in.firm_killed   = kill_check4 & firm_kill[firm4];
    stage_in.trader_killed = kill_check4 & trader_kill[trader4];
    stage_in.firm          = firm4;
    stage_in.trader        = trader4;
  end

  pbr_stage_pipe #(
      .T    (stage_t),
      .FIRST(FIRST),
      .LAST (LAST)
  ) u_stages (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(key_valid),
      .in_data (stage_in),
      .valid   (active),
      .data    (stage)
  );

  assign level_firm   = stage[FIRST+1].firm;
  assign level_trader = stage[FIRST+1].trader;

  // ---------------------------------------------------------------------------
  // Kill registers, sampled at c4
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      firm_kill   <= '0;
      trader_kill <= '0;
    end else begin
      if (firm_kill_we) firm_kill[FIRM_W'(cfg.index)] <= cfg.data[0];
      if (trader_kill_we) trader_kill[TRADER_W'(cfg.index)] <= cfg.data[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Cost and release at c7
  // ---------------------------------------------------------------------------
  logic                  check_q;
  logic                  credit_any_q;
  logic [NOTIONAL_W-1:0] delta_q;
  logic                  change_q;

  // Cost minus release on a prefix adder, with the carry in through the low
  // bit, because the release fields arrive late from the book
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NOTIONAL_W:0] release_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 1)
  ) u_release_difference (
      .a  ({cost.cost, 1'b1}),
      .b  ({~cost.release_notional, 1'b1}),
      .sum(release_difference)
  );

  always_ff @(posedge clk) begin
    check_q      <= cost.check;
    credit_any_q <= cost.cost != '0;
    delta_q      <= cost.release_valid ? release_difference[NOTIONAL_W:1] : cost.cost;
    change_q     <= (cost.cost != '0) | (cost.release_valid & (cost.release_notional != '0));
  end

  // ---------------------------------------------------------------------------
  // Trader and firm levels
  // ---------------------------------------------------------------------------
  logic                  trader_fail;
  logic                  firm_fail;
  logic [NOTIONAL_W-1:0] trader_reserved;
  logic [NOTIONAL_W-1:0] firm_reserved;

  pbr_hierarchy_level #(
      .DEPTH  (N_TRADERS),
      .INDEX_W(TRADER_W)
  ) u_trader (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep      (sweep_trader),
      .sweep_index(TRADER_W'(cfg.sweep_addr)),
      .limit_we   (trader_limit_we),
      .limit_index(TRADER_W'(cfg.index)),
      .limit      (cfg_limit),
      .lookup     (key_valid & (key.active | read_trader4)),
      .index      (trader4),
      .cost       (cost.cost),
      .check      (check_q),
      .credit_any (credit_any_q),
      .delta      (delta_q),
      .change     (change_q),
      .commit     (commit),
      .credit_fail(trader_fail),
      .reserved   (trader_reserved)
  );

  pbr_hierarchy_level #(
      .DEPTH   (N_FIRMS),
      .INDEX_W (FIRM_W),
      .IN_FLOPS(1'b1)
  ) u_firm (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep      (sweep_firm),
      .sweep_index(FIRM_W'(cfg.sweep_addr)),
      .limit_we   (firm_limit_we),
      .limit_index(FIRM_W'(cfg.index)),
      .limit      (cfg_limit),
      .lookup     (key_valid & (key.active | read_firm4)),
      .index      (firm4),
      .cost       (cost.cost),
      .check      (check_q),
      .credit_any (credit_any_q),
      .delta      (delta_q),
      .change     (change_q),
      .commit     (commit),
      .credit_fail(firm_fail),
      .reserved   (firm_reserved)
  );

  // ---------------------------------------------------------------------------
  // Results for the op in c8
  // ---------------------------------------------------------------------------
  always_comb begin
    level_credit_fail              = '0;
    level_credit_fail[HIER_FIRM]   = firm_fail;
    level_credit_fail[HIER_TRADER] = trader_fail;
    level_kill_fail                = '0;
    level_kill_fail[HIER_FIRM]     = active[LAST] & stage[LAST].firm_killed;
    level_kill_fail[HIER_TRADER]   = active[LAST] & stage[LAST].trader_killed;
    level_reserved                 = stage[LAST].read_firm ? firm_reserved : trader_reserved;
  end

endmodule
