// =============================================================================
// pbr_control_checker.sv : register port, sweep and commit assertions
// =============================================================================

module pbr_control_checker
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input logic                   awvalid,
    input logic                   awready,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   rvalid,
    input logic                   rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [            1:0] rresp,

    // Sweep and commits
    input logic                        init_done,
    input logic                        cfg_valid,
    input logic                        cfg_sweep,
    input logic       [   SWEEP_W-1:0] cfg_sweep_addr,
    input logic                        cfg_busy,
    input cfg_table_e                  cfg_table,
    input logic       [          31:0] cfg_index,
    input logic       [CFG_DATA_W-1:0] cfg_data,
    input logic       [CFG_DATA_W-1:0] shadow,

    // Index clear of an insert
    input logic                 clear_valid,
    input logic [SYM_IDX_W-1:0] clear_index,
    input logic                 clear_done,
    input logic                 clear_commit,

    // Channels out of control
    input logic        sym_valid,
    input logic        sym_ready,
    input sym_cmd_t    sym_data,
    input sym_status_e sym_status,
    input logic        ctl_valid,
    input logic        ctl_ready,
    input ctl_req_t    ctl_data,
    input logic        event_valid,
    input logic        event_ready,
    input audit_evt_t  event_data
);

  localparam logic [AXIL_ADDR_W-1:0] ADDR_ACCOUNT_KILL = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FIRM_KILL = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TRADER_KILL = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COMMIT = 16'h0080;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam int unsigned SWEEP_COUNT_W = SWEEP_W + 1;
  localparam int unsigned FIRM_FIELD = 32 * 8;

  // ---------------------------------------------------------------------------
  // Outstanding requests
  // ---------------------------------------------------------------------------
  logic                     aw_open;
  logic                     w_open;
  logic                     ar_open;
  logic                     commit_open;
  logic                     committed;
  logic [SWEEP_COUNT_W-1:0] cycles;
  logic                     symbol_cleared;
  logic                     map_written;
  logic [              1:0] map_age;
  logic [             31:0] map_index;
  logic [   CFG_DATA_W-1:0] map_data;
  logic                     commit_address;

  assign commit_address = {awaddr[AXIL_ADDR_W-1:2], 2'b00} inside {ADDR_COMMIT, ADDR_ACCOUNT_KILL,
      ADDR_FIRM_KILL, ADDR_TRADER_KILL};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open     <= 1'b0;
      w_open      <= 1'b0;
      ar_open     <= 1'b0;
      commit_open <= 1'b0;
      committed   <= 1'b0;
      cycles      <= '0;
    end else begin
      if (awvalid && awready) begin
        aw_open     <= 1'b1;
        commit_open <= commit_address;
        committed   <= 1'b0;
      end
      if (wvalid && wready) w_open <= 1'b1;
      if (cfg_valid && !clear_commit && commit_open) committed <= 1'b1;
      if (bvalid && bready) begin
        aw_open     <= 1'b0;
        w_open      <= 1'b0;
        commit_open <= 1'b0;
      end
      if (arvalid && arready) ar_open <= 1'b1;
      if (rvalid && rready) ar_open <= 1'b0;
      if (cycles <= SWEEP_COUNT_W'(SWEEP_DEPTH)) cycles <= cycles + 1'b1;
    end
  end

  // Firm map written and the rest of its ACCOUNT_RISK entry not yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_written <= 1'b0;
      map_age     <= '0;
    end else begin
      if (cfg_valid && !clear_commit) map_written <= cfg_table == CFG_ACCOUNT_FIRM;
      map_age <= {map_age[0], cfg_valid && cfg_table == CFG_ACCOUNT_FIRM};
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_valid && cfg_table == CFG_ACCOUNT_FIRM) begin
      map_index <= cfg_index;
      map_data  <= cfg_data;
    end
  end

  // Symbol cleared for the clear in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_cleared <= 1'b0;
    end else if (clear_commit) begin
      symbol_cleared <= cfg_table == CFG_SYMBOL_CLEAR;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite handshakes
  // ---------------------------------------------------------------------------
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready);

  a_silent_in_reset :
  assert property (@(posedge clk) !rst_n |-> !bvalid && !rvalid);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && awready |-> !aw_open);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> !ar_open);

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_open && w_open);

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  a_init_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !init_done);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done == (cycles >= SWEEP_COUNT_W'(SWEEP_DEPTH)));

  a_sweep_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_sweep == !init_done);

  a_sweep_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_sweep |-> SWEEP_COUNT_W'(cfg_sweep_addr) == cycles);

  // ---------------------------------------------------------------------------
  // Table commits
  // ---------------------------------------------------------------------------
  a_no_commit_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> !cfg_sweep);

  a_commit_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |=> !cfg_valid);

  a_commit_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> !$past(cfg_busy));

  // The symbol clear comes only from an insert, never from a COMMIT write
  a_register_commit_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !clear_commit |-> cfg_table inside {CFG_ACCOUNT_ORDER, CFG_ACCOUNT_RISK,
      CFG_ACCOUNT_THROTTLE, CFG_SESSION_THROTTLE, CFG_SYMBOL_ATTR, CFG_TICK_CLASS, CFG_LOT_CLASS,
      CFG_STALE_LIMIT, CFG_REF_INVALIDATE, CFG_ACCOUNT_KILL, CFG_TRADER_RISK, CFG_FIRM_RISK,
      CFG_ACCOUNT_FIRM, CFG_FIRM_KILL, CFG_TRADER_KILL});

  // Every shadow word goes out, so a table may take fields above word 3
  a_commit_whole_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !clear_commit &&
      !(cfg_table inside {CFG_ACCOUNT_KILL, CFG_FIRM_KILL, CFG_TRADER_KILL}) |->
      cfg_data == shadow);

  a_kill_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !clear_commit && cfg_table inside {CFG_ACCOUNT_KILL, CFG_FIRM_KILL,
      CFG_TRADER_KILL} |-> cfg_data[CFG_DATA_W-1:1] == '0);

  a_response_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && commit_open && bresp == RESP_OKAY |-> committed && !cfg_busy);

  // A refused write never reaches the bus
  a_refused_not_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && commit_open && bresp != RESP_OKAY |-> !committed);

  // Every index on the bus is inside its table
  a_account_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !clear_commit && cfg_table inside {CFG_ACCOUNT_ORDER, CFG_ACCOUNT_RISK,
      CFG_ACCOUNT_THROTTLE, CFG_ACCOUNT_KILL, CFG_ACCOUNT_FIRM} |-> cfg_index < 32'(N_ACCOUNTS));

  a_trader_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && cfg_table inside {CFG_TRADER_RISK, CFG_TRADER_KILL} |->
      cfg_index < 32'(N_TRADERS));

  a_firm_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && cfg_table inside {CFG_FIRM_RISK, CFG_FIRM_KILL} |-> cfg_index < 32'(N_FIRMS));

  // ---------------------------------------------------------------------------
  // Firm map ahead of its ACCOUNT_RISK entry
  // ---------------------------------------------------------------------------
  a_map_firm_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && cfg_table == CFG_ACCOUNT_FIRM |-> cfg_data[FIRM_FIELD+:16] < 16'(N_FIRMS));

  a_map_then_risk :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_age[1] |-> cfg_valid && !clear_commit && cfg_table == CFG_ACCOUNT_RISK);

  a_risk_after_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && !clear_commit && cfg_table == CFG_ACCOUNT_RISK |->
      map_age[1] && cfg_index == map_index && cfg_data == map_data);

  a_response_after_risk :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !map_written);

  // ---------------------------------------------------------------------------
  // Index clear
  // ---------------------------------------------------------------------------
  a_clear_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_commit |-> clear_valid && cfg_valid && cfg_index == 32'(clear_index));

  a_clear_data :
  assert property (@(posedge clk) disable iff (!rst_n) clear_commit |-> cfg_data == '0);

  a_clear_symbol_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_commit && cfg_table == CFG_SYMBOL_CLEAR |-> !symbol_cleared);

  a_clear_attr_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_commit && cfg_table != CFG_SYMBOL_CLEAR |->
      symbol_cleared && cfg_table == CFG_SYMBOL_ATTR);

  // The acknowledge comes with the attribute commit
  a_clear_done_after_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_done |-> clear_valid && clear_commit && cfg_table == CFG_SYMBOL_ATTR);

  // ---------------------------------------------------------------------------
  // Channels out of control
  // ---------------------------------------------------------------------------
  a_sym_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && !sym_ready |=> sym_valid && $stable(
      sym_data
  ));

  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      ctl_data
  ));

  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ));

  // A control op names only a target inside its table
  a_ctl_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid |-> ctl_data.ctl != CTL_NONE);

  a_ctl_trader :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid |-> (ctl_data.ctl == CTL_READ_TRADER) ?
      32'(ctl_data.trader) < 32'(N_TRADERS) : ctl_data.trader == '0);

  a_ctl_firm :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid |-> (ctl_data.ctl == CTL_READ_FIRM) ?
      32'(ctl_data.firm) < 32'(N_FIRMS) : ctl_data.firm == '0);

  // Completion is taken from the first cycle with a status other than busy
  a_sym_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && sym_ready |=> sym_status == SYM_ST_BUSY);

