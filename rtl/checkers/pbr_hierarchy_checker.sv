// =============================================================================
// pbr_hierarchy_checker.sv : hierarchy engine joins, levels and kill assertions
// =============================================================================

module pbr_hierarchy_checker
  import pbr_pkg::*;
#(
    parameter int unsigned CREDIT_W = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        op_valid,
    input op_t                         op,
    input logic                        key_valid,
    input cg_key_t                     key,
    input ctl_kind_e                   key_ctl,
    input cg_cost_t                    cost,
    input logic       [    FIRM_W-1:0] level_firm,
    input logic       [  TRADER_W-1:0] level_trader,
    input hier_map_t                   level_credit_fail,
    input hier_map_t                   level_kill_fail,
    input logic       [NOTIONAL_W-1:0] level_reserved,
    input logic                        cfg_valid,
    input cfg_table_e                  cfg_table_id,
    input logic       [          31:0] cfg_index,
    input logic       [CFG_DATA_W-1:0] cfg_data,
    input logic                        cfg_sweep,
    input logic       [   SWEEP_W-1:0] cfg_sweep_addr,
    input logic                        trader_limit_we,
    input logic       [NOTIONAL_W-1:0] trader_limit,
    input logic                        firm_limit_we,
    input logic       [NOTIONAL_W-1:0] firm_limit,
    input logic                        trader_we,
    input logic       [NOTIONAL_W-1:0] trader_reserved,
    input logic       [NOTIONAL_W-1:0] trader_next,
    input logic                        trader_lookup,
    input logic                        trader_in_range,
    input logic                        trader_active8,
    input logic                        firm_lookup,
    input logic                        firm_in_range,
    input logic                        firm_active8,
    input logic                        firm_we,
    input logic       [NOTIONAL_W-1:0] firm_reserved,
    input logic       [NOTIONAL_W-1:0] firm_next,

    // Scope and room of generated cancels
    input logic                                                commit,
    input logic           [(1 << ACCOUNT_W)-1:0]               account_kill,
    input logic           [      N_SESSIONS-1:0][CREDIT_W-1:0] credits,
    input logic           [      N_SESSIONS-1:0]               take,
    input logic           [      N_SESSIONS-1:0]               gen_credit,
    input logic                                                generated8,
    input kill_kind_map_t                                      cancel_scope,
    input logic                                                room_pass
);

  // ---------------------------------------------------------------------------
  // Op carried from c2
  // ---------------------------------------------------------------------------
  logic                valid3;
  logic                valid4;
  logic [   SEQ_W-1:0] seq3;
  logic [   SEQ_W-1:0] seq4;
  logic                new3;
  logic                new4;
  logic                replace3;
  logic                replace4;
  logic [TRADER_W-1:0] trader3;
  logic [TRADER_W-1:0] trader4;
  logic [  FIRM_W-1:0] firm3;
  logic [  FIRM_W-1:0] firm4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else begin
      valid3 <= op_valid;
      valid4 <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    seq3     <= op.seq;
    seq4     <= seq3;
    new3     <= op.kind == OP_NEW;
    new4     <= new3;
    replace3 <= op.kind == OP_REPLACE;
    replace4 <= replace3;
    trader3  <= op.trader;
    trader4  <= trader3;
    firm3    <= op.firm;
    firm4    <= firm3;
  end

  // The book key joins the op two cycles after issue
  a_key_present :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid == valid4);

  a_key_seq :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key.seq == seq4);

  // ---------------------------------------------------------------------------
  // Shadow firm map and kill bits
  // ---------------------------------------------------------------------------
  logic [FIRM_W-1:0] shadow_map[N_ACCOUNTS];
  logic [N_ACCOUNTS-1:0] map_cleared;
  logic [N_FIRMS-1:0] shadow_firm_kill;
  logic [N_TRADERS-1:0] shadow_trader_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_cleared        <= '0;
      shadow_firm_kill   <= '0;
      shadow_trader_kill <= '0;
    end else begin
      if (cfg_sweep && 32'(cfg_sweep_addr) < N_ACCOUNTS) begin
        map_cleared[ACCOUNT_W'(cfg_sweep_addr)] <= 1'b1;
      end
      if (cfg_valid && cfg_table_id == CFG_FIRM_KILL && cfg_index < N_FIRMS) begin
        shadow_firm_kill[FIRM_W'(cfg_index)] <= cfg_data[0];
      end
      if (cfg_valid && cfg_table_id == CFG_TRADER_KILL && cfg_index < N_TRADERS) begin
        shadow_trader_kill[TRADER_W'(cfg_index)] <= cfg_data[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_sweep && 32'(cfg_sweep_addr) < N_ACCOUNTS) begin
      shadow_map[ACCOUNT_W'(cfg_sweep_addr)] <= '0;
    end else if (cfg_valid && cfg_table_id == CFG_ACCOUNT_FIRM && cfg_index < N_ACCOUNTS) begin
      shadow_map[ACCOUNT_W'(cfg_index)] <= cfg_data[256+:FIRM_W];
    end
  end

  // Map entry seen by a new order at c2
  logic              map_known3;
  logic              map_known4;
  logic [FIRM_W-1:0] map_firm3;
  logic [FIRM_W-1:0] map_firm4;

  always_ff @(posedge clk) begin
    map_known3 <= op_valid && op.kind == OP_NEW && 32'(op.account) < N_ACCOUNTS &&
        map_cleared[op.account];
    map_firm3 <= shadow_map[op.account];
    map_known4 <= map_known3;
    map_firm4 <= map_firm3;
  end

  // ---------------------------------------------------------------------------
  // Firm and trader of the op
  // ---------------------------------------------------------------------------
  logic                     read_trader4;
  logic                     read_firm4;
  logic                     level_known4;
  logic      [  FIRM_W-1:0] expect_firm4;
  logic      [TRADER_W-1:0] expect_trader4;
  hier_map_t                expect_kill4;

  always_comb begin
    read_trader4 = key_ctl == CTL_READ_TRADER;
    read_firm4   = key_ctl == CTL_READ_FIRM;
    level_known4 = key_valid;
    if (new4) begin
      level_known4   = key_valid & map_known4;
      expect_firm4   = map_firm4;
      expect_trader4 = trader4;
    end else if (read_trader4 || read_firm4) begin
      expect_firm4   = firm4;
      expect_trader4 = trader4;
    end else begin
      expect_firm4   = key.firm;
      expect_trader4 = key.trader;
    end
    expect_kill4 = '0;
    if (key.active && (new4 || replace4)) begin
      expect_kill4[HIER_FIRM] = 32'(expect_firm4) < N_FIRMS && shadow_firm_kill[expect_firm4];
      expect_kill4[HIER_TRADER] = 32'(expect_trader4) < N_TRADERS &&
          shadow_trader_kill[expect_trader4];
    end
  end

  logic                       level_known5;
  logic      [    FIRM_W-1:0] expect_firm5;
  logic      [  TRADER_W-1:0] expect_trader5;
  logic                       valid_q             [5:8];
  logic                       known_q             [5:8];
  hier_map_t                  expect_kill         [5:8];
  logic                       read_trader         [5:8];
  logic                       read_firm           [5:8];
  logic                       release_q8;
  logic      [NOTIONAL_W-1:0] release_notional_q8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 5; s <= 8; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[5] <= key_valid;
      for (int s = 6; s <= 8; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    level_known5   <= level_known4;
    expect_firm5   <= expect_firm4;
    expect_trader5 <= expect_trader4;
    known_q[5]     <= level_known4;
    expect_kill[5] <= expect_kill4;
    read_trader[5] <= read_trader4;
    read_firm[5]   <= read_firm4;
    for (int s = 6; s <= 8; s++) begin
      known_q[s]     <= known_q[s-1];
      expect_kill[s] <= expect_kill[s-1];
      read_trader[s] <= read_trader[s-1];
      read_firm[s]   <= read_firm[s-1];
    end
    release_q8          <= cost.release_valid;
    release_notional_q8 <= cost.release_notional;
  end

  a_level_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[5] && level_known5 |-> level_firm == expect_firm5 && level_trader == expect_trader5);

  a_kill_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[8] && known_q[8] |-> level_kill_fail == expect_kill[8]);

  // The account bits belong to the exposure engine and static checks
  a_account_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !level_credit_fail[HIER_ACCOUNT] && !level_kill_fail[HIER_ACCOUNT]);

  // A read takes its own level, which holds the reserved notional
  a_read_trader :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[8] && read_trader[8] |-> trader_active8 && level_reserved == trader_reserved);

  a_read_firm :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[8] && read_firm[8] |-> firm_active8 && level_reserved == firm_reserved);

  // Control refuses a firm or trader past the range, and the book records
  // only chosen ones, so every level an op names exists
  a_trader_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) trader_lookup |-> trader_in_range);

  a_firm_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) firm_lookup |-> firm_in_range);

  // ---------------------------------------------------------------------------
  // Account kill copy
  // ---------------------------------------------------------------------------
  // Written by the same commits as the static checks' copy, which the top
  // checker compares bit for bit
  logic [N_ACCOUNTS-1:0] shadow_account_kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_account_kill <= '0;
    end else if (cfg_valid && cfg_table_id == CFG_ACCOUNT_KILL && cfg_index < N_ACCOUNTS) begin
      shadow_account_kill[ACCOUNT_W'(cfg_index)] <= cfg_data[0];
    end
  end

  a_account_kill_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      account_kill == (1 << ACCOUNT_W)'(shadow_account_kill));

  // ---------------------------------------------------------------------------
  // Generator FIFO credits
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credits[s] <= CREDIT_W'(GEN_FIFO_DEPTH));

    // A take never meets an empty count, so the count never goes below zero
    a_credit_take :
    assert property (@(posedge clk) disable iff (!rst_n) take[s] |-> credits[s] != '0);

    // The egress frees only entries that generated cancels filled
    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n)
        gen_credit[s] |-> credits[s] != CREDIT_W'(GEN_FIFO_DEPTH));
  end

  // Room is taken only by a generated cancel in scope
  a_room_in_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_pass |-> generated8 && cancel_scope != '0);

  a_scope_generated :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_scope != '0 |-> generated8);

  a_generated_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      generated8 && commit |-> cancel_scope != '0 && room_pass);

  // ---------------------------------------------------------------------------
  // Limit writes
  // ---------------------------------------------------------------------------
  localparam logic [96:0] NOTIONAL_MAX = (97'(1) << NOTIONAL_W) - 97'(1);

  logic [NOTIONAL_W-1:0] expect_limit;

  assign expect_limit = ({1'b0, cfg_data[95:0]} > NOTIONAL_MAX) ? '1 : cfg_data[NOTIONAL_W-1:0];

  a_trader_limit_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      trader_limit_we == (cfg_valid && cfg_table_id == CFG_TRADER_RISK && cfg_index < N_TRADERS));

  a_firm_limit_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      firm_limit_we == (cfg_valid && cfg_table_id == CFG_FIRM_RISK && cfg_index < N_FIRMS));

  a_trader_limit_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      trader_limit_we |-> trader_limit == expect_limit);

  a_firm_limit_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      firm_limit_we |-> firm_limit == expect_limit);

  // ---------------------------------------------------------------------------
  // Reserved notional never wraps at either level
  // ---------------------------------------------------------------------------
  a_trader_reserve_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      trader_we && !release_q8 |-> trader_next >= trader_reserved);

  a_trader_release_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      trader_we && release_q8 |-> release_notional_q8 <= trader_reserved);

  a_firm_reserve_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      firm_we && !release_q8 |-> firm_next >= firm_reserved);

  a_firm_release_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      firm_we && release_q8 |-> release_notional_q8 <= firm_reserved);

