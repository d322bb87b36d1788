// =============================================================================
// pbr_egress.sv : egress switch, sync module and session arbiters
// =============================================================================

module pbr_egress
  import pbr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,

    // Payload beats from every port
    pbr_chan_if.dst                                 payload[N_PORTS],

    // Verdicts in issue order
    pbr_chan_if.tap                                 verdict,

    // Session streams
    output logic [N_SESSIONS-1:0]                   m_tvalid,
    input  logic [N_SESSIONS-1:0]                   m_tready,
    output logic [N_SESSIONS-1:0][AXIS_W-1:0]       m_tdata,
    output logic [N_SESSIONS-1:0][AXIS_KEEP_W-1:0]  m_tkeep,
    output logic [N_SESSIONS-1:0]                   m_tlast,
    output logic [N_SESSIONS-1:0][TID_W-1:0]        m_tid
);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign payload[p].ready = 1'b0;
  end

  assign m_tvalid = '0;
  assign m_tdata  = '0;
  assign m_tkeep  = '0;
  assign m_tlast  = '0;
  assign m_tid    = '0;

endmodule
