// =============================================================================
// pbr_mass_cancel_checker.sv : walker pass, key queue and status assertions
// =============================================================================

module pbr_mass_cancel_checker
  import pbr_pkg::*;
#(
    parameter int unsigned POSITIONS       = BOOK_BUCKETS + 1,
    parameter int unsigned PASS_W          = 14,
    parameter int unsigned START_DELAY     = 5,
    parameter int unsigned QUEUE_DEPTH     = 32,
    parameter int unsigned COUNT_W         = 6,
    parameter int unsigned FLIGHT_W        = 3,
    parameter int unsigned CANCEL_FLIGHT_W = 5,
    parameter int unsigned BUFFER_SLOTS    = 2,
    parameter int unsigned BUFFER_W        = 2,
    parameter int unsigned UNTESTED_W      = 3
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                           walk_request,
    input logic                                           walk_active,
    input logic                                           pass_waiting,
    input logic                                           walk_valid,
    input logic                                           walk_ready,
    input walk_req_t                                      walk_data,
    input probe_result_t                                  probe_result,
    input logic                                           verdict_generated,
    input logic          [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room,

    // Walker state
    input logic                       at_cam,
    input logic [     BOOK_BKT_W-1:0] bucket,
    input logic [         PASS_W-1:0] probes_left,
    input logic [        COUNT_W-1:0] reserved,
    input logic [       FLIGHT_W-1:0] probes_in_flight,
    input logic [        COUNT_W-1:0] queue_count,
    input logic                       head_valid,
    input logic [CANCEL_FLIGHT_W-1:0] cancels_in_flight,
    input logic [     N_SESSIONS-1:0] marked,
    input logic                       start,
    input logic                       extra_start,
    input logic                       walk_idle,
    input logic [     N_SESSIONS-1:0] out_of_room,
    input logic [     N_SESSIONS-1:0] stalled,

    // Output buffer
    input logic                       offer_valid,
    input logic                       offer_ready,
    input walk_req_t                  offer_data,
    input logic      [   COUNT_W-1:0] reserved_now,
    input logic      [  BUFFER_W-1:0] buffered_cancels,
    input logic      [UNTESTED_W-1:0] untested
);

  // Result of a probe, in c4, three cycles after its issue in c1
  localparam int unsigned PROBE_LATENCY = 3;

  logic take;
  logic take_probe;
  logic take_cancel;
  logic issue;
  logic issue_probe;
  logic issue_cancel;
  logic busy;

  assign take = offer_valid && offer_ready;
  assign take_probe = take && offer_data.probe;
  assign take_cancel = take && !offer_data.probe;
  assign issue = walk_valid && walk_ready;
  assign issue_probe = issue && walk_data.probe;
  assign issue_cancel = issue && !walk_data.probe;
  assign busy = (probes_left != '0) || (probes_in_flight != '0) || (queue_count != '0) ||
      head_valid || (cancels_in_flight != '0);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !walk_ready |=> walk_valid && walk_data == $past(
      walk_data
  ));

  a_probe_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && walk_data.probe |-> walk_data.port == '0 && walk_data.coid == '0
      && walk_data.book0 == '0 && walk_data.book1 == '0 && (!walk_data.cam
      || walk_data.bucket == '0));

  a_cancel_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && !walk_data.probe |-> !walk_data.cam && walk_data.bucket == '0
      && walk_data.book0 == hash_book(
      1'b0, walk_data.port, walk_data.coid
  ) && walk_data.book1 == hash_book(
      1'b1, walk_data.port, walk_data.coid
  ));

  // ---------------------------------------------------------------------------
  // Key queue room
  // ---------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(QUEUE_DEPTH));

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved == queue_count + COUNT_W'(head_valid)
      + COUNT_W'(PROBE_KEYS) * COUNT_W'(probes_in_flight) && reserved <= COUNT_W'(QUEUE_DEPTH));

  // Keys counted from the results and the generated cancels taken, the head
  // and the keys arriving in this cycle included, plus eight for every probe
  // taken whose result has not arrived
  localparam int unsigned TALLY_W = 8;

  logic [TALLY_W-1:0] keys_held;
  logic [TALLY_W-1:0] keys_arriving;
  logic [TALLY_W-1:0] probes_out;
  logic [TALLY_W-1:0] keys_reserved;

  assign keys_arriving = probe_result.valid ? TALLY_W'($countones(probe_result.found)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keys_held  <= '0;
      probes_out <= '0;
    end else begin
      keys_held  <= keys_held + keys_arriving - TALLY_W'(take_cancel);
      probes_out <= probes_out + TALLY_W'(take_probe) - TALLY_W'(probe_result.valid);
    end
  end

  assign keys_reserved = keys_held + keys_arriving
      + TALLY_W'(PROBE_KEYS) * (probes_out - TALLY_W'(probe_result.valid));

  a_reserved_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      keys_reserved <= TALLY_W'(QUEUE_DEPTH) && TALLY_W'(reserved_now) == keys_reserved);

  a_probe_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_probe |-> probes_left != '0 && reserved_now <= COUNT_W'(QUEUE_DEPTH - PROBE_KEYS));

  a_cancel_queued :
  assert property (@(posedge clk) disable iff (!rst_n) take_cancel |-> head_valid);

  // A probe goes ahead of a generated cancel, and the buffer never idles
  // while an op is allowed
  a_probe_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      probes_left != '0 && reserved_now <= COUNT_W'(QUEUE_DEPTH - PROBE_KEYS)
      |-> offer_valid && offer_data.probe);

  a_cancel_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && (out_of_room & ~stalled) == '0 |-> offer_valid);

  // One result per probe, at a fixed distance
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_result.valid |-> probes_in_flight != '0);

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_probe |-> ##PROBE_LATENCY probe_result.valid);

  a_result_matched :
  assert property (@(posedge clk) disable iff (!rst_n) probe_result.valid |-> $past(
      issue_probe, PROBE_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // Ready is registered, so it never waits on the offer
  a_buffer_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !offer_ready |-> walk_valid);

  a_buffered_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_cancels <= BUFFER_W'(BUFFER_SLOTS) && (walk_valid || buffered_cancels == '0));

  a_buffered_count :
  assert property (@(posedge clk) disable iff (!rst_n) buffered_cancels == $past(
      buffered_cancels
  ) + BUFFER_W'($past(
      take_cancel
  )) - BUFFER_W'($past(
      issue_cancel
  )));

  // An op is offered a cycle or more after its take
  a_no_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_valid |=> !walk_valid || $past(take));

  a_idle_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> !walk_valid && offer_ready);

  // ---------------------------------------------------------------------------
  // Pointer and walk end
  // ---------------------------------------------------------------------------
  a_cam_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) at_cam |-> bucket == '0);

  a_probe_names_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid && offer_data.probe |-> offer_data.cam == at_cam && offer_data.bucket == bucket);

  a_pointer_step :
  assert property (@(posedge clk) disable iff (!rst_n) take_probe |=> ($past(
      at_cam
  ) ? (!at_cam && bucket == '0) : ($past(
      bucket
  ) == BOOK_BKT_W'(BOOK_BUCKETS - 1)) ? (at_cam && bucket == '0) : (!at_cam && bucket == $past(
      bucket
  ) + 1'b1)));

  a_pointer_still :
  assert property (@(posedge clk) disable iff (!rst_n) !take_probe |=> at_cam == $past(
      at_cam
  ) && bucket == $past(
      bucket
  ));

  a_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) probes_left <= PASS_W'(POSITIONS));

  a_start_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_request |-> ##START_DELAY probes_left == PASS_W'(POSITIONS));

  a_pass_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      start || extra_start |=> probes_left == PASS_W'(POSITIONS));

  a_pass_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start && !extra_start |=> probes_left == $past(
      probes_left
  ) - PASS_W'($past(
      take_probe
  )));

  // Every bucket and the CAM exactly once per pass
  logic [POSITIONS-1:0] visited;
  logic [   PASS_W-1:0] visited_count;
  logic [   PASS_W-1:0] position;

  assign position = at_cam ? PASS_W'(POSITIONS - 1) : PASS_W'(bucket);

  always_ff @(posedge clk) begin
    if (!rst_n || start || extra_start) begin
      visited       <= '0;
      visited_count <= '0;
    end else if (take_probe) begin
      visited[position] <= 1'b1;
      visited_count     <= visited_count + 1'b1;
    end
  end

  a_visit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_probe && !start && !extra_start |-> !visited[position]);

  a_visit_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_probe && !start && !extra_start && probes_left == PASS_W'(1)
      |-> visited_count == PASS_W'(POSITIONS - 1));

  // ---------------------------------------------------------------------------
  // Extra pass and status
  // ---------------------------------------------------------------------------
  a_cancel_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_generated |-> cancels_in_flight != '0);

  // A generated cancel is taken only while every session that is not
  // stalled has room, counting the cancels whose room test is not yet seen
  a_room_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cancel |-> (out_of_room & ~stalled) == '0);

  // A generated cancel is untested from the cycle after its take until its
  // room test, four cycles after its issue
  localparam int unsigned ROOM_TEST_LATENCY = 4;

  logic [ROOM_TEST_LATENCY-1:0] issued_before;
  logic [          TALLY_W-1:0] untested_count;
  logic [       N_SESSIONS-1:0] short_of_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_before  <= '0;
      untested_count <= '0;
    end else begin
      issued_before <= {issued_before[ROOM_TEST_LATENCY-2:0], issue_cancel};
      untested_count <= untested_count + TALLY_W'(take_cancel)
                      - TALLY_W'(issued_before[ROOM_TEST_LATENCY-1]);
    end
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_short
    assign short_of_room[s] = 32'(cancel_room[s]) <= 32'(untested_count);
  end

  a_untested_count :
  assert property (@(posedge clk) disable iff (!rst_n) TALLY_W'(untested) == untested_count);

  a_out_of_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_room == short_of_room);

  logic [N_SESSIONS-1:0] has_room;

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_room
    assign has_room[s] = cancel_room[s] != '0;
  end

  a_extra_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      extra_start |-> walk_idle && marked != '0 && (marked & ~has_room) == '0);

  a_active_request :
  assert property (@(posedge clk) disable iff (!rst_n) walk_request |=> walk_active);

  a_active_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy || extra_start |=> walk_active);

  a_idle_when_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walk_active && !pass_waiting |-> !busy && marked == '0);

  a_waiting_marked :
  assert property (@(posedge clk) disable iff (!rst_n) pass_waiting |-> marked != '0);

  a_waiting_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_waiting && walk_active));

  a_no_op_without_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> walk_active);

  // Reachability
  c_pass_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_probe && probes_left == PASS_W'(1) && !start);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) reserved == COUNT_W'(QUEUE_DEPTH));
  c_extra_pass :
  cover property (@(posedge clk) disable iff (!rst_n) extra_start);

