// =============================================================================
// pbr_commit_group.sv : order book, exposure and throttles around the commit
// =============================================================================

module pbr_commit_group
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ops from the issue channel at c2
    pbr_chan_if.dst issue,

    // Static result at c8
    pbr_chan_if.dst stat,

    // Verdict at c9
    pbr_chan_if.src verdict,

    // Walker probe result at c4
    output probe_result_t probe_result,

    // Table commits and init sweep
    pbr_cfg_if.unit cfg,

    // Kill state and enables for the scope of a generated cancel
    input logic                            kill_global,
    input logic           [N_SESSIONS-1:0] kill_session,
    input kill_kind_map_t                  cancel_enable,

    // Generator FIFO entries freed by the egress, and free entries less the
    // generated cancels in flight, per session
    input  logic [N_SESSIONS-1:0]                                 gen_credit,
    output logic [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room
);

  // ---------------------------------------------------------------------------
  // Stage bus
  // ---------------------------------------------------------------------------
  logic                                     key_valid;
  cg_key_t                                  key;
  logic                                     key_control;
  ctl_kind_e                                key_ctl;
  logic signed [     POS_W-1:0]             key_position;
  // Without the throttles the time of the op has no load
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    TIME_W-1:0]             key_now;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     cost_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  cg_cost_t                                 cost;
  logic                                     commit_valid;
  logic                                     commit;

  check_map_t                               book_fail;
  logic                                     order_found;
  logic        [           3:0][      63:0] order_data;

  logic                                     credit_fail;
  logic        [NOTIONAL_W-1:0]             reserved;

  logic                                     message_fail;
  logic                                     notional_fail;
  rate_map_t                                rate_fail;
  logic        [           1:0][TIME_W-1:0] account_tat;

  logic        [   LEVEL_W-1:0]             stp_level;

  logic        [    FIRM_W-1:0]             level_firm;
  logic        [  TRADER_W-1:0]             level_trader;
  hier_map_t                                level_credit_fail;
  hier_map_t                                level_kill_fail;
  logic        [NOTIONAL_W-1:0]             level_reserved;
  logic        [KILL_KINDS-1:0]             cancel_scope;
  logic                                     room_pass;

  pbr_pair_if pair_bus ();

  // ---------------------------------------------------------------------------
  // Order book
  // ---------------------------------------------------------------------------
  pbr_order_book u_order_book (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (issue.valid),
      .op          (issue.data),
      .key_valid   (key_valid),
      .key         (key),
      .cost_valid  (cost_valid),
      .cost        (cost),
      .book_fail   (book_fail),
      .order_found (order_found),
      .order_data  (order_data),
      .probe_result(probe_result),
      .commit_valid(commit_valid),
      .commit      (commit),
      .stp_level   (stp_level),
      .level_firm  (level_firm),
      .level_trader(level_trader),
      .cfg         (cfg)
  );

  // ---------------------------------------------------------------------------
  // Exposure engine
  // ---------------------------------------------------------------------------
  pbr_exposure u_exposure (
      .clk         (clk),
      .rst_n       (rst_n),
      .key_valid   (key_valid),
      .key         (key),
      .key_control (key_control),
      .key_ctl     (key_ctl),
      .key_position(key_position),
      .cost        (cost),
      .commit      (commit),
      .credit_fail (credit_fail),
      .reserved    (reserved),
      .pair        (pair_bus),
      .cfg         (cfg)
  );

  // ---------------------------------------------------------------------------
  // Hierarchy engine
  // ---------------------------------------------------------------------------
  pbr_hierarchy u_hierarchy (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_valid         (issue.valid),
      .op               (issue.data),
      .key_valid        (key_valid),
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
      .kill_global      (kill_global),
      .kill_session     (kill_session),
      .cancel_enable    (cancel_enable),
      .gen_credit       (gen_credit),
      .cancel_room      (cancel_room),
      .cancel_scope     (cancel_scope),
      .room_pass        (room_pass),
      .cfg              (cfg)
  );

  // ---------------------------------------------------------------------------
  // Pair table
  // ---------------------------------------------------------------------------
  if (PAIR_LIMIT_EN) begin : g_pair
    pbr_pair_table u_pair_table (
        .clk      (clk),
        .rst_n    (rst_n),
        .bus      (pair_bus),
        .cost     (cost),
        .stp_level(stp_level),
        .cfg      (cfg)
    );
  end else begin : g_no_pair
    assign stp_level                = '0;
    assign pair_bus.self_trade_fail = 1'b0;
    assign pair_bus.long_fail       = 1'b0;
    assign pair_bus.short_fail      = 1'b0;
    assign pair_bus.full            = 1'b0;
    assign pair_bus.found           = 1'b0;
    assign pair_bus.position        = '0;
    assign pair_bus.open_buys       = '0;
    assign pair_bus.open_sells      = '0;
    assign pair_bus.load_ok         = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Throttles
  // ---------------------------------------------------------------------------
  if (THROTTLE_EN) begin : g_throttle
    pbr_throttle u_throttle (
        .clk          (clk),
        .rst_n        (rst_n),
        .key_valid    (key_valid),
        .key          (key),
        .key_control  (key_control),
        .key_now      (key_now),
        .cost         (cost),
        .commit       (commit),
        .message_fail (message_fail),
        .notional_fail(notional_fail),
        .rate_fail    (rate_fail),
        .account_tat  (account_tat),
        .cfg          (cfg)
    );
  end else begin : g_no_throttle
    assign message_fail  = 1'b0;
    assign notional_fail = 1'b0;
    assign rate_fail     = '0;
    assign account_tat   = '0;
  end

  // ---------------------------------------------------------------------------
  // Commit and verdict
  // ---------------------------------------------------------------------------
  pbr_verdict u_verdict (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue            (issue),
      .stat             (stat),
      .verdict          (verdict),
      .key              (key),
      .key_control      (key_control),
      .key_ctl          (key_ctl),
      .key_position     (key_position),
      .key_now          (key_now),
      .cost             (cost),
      .book_fail        (book_fail),
      .order_found      (order_found),
      .order_data       (order_data),
      .credit_fail      (credit_fail),
      .reserved         (reserved),
      .long_fail        (pair_bus.long_fail),
      .short_fail       (pair_bus.short_fail),
      .pair_full        (pair_bus.full),
      .pair_found       (pair_bus.found),
      .pair_position    (pair_bus.position),
      .pair_open_buys   (pair_bus.open_buys),
      .pair_open_sells  (pair_bus.open_sells),
      .load_ok          (pair_bus.load_ok),
      .self_trade_fail  (pair_bus.self_trade_fail),
      .message_fail     (message_fail),
      .notional_fail    (notional_fail),
      .rate_fail        (rate_fail),
      .account_tat      (account_tat),
      .level_firm       (level_firm),
      .level_trader     (level_trader),
      .level_credit_fail(level_credit_fail),
      .level_kill_fail  (level_kill_fail),
      .level_reserved   (level_reserved),
      .cancel_scope     (cancel_scope),
      .room_pass        (room_pass),
      .commit_valid     (commit_valid),
      .commit           (commit)
  );

endmodule
