// =============================================================================
// pbr_ingress.sv : strategy port adapter
// =============================================================================

module pbr_ingress
  import pbr_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,

    // Strategy stream
    input  logic                   s_tvalid,
    output logic                   s_tready,
    input  logic [AXIS_W-1:0]      s_tdata,
    input  logic [AXIS_KEEP_W-1:0] s_tkeep,
    input  logic                   s_tlast,

    // Payload beats to the egress buffer of this port
    pbr_chan_if.src                payload,

    // One request per frame to the sequencer
    pbr_chan_if.src                req
);

  assign s_tready      = 1'b0;
  assign payload.valid = 1'b0;
  assign payload.data  = '0;
  assign req.valid     = 1'b0;
  assign req.data      = '0;

endmodule
