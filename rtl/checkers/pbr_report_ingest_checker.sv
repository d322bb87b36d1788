// =============================================================================
// pbr_report_ingest_checker.sv : report stream handshake assertions
// =============================================================================

module pbr_report_ingest_checker
  import pbr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    input logic     s_tready,
    input logic     rpt_valid,
    input logic     rpt_ready,
    input rpt_req_t rpt_data
);

  // Closed before init
  a_closed :
  assert property (@(posedge clk) !rst_n || !enable |-> !s_tready);

  // Op held until taken
  a_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_valid && !rpt_ready |=> rpt_valid && $stable(
      rpt_data
  ));

  // Well-formed reports name a port of the build
  a_rpt_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_valid && !rpt_data.malformed |-> 32'(rpt_data.port) < N_PORTS);

endmodule

bind pbr_report_ingest pbr_report_ingest_checker u_pbr_report_ingest_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (enable),
    .s_tready (s_tready),
    .rpt_valid(rpt.valid),
    .rpt_ready(rpt.ready),
    .rpt_data (rpt.data)
);
