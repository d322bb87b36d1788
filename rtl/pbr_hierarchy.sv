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

    // Kill state and enables for the scope of a generated cancel
    input logic                            kill_global,
    input logic           [N_SESSIONS-1:0] kill_session,
    input kill_kind_map_t                  cancel_enable,

    // Generator FIFO entries freed by the egress, and free entries less the
    // generated cancels in flight, per session
    input  logic [N_SESSIONS-1:0]                                 gen_credit,
    output logic [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room,

    // Firm and trader of the op at c5
    output logic [  FIRM_W-1:0] level_firm,
    output logic [TRADER_W-1:0] level_trader,

    // Level checks and reserved notional seen by the op in c8
    output hier_map_t                  level_credit_fail,
    output hier_map_t                  level_kill_fail,
    output logic      [NOTIONAL_W-1:0] level_reserved,

    // Scope and room of a generated cancel in c8
    output kill_kind_map_t cancel_scope,
    output logic           room_pass,

    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Widths and records
  // ---------------------------------------------------------------------------
  localparam int unsigned CREDIT_WORD_W = 96;
  localparam int unsigned FIRM_LSB = 256;

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;
  localparam int unsigned CREDIT_W = GEN_ROOM_W;

  typedef struct packed {
    logic                new_order;
    logic                replace;
    logic                generated;
    logic [TRADER_W-1:0] trader;
    logic [FIRM_W-1:0]   firm;
  } early_t;

  typedef struct packed {
    logic                 read_firm;
    logic                 firm_killed;
    logic                 trader_killed;
    logic [FIRM_W-1:0]    firm;
    logic [TRADER_W-1:0]  trader;
    logic                 generated;
    kill_kind_map_t       scope;
    logic [SESSION_W-1:0] session;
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
  logic                  account_kill_we;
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
    account_kill_we = cfg.valid & (cfg.table_id == CFG_ACCOUNT_KILL) & (cfg.index < N_ACCOUNTS);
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
    early3.generated <= (op.kind == OP_CANCEL) & op.generated;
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
  logic                                  read_trader4;
  logic                                  read_firm4;
  logic           [          FIRM_W-1:0] firm4;
  logic           [        TRADER_W-1:0] trader4;
  logic                                  kill_check4;

  // The kill vectors cover every index value, so the c4 select needs no
  // range test. Control refuses a firm or trader past the range, so the
  // entries above N_FIRMS and N_TRADERS are never written and stay 0.
  logic           [   (1 << FIRM_W)-1:0] firm_kill;
  logic           [ (1 << TRADER_W)-1:0] trader_kill;
  logic           [(1 << ACCOUNT_W)-1:0] account_kill;
  logic           [(1 << SESSION_W)-1:0] session_kill;
  kill_kind_map_t                        killed4;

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
  // Scope of a generated cancel at c4
  // ---------------------------------------------------------------------------
  // Session, account, firm and trader are those recorded with the order
  always_comb begin
    session_kill                 = '0;
    session_kill[N_SESSIONS-1:0] = kill_session;
    killed4                      = '0;
    killed4[KILL_KIND_GLOBAL]    = kill_global;
    killed4[KILL_KIND_SESSION]   = session_kill[key.session];
    killed4[KILL_KIND_ACCOUNT]   = account_kill[key.account];
    killed4[KILL_KIND_FIRM]      = firm_kill[firm4];
    killed4[KILL_KIND_TRADER]    = trader_kill[trader4];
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
    stage_in.generated     = early4.generated;
    stage_in.scope         = early4.generated ? (killed4 & cancel_enable) : '0;
    stage_in.session       = key.session;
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
  // The account bits copy those of the static checks, which sample them at c2
  // for the KILL_ACCOUNT check. These serve the scope test only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      firm_kill    <= '0;
      trader_kill  <= '0;
      account_kill <= '0;
    end else begin
      if (firm_kill_we) firm_kill[FIRM_W'(cfg.index)] <= cfg.data[0];
      if (trader_kill_we) trader_kill[TRADER_W'(cfg.index)] <= cfg.data[0];
      if (account_kill_we) account_kill[ACCOUNT_W'(cfg.index)] <= cfg.data[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Generator FIFO credits, taken at c5
  // ---------------------------------------------------------------------------
  // A generated cancel in scope takes a credit of its session when one is
  // left. A taker that does not commit gives it back a cycle after c8, so
  // the commit drives one flop here, and the egress returns one per FIFO pop.
  // The walker reads the count register itself, because its offer loop
  // through the egress has no cycle to spare.
  logic [      N_SESSIONS-1:0][CREDIT_W-1:0] credits;
  logic [(1 << SESSION_W)-1:0]               room_any;
  logic                                      take5;
  logic                                      took             [6:LAST];
  logic                                      returned;
  logic [       SESSION_W-1:0]               returned_session;
  logic [      N_SESSIONS-1:0]               take;
  logic [      N_SESSIONS-1:0]               give_back;

  always_comb begin
    room_any = '0;
    for (int s = 0; s < N_SESSIONS; s++) room_any[s] = credits[s] != '0;
    take5 = active[FIRST+1] & stage[FIRST+1].generated & (stage[FIRST+1].scope != '0) &
        room_any[stage[FIRST+1].session];
    for (int s = 0; s < N_SESSIONS; s++) begin
      take[s]      = take5 & (32'(stage[FIRST+1].session) == s);
      give_back[s] = returned & (32'(returned_session) == s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 6; s <= LAST; s++) took[s] <= 1'b0;
      returned <= 1'b0;
    end else begin
      took[6] <= take5;
      for (int s = 7; s <= LAST; s++) took[s] <= took[s-1];
      returned <= took[LAST] & ~commit;
    end
  end

  always_ff @(posedge clk) begin
    returned_session <= stage[LAST].session;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < N_SESSIONS; s++) credits[s] <= CREDIT_W'(GEN_FIFO_DEPTH);
    end else begin
      for (int s = 0; s < N_SESSIONS; s++) begin
        credits[s] <= credits[s] - CREDIT_W'(take[s]) + CREDIT_W'(give_back[s]) +
            CREDIT_W'(gen_credit[s]);
      end
    end
  end

  assign cancel_room = credits;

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
    cancel_scope                   = active[LAST] ? stage[LAST].scope : '0;
    room_pass                      = took[LAST];
  end

endmodule
