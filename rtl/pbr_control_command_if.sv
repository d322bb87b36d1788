// =============================================================================
// pbr_control_command_if.sv : symbol, clear and control op status
// =============================================================================

interface pbr_control_command_if;

  import pbr_pkg::*;

  // Symbol command
  logic                             symbol_start;
  logic                             symbol_reject;
  logic                             symbol_taken;
  logic                             symbol_busy;

  // Index clear of an insert, on the table commit bus
  logic                             commit_held;
  logic                             clear_commit;
  cfg_table_e                       clear_table;
  logic       [SYM_IDX_W-1:0]       clear_index;

  // Control op
  logic                             control_busy;
  logic                             control_taken;
  logic                             control_ok;
  logic       [          3:0][63:0] control_result;

  modport commands(
      output symbol_start,
      output symbol_reject,
      output symbol_taken,
      output symbol_busy,
      output commit_held,
      output clear_commit,
      output clear_table,
      output clear_index,
      output control_busy,
      output control_taken,
      output control_ok,
      output control_result
  );

  modport sequencer(
      input symbol_start,
      input symbol_reject,
      input symbol_taken,
      input symbol_busy,
      input commit_held,
      input clear_commit,
      input clear_table,
      input clear_index,
      input control_busy,
      input control_taken,
      input control_ok,
      input control_result
  );

endinterface
