// =============================================================================
// pbr_report_ingest.sv : execution report parser and queue
// =============================================================================

module pbr_report_ingest
  import pbr_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,

    // Execution report stream
    input  logic             s_tvalid,
    output logic             s_tready,
    input  logic [RPT_W-1:0] s_tdata,

    // Report ops to the sequencer
    pbr_chan_if.src          rpt
);

  assign s_tready  = 1'b0;
  assign rpt.valid = 1'b0;
  assign rpt.data  = '0;

endmodule
