// =============================================================================
// pbr_control.sv : AXI4-Lite registers, limit commits, kill and init
// =============================================================================

module pbr_control
  import pbr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [TIME_W-1:0]        tod,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [1:0]               s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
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

    // Symbol commands
    pbr_chan_if.src                  sym_cmd,
    input  sym_status_e              sym_status,

    // Control ops through the sequencer and their results
    pbr_chan_if.src                  ctl,
    pbr_chan_if.tap                  verdict,
    input  logic [SEQ_W-1:0]         next_seq,

    // Audit events
    pbr_chan_if.src                  evt,

    // Event counts
    input  logic                     ref_dropped
);

  assign s_axil_awready = 1'b0;
  assign s_axil_wready  = 1'b0;
  assign s_axil_bvalid  = 1'b0;
  assign s_axil_bresp   = '0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rvalid  = 1'b0;
  assign s_axil_rdata   = '0;
  assign s_axil_rresp   = '0;
  assign init_done      = 1'b0;
  assign cfg.valid      = 1'b0;
  assign cfg.table_id   = CFG_NONE;
  assign cfg.index      = '0;
  assign cfg.data       = '0;
  assign cfg.sweep      = 1'b0;
  assign cfg.sweep_addr = '0;
  assign kill_global    = 1'b0;
  assign kill_session   = '0;
  assign sym_cmd.valid  = 1'b0;
  assign sym_cmd.data   = '0;
  assign ctl.valid      = 1'b0;
  assign ctl.data       = '0;
  assign evt.valid      = 1'b0;
  assign evt.data       = '0;

endmodule
