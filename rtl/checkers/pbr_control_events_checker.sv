// =============================================================================
// pbr_control_events_checker.sv : kill pin record and audit slot assertions
// =============================================================================

module pbr_control_events_checker
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Synchronized pin
    input logic kill_pin,
    input logic kill_pin_previous,
    input logic pin_change,

    // Waiting and held pin records
    input logic              pin_fire,
    input logic              waiting_valid,
    input audit_evt_t        waiting,
    input logic       [31:0] held_count,
    input logic              held_value,

    // Symbol record into its slot
    input logic symbol_valid,
    input logic symbol_ready,

    // Audit channel
    input logic       event_valid,
    input logic       event_ready,
    input audit_evt_t event_data,

    // Walk requests
    input kill_kind_map_t cancel_enable,
    input logic           walk_request
);

  localparam int unsigned TOTAL_W = 64;
  localparam logic [31:0] SCOPE_PIN = 32'd3;

  typedef logic [TOTAL_W-1:0] total_t;

  logic [31:0] waiting_count;
  logic        waiting_value;

  assign waiting_count = waiting.data[63:32];
  assign waiting_value = waiting.data[0];

  // ---------------------------------------------------------------------------
  // Edge and record totals
  // ---------------------------------------------------------------------------
  // Edges seen before this cycle, and edges carried by records taken before it.
  // A saturated count no longer adds up, so the sum is not checked after one.
  total_t edges;
  total_t recorded;
  total_t pending;
  logic   saturated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edges     <= '0;
      recorded  <= '0;
      saturated <= 1'b0;
    end else begin
      edges <= edges + TOTAL_W'(pin_change);
      if (pin_fire) recorded <= recorded + TOTAL_W'(waiting_count);
      if (held_count == '1 || (waiting_valid && waiting_count == '1)) saturated <= 1'b1;
    end
  end

  assign pending = TOTAL_W'(waiting_valid ? waiting_count : 32'd0) + TOTAL_W'(held_count);

  // ---------------------------------------------------------------------------
  // Counting invariant
  // ---------------------------------------------------------------------------
  a_edges_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !saturated |-> edges == recorded + pending);

  a_waiting_counts :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_valid |-> waiting_count != '0);

  a_held_behind_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) held_count != '0 |-> waiting_valid);

  // The newest record carries the pin value after its last edge
  a_held_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_count != '0 |-> held_value == kill_pin_previous);

  a_waiting_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_valid && held_count == '0 |-> waiting_value == kill_pin_previous);

  a_pin_change :
  assert property (@(posedge clk) disable iff (!rst_n) pin_change == (kill_pin ^ kill_pin_previous));

  // ---------------------------------------------------------------------------
  // Record format
  // ---------------------------------------------------------------------------
  a_waiting_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_valid |-> waiting.kind == AUD_KILL && waiting.table_id == CFG_NONE &&
      waiting.index == SCOPE_PIN && waiting.data[31:1] == '0 && waiting.data[255:64] == '0);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_waiting_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_valid && !pin_fire |=> waiting_valid && $stable(
      waiting
  ));

  a_fire_takes_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      pin_fire |-> waiting_valid && event_valid && event_ready && event_data == waiting);

  a_held_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      pin_fire && held_count != '0 |=> waiting_valid && waiting_count >= $past(
      held_count
  ));

  a_symbol_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) symbol_valid |-> symbol_ready);

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------
  // With every enable clear no walk is requested, so the walker stays idle
  a_no_walk_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) walk_request |-> $past(cancel_enable) != '0);

endmodule

bind pbr_control_events pbr_control_events_checker u_pbr_control_events_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .kill_pin         (kill_pin),
    .kill_pin_previous(kill_pin_previous),
    .pin_change       (pin_change),
    .pin_fire         (pin_fire),
    .waiting_valid    (pin_waiting_valid),
    .waiting          (pin_waiting),
    .held_count       (held_count),
    .held_value       (held_value),
    .symbol_valid     (symbol_record.valid),
    .symbol_ready     (symbol_record.ready),
    .event_valid      (evt.valid),
    .event_ready      (evt.ready),
    .event_data       (evt.data),
    .cancel_enable    (cancel_on_kill),
    .walk_request     (walk_request)
);
