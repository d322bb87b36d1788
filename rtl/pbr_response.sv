// =============================================================================
// pbr_response.sv : verdict encoding and per-port response streams
// =============================================================================

module pbr_response
  import pbr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,

    // Verdicts at c9
    pbr_chan_if.dst                                verdict,

    // Response streams
    output logic [N_PORTS-1:0]                     m_tvalid,
    input  logic [N_PORTS-1:0]                     m_tready,
    output logic [N_PORTS-1:0][AXIS_W-1:0]         m_tdata,
    output logic [N_PORTS-1:0][AXIS_KEEP_W-1:0]    m_tkeep,
    output logic [N_PORTS-1:0]                     m_tlast,

    // One pulse per record that has left its buffer
    output logic [N_PORTS-1:0]                     resp_credit
);

  assign verdict.ready = 1'b1;
  assign m_tvalid      = '0;
  assign m_tdata       = '0;
  assign m_tkeep       = '0;
  assign m_tlast       = '0;
  assign resp_credit   = '0;

endmodule
