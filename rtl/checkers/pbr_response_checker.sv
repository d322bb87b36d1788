// =============================================================================
// pbr_response_checker.sv : response buffer and stream assertions
// =============================================================================

module pbr_response_checker
  import pbr_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    verdict_valid,
    input logic                                    verdict_ready,
    input op_kind_e                                verdict_kind,
    input logic                                    verdict_generated,
    input logic     [N_PORTS-1:0]                  buffer_write,
    input logic     [N_PORTS-1:0]                  buffer_room,
    input logic     [N_PORTS-1:0]                  m_tvalid,
    input logic     [N_PORTS-1:0]                  m_tready,
    input logic     [N_PORTS-1:0][     AXIS_W-1:0] m_tdata,
    input logic     [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_tkeep,
    input logic     [N_PORTS-1:0]                  m_tlast
);

  // Verdicts always taken
  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_ready);

  // Credits keep every buffer from overflowing
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_write & ~buffer_room) == '0);

  // Probes and generated cancels are not answered
  a_no_probe_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_kind == OP_PROBE |-> buffer_write == '0);

  a_no_generated_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_generated |-> buffer_write == '0);

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> m_tvalid == '0);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    // Stream rules
    a_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid[p] && !m_tready[p] |=> m_tvalid[p] && $stable(
        m_tdata[p]
    ) && $stable(
        m_tlast[p]
    ));

    a_keep :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid[p] |-> m_tkeep[p] == '1);

    // Two beats per record
    a_last_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid[p] && m_tready[p] && !m_tlast[p] |=> m_tvalid[p] && m_tlast[p]);
  end

endmodule

bind pbr_response pbr_response_checker u_pbr_response_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .verdict_valid    (verdict.valid),
    .verdict_ready    (verdict.ready),
    .verdict_kind     (verdict.data.kind),
    .verdict_generated(verdict.data.generated),
    .buffer_write     (buffer_write),
    .buffer_room      (buffer_room),
    .m_tvalid         (m_tvalid),
    .m_tready         (m_tready),
    .m_tdata          (m_tdata),
    .m_tkeep          (m_tkeep),
    .m_tlast          (m_tlast)
);
