// =============================================================================
// pbr_control_event_if.sv : kill state and audit slots to the sequencer
// =============================================================================

interface pbr_control_event_if;

  import pbr_pkg::*;

  // Kill registers and the synchronized pin
  logic                            kill_bit;
  logic           [N_SESSIONS-1:0] session_kill;
  logic                            kill_pin;

  // Kinds of kill that send generated cancels
  kill_kind_map_t                  cancel_enable;

  // A kill write that changes its register, and whether its own slot is taken
  logic                            global_change;
  logic                            global_hold;
  logic                            session_change;
  logic                            session_hold;

  // Limit-write record not yet taken by the audit stream
  logic                            write_slot_busy;

  modport events(
      output kill_bit,
      output session_kill,
      output kill_pin,
      output cancel_enable,
      output global_change,
      output global_hold,
      output session_change,
      output session_hold,
      output write_slot_busy
  );

  modport sequencer(
      input kill_bit,
      input session_kill,
      input kill_pin,
      input cancel_enable,
      input global_change,
      input global_hold,
      input session_change,
      input session_hold,
      input write_slot_busy
  );

endinterface
