// =============================================================================
// pbr_symbol_resolver.sv : cuckoo symbol lookup and background inserter
// =============================================================================

module pbr_symbol_resolver
  import pbr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,

    // Ops from the issue channel, lookup at c2
    pbr_chan_if.tap     issue,

    // Result at c4
    pbr_chan_if.src     result,

    // Insert, delete and class commands from control
    pbr_chan_if.dst     cmd,
    output sym_status_e status,

    // Init sweep
    pbr_cfg_if.unit     cfg
);

  assign result.valid = 1'b0;
  assign result.data  = '0;
  assign cmd.ready    = 1'b0;
  assign status       = SYM_ST_IDLE;

endmodule
