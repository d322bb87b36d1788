// =============================================================================
// pbr_commit_group.sv : order book, exposure and throttles around the commit
// =============================================================================

module pbr_commit_group
  import pbr_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,

    // Ops from the issue channel at c2
    pbr_chan_if.dst issue,

    // Static result at c8
    pbr_chan_if.dst stat,

    // Verdict at c9
    pbr_chan_if.src verdict,

    // Table commits and init sweep
    pbr_cfg_if.unit cfg
);

  assign issue.ready   = 1'b1;
  assign stat.ready    = 1'b1;
  assign verdict.valid = 1'b0;
  assign verdict.data  = '0;

endmodule