endmodule

bind pbr_mass_cancel pbr_mass_cancel_checker #(
    .POSITIONS      (POSITIONS),
    .PASS_W         (PASS_W),
    .START_DELAY    (START_DELAY),
    .QUEUE_DEPTH    (QUEUE_DEPTH),
    .COUNT_W        (COUNT_W),
    .FLIGHT_W       (FLIGHT_W),
    .CANCEL_FLIGHT_W(CANCEL_FLIGHT_W),
    .BUFFER_SLOTS   (BUFFER_SLOTS),
    .BUFFER_W       (BUFFER_W),
    .UNTESTED_W     (UNTESTED_W)
) u_pbr_mass_cancel_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .walk_request     (walk_request),
    .walk_active      (walk_active),
    .pass_waiting     (pass_waiting),
    .walk_valid       (walk.valid),
    .walk_ready       (walk.ready),
    .walk_data        (walk.data),
    .probe_result     (probe_result),
    .verdict_generated(verdict_generated),
    .cancel_room      (cancel_room),
    .at_cam           (at_cam),
    .bucket           (bucket),
    .probes_left      (probes_left),
    .reserved         (reserved),
    .probes_in_flight (probes_in_flight),
    .queue_count      (queue_count),
    .head_valid       (head_valid),
    .cancels_in_flight(cancels_in_flight),
    .marked           (marked),
    .start            (start),
    .extra_start      (extra_start),
    .walk_idle        (walk_idle),
    .out_of_room      (out_of_room),
    .stalled          (stalled),
    .offer_valid      (offer_valid),
    .offer_ready      (offer_ready),
    .offer_data       (offer_data),
    .reserved_now     (reserved_now),
    .buffered_cancels (buffered_cancels),
    .untested         (untested)
);