endmodule

bind pbr_control pbr_control_checker u_pbr_control_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (s_axil_awvalid),
    .awready       (s_axil_awready),
    .awaddr        (s_axil_awaddr),
    .wvalid        (s_axil_wvalid),
    .wready        (s_axil_wready),
    .bvalid        (s_axil_bvalid),
    .bready        (s_axil_bready),
    .bresp         (s_axil_bresp),
    .arvalid       (s_axil_arvalid),
    .arready       (s_axil_arready),
    .rvalid        (s_axil_rvalid),
    .rready        (s_axil_rready),
    .rdata         (s_axil_rdata),
    .rresp         (s_axil_rresp),
    .init_done     (init_done),
    .cfg_valid     (cfg.valid),
    .cfg_sweep     (cfg.sweep),
    .cfg_sweep_addr(cfg.sweep_addr),
    .cfg_busy      (cfg_busy),
    .cfg_table     (cfg.table_id),
    .cfg_index     (cfg.index),
    .cfg_data      (cfg.data),
    .shadow        (write.shadow),
    .clear_valid   (clear_valid),
    .clear_index   (clear_index),
    .clear_done    (clear_done),
    .clear_commit  (clear_commit),
    .sym_valid     (sym_cmd.valid),
    .sym_ready     (sym_cmd.ready),
    .sym_data      (sym_cmd.data),
    .sym_status    (sym_status),
    .ctl_valid     (ctl.valid),
    .ctl_ready     (ctl.ready),
    .ctl_data      (ctl.data),
    .event_valid   (evt.valid),
    .event_ready   (evt.ready),
    .event_data    (evt.data)
);
