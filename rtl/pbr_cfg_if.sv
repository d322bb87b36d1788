// =============================================================================
// pbr_cfg_if.sv : table commit and init sweep bus from control
// =============================================================================

interface pbr_cfg_if;

  import pbr_pkg::*;

  // Commit of one table entry, taken in the cycle it is valid
  logic                           valid;
  cfg_table_e                     table_id;
  logic [31:0]                    index;
  logic [CFG_DATA_W-1:0]          data;

  // Init sweep, one address per cycle
  logic                           sweep;
  logic [SWEEP_W-1:0]             sweep_addr;

  modport ctl(output valid, output table_id, output index, output data, output sweep,
              output sweep_addr);

  modport unit(input valid, input table_id, input index, input data, input sweep,
               input sweep_addr);

endinterface
