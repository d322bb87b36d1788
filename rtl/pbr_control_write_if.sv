// =============================================================================
// pbr_control_write_if.sv : register write in progress inside control
// =============================================================================

interface pbr_control_write_if;

  import pbr_pkg::*;

  // Held write, decoded in the cycle it starts
  logic                        start;
  logic       [           2:0] command;
  logic                        select_kill;
  logic                        kill_value;
  logic                        kill_enable;
  logic                        select_session_kill;
  logic       [N_SESSIONS-1:0] session_mask;
  logic       [N_SESSIONS-1:0] session_enable;
  logic                        select_cancel_on_kill;
  logic       [KILL_KINDS-1:0] cancel_mask;
  logic       [KILL_KINDS-1:0] cancel_mask_enable;

  // Shadow entry, word k in bits 32k+31 to 32k
  logic       [CFG_DATA_W-1:0] shadow;

  // Write sequencer phases
  logic                        commit_cycle;
  logic                        settle;
  logic                        symbol_wait;
  logic                        symbol_send;
  logic                        control_wait;

  // Table commit of a COMMIT or ACCOUNT_KILL write
  logic                        commit_valid;
  cfg_table_e                  table_id;
  logic       [          31:0] index;
  logic                        from_shadow;
  logic                        value;
  logic                        class_commit;
  logic                        class_wait;
  logic                        launch_ok;
  logic                        commit_launch;

  modport regs(
      output start,
      output command,
      output kill_value,
      output kill_enable,
      output session_mask,
      output session_enable,
      output select_kill,
      output select_session_kill,
      output select_cancel_on_kill,
      output cancel_mask,
      output cancel_mask_enable,
      output shadow,
      output commit_cycle,
      output settle,
      output symbol_wait,
      output symbol_send,
      output control_wait,
      output commit_valid,
      output table_id,
      output index,
      output from_shadow,
      output value,
      output class_commit,
      output class_wait,
      output launch_ok,
      output commit_launch
  );

  modport unit(
      input start,
      input command,
      input kill_value,
      input kill_enable,
      input session_mask,
      input session_enable,
      input select_kill,
      input select_session_kill,
      input select_cancel_on_kill,
      input cancel_mask,
      input cancel_mask_enable,
      input shadow,
      input commit_cycle,
      input settle,
      input symbol_wait,
      input symbol_send,
      input control_wait,
      input commit_valid,
      input table_id,
      input index,
      input from_shadow,
      input value,
      input class_commit,
      input class_wait,
      input launch_ok,
      input commit_launch
  );

endinterface
