// =============================================================================
// pbr_audit.sv : audit record generator
// =============================================================================

module pbr_audit
  import pbr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,

    // Decisions and report outcomes at c9
    pbr_chan_if.tap            verdict,

    // Limit write, kill and symbol events from control
    pbr_chan_if.dst            evt,

    // Audit stream
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic [AUDIT_W-1:0] m_tdata,

    // One pulse per credited record that has left the buffer
    output logic               audit_credit
);

  assign evt.ready    = 1'b0;
  assign m_tvalid     = 1'b0;
  assign m_tdata      = '0;
  assign audit_credit = 1'b0;

endmodule
