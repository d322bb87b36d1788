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
    input logic     report_valid,
    input logic     report_ready,
    input rpt_req_t report_data
);

  // Closed before init
  a_closed :
  assert property (@(posedge clk) !rst_n || !enable |-> !s_tready);

  // Op held until taken
  a_report_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && !report_ready |=> report_valid && $stable(
      report_data
  ));

  // Well-formed reports name a port of the build
  a_report_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && !report_data.malformed |-> 32'(report_data.port) < N_PORTS);

  // Malformed reports carry no type
  a_malformed_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_data.malformed |-> report_data.rpt == RPT_NONE);

endmodule

bind pbr_report_ingest pbr_report_ingest_checker u_pbr_report_ingest_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (enable),
    .s_tready    (s_tready),
    .report_valid(report.valid),
    .report_ready(report.ready),
    .report_data (report.data)
);