endmodule

bind pbr_hierarchy pbr_hierarchy_checker #(
    .CREDIT_W(CREDIT_W)
) u_pbr_hierarchy_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .op_valid         (op_valid),
    .op               (op),
    .key_valid        (key_valid),
    .key              (key),
    .key_ctl          (key_ctl),
    .cost             (cost),
    .level_firm       (level_firm),
    .level_trader     (level_trader),
    .level_credit_fail(level_credit_fail),
    .level_kill_fail  (level_kill_fail),
    .level_reserved   (level_reserved),
    .cfg_valid        (cfg.valid),
    .cfg_table_id     (cfg.table_id),
    .cfg_index        (cfg.index),
    .cfg_data         (cfg.data),
    .cfg_sweep        (cfg.sweep),
    .cfg_sweep_addr   (cfg.sweep_addr),
    .trader_limit_we  (u_trader.limit_we),
    .trader_limit     (u_trader.limit),
    .firm_limit_we    (u_firm.limit_we),
    .firm_limit       (u_firm.limit),
    .trader_we        (u_trader.level_we),
    .trader_reserved  (u_trader.reserved),
    .trader_next      (u_trader.reserved_next),
    .trader_lookup    (u_trader.active[4]),
    .trader_in_range  (u_trader.stage[4].in_range),
    .trader_active8   (u_trader.active[8]),
    .firm_lookup      (u_firm.active[4]),
    .firm_in_range    (u_firm.stage[4].in_range),
    .firm_active8     (u_firm.active[8]),
    .firm_we          (u_firm.level_we),
    .firm_reserved    (u_firm.reserved),
    .firm_next        (u_firm.reserved_next),
    .commit           (commit),
    .account_kill     (account_kill),
    .credits          (credits),
    .take             (take),
    .gen_credit       (gen_credit),
    .generated8       (active[LAST] & stage[LAST].generated),
    .cancel_scope     (cancel_scope),
    .room_pass        (room_pass)
);
