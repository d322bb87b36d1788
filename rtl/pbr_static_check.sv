// =============================================================================
// pbr_static_check.sv : stateless checks, reference and band table
// =============================================================================

module pbr_static_check
  import pbr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [TIME_W-1:0]     tod,

    // Ops from the issue channel at c2
    pbr_chan_if.tap               issue,

    // Resolver result at c4
    pbr_chan_if.dst               sym,

    // Static result at c8
    pbr_chan_if.src               result,

    // Table commits and init sweep
    pbr_cfg_if.unit               cfg,
    output logic                  cfg_busy,

    // Kill registers and pin
    input  logic                  kill_global,
    input  logic [N_SESSIONS-1:0] kill_session,

    // Reference stream
    input  logic                  s_ref_tvalid,
    output logic                  s_ref_tready,
    input  logic [REF_W-1:0]      s_ref_tdata,
    output logic                  ref_dropped
);

  assign sym.ready     = 1'b1;
  assign result.valid  = 1'b0;
  assign result.data   = '0;
  assign cfg_busy      = 1'b0;
  assign s_ref_tready  = 1'b0;
  assign ref_dropped   = 1'b0;

endmodule
