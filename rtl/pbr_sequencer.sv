// =============================================================================
// pbr_sequencer.sv : op issue, credits and hazard hold
// =============================================================================

module pbr_sequencer
  import pbr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               enable,
    input  logic [TIME_W-1:0]  tod,

    // Sources
    pbr_chan_if.dst            req[N_PORTS],
    pbr_chan_if.dst            rpt,
    pbr_chan_if.dst            ctl,

    // Issue channel, op valid at c2
    pbr_chan_if.src            issue,

    // Credit returns
    input  logic [N_PORTS-1:0] resp_credit,
    input  logic               audit_credit,

    // Sequence number that the next issued op receives
    output logic [SEQ_W-1:0]   next_seq
);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign req[p].ready = 1'b0;
  end

  assign rpt.ready   = 1'b0;
  assign ctl.ready   = 1'b0;
  assign issue.valid = 1'b0;
  assign issue.data  = '0;
  assign next_seq    = '0;

endmodule
