// =============================================================================
// pbr_control.sv : control unit, init sweep and table commit bus
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_control
  import pbr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [TIME_W-1:0]        tod,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    // Registers are word aligned, so address bits 1:0 are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [1:0]               s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    // Registers are word aligned, so address bits 1:0 are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AXIL_DATA_W-1:0]   s_axil_rdata,
    output logic [1:0]               s_axil_rresp,

    // Kill pin, asynchronous
    input  logic                     kill_in,

    // Init sweep and table commits
    output logic                     init_done,
    pbr_cfg_if.ctl                   cfg,
    input  logic                     cfg_busy,

    // Kill state to the static checks
    output logic                     kill_global,
    output logic [N_SESSIONS-1:0]    kill_session,

    // Generated cancels on kill
    output kill_kind_map_t           cancel_enable,
    output logic                     walk_request,
    input  logic                     walk_active,
    input  logic                     pass_waiting,

    // Symbol commands and the index clear of an insert
    pbr_chan_if.src                  sym_cmd,
    input  sym_status_e              sym_status,
    input  logic                     clear_valid,
    input  logic [SYM_IDX_W-1:0]     clear_index,
    output logic                     clear_done,

    // Control ops through the sequencer and their results
    pbr_chan_if.src                  ctl,
    pbr_chan_if.tap                  verdict,
    input  logic [SEQ_W-1:0]         next_seq,

    // Audit events
    pbr_chan_if.src                  evt,

    // Event counts
    input  logic                     ref_dropped
);
// verilog_format: on

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  logic               sweep;
  logic [SWEEP_W-1:0] sweep_addr;
  logic               sweep_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep          <= 1'b1;
      sweep_addr     <= '0;
      sweep_finished <= 1'b0;
    end else if (sweep) begin
      if (sweep_addr == SWEEP_W'(SWEEP_DEPTH - 1)) begin
        sweep          <= 1'b0;
        sweep_finished <= 1'b1;
      end else begin
        sweep_addr <= sweep_addr + 1'b1;
      end
    end
  end

  // Gated by reset, because the flag clears only at the edge that samples reset
  assign init_done      = rst_n & sweep_finished;

  assign cfg.sweep      = sweep;
  assign cfg.sweep_addr = sweep_addr;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  pbr_control_write_if write ();
  pbr_control_event_if events ();
  pbr_control_command_if commands ();
  pbr_chan_if #(.T(audit_evt_t)) symbol_record ();

  pbr_control_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .init_done     (init_done),
      .cfg_busy      (cfg_busy),
      .sym_status    (sym_status),
      .walk_active   (walk_active),
      .pass_waiting  (pass_waiting),
      .write         (write),
      .events        (events),
      .commands      (commands),
      .verdict       (verdict),
      .ref_dropped   (ref_dropped)
  );

  pbr_control_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .tod          (tod),
      .next_seq     (next_seq),
      .cfg_busy     (cfg_busy),
      .kill_in      (kill_in),
      .kill_global  (kill_global),
      .kill_session (kill_session),
      .cancel_enable(cancel_enable),
      .walk_request (walk_request),
      .write        (write),
      .events       (events),
      .symbol_record(symbol_record),
      .evt          (evt)
  );

  pbr_control_commands u_commands (
      .clk          (clk),
      .rst_n        (rst_n),
      .tod          (tod),
      .next_seq     (next_seq),
      .init_done    (init_done),
      .write        (write),
      .commands     (commands),
      .sym_cmd      (sym_cmd),
      .sym_status   (sym_status),
      .clear_valid  (clear_valid),
      .clear_index  (clear_index),
      .clear_done   (clear_done),
      .symbol_record(symbol_record),
      .ctl          (ctl),
      .verdict      (verdict)
  );

  // ---------------------------------------------------------------------------
  // Table commit bus
  // ---------------------------------------------------------------------------
  // A clear and a register commit never launch in the same cycle
  logic clear_commit;

  assign clear_commit = commands.clear_commit;

  assign cfg.valid = write.commit_valid | clear_commit;
  assign cfg.table_id = clear_commit ? commands.clear_table : write.table_id;
  assign cfg.index = clear_commit ? 32'(commands.clear_index) : write.index;
  assign cfg.data = clear_commit ? '0 : write.from_shadow ? write.shadow : CFG_DATA_W'(write.value);

endmodule
