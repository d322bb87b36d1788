// =============================================================================
// pbr_mass_cancel_formal.sv : walker pass and key queue proof harness
// =============================================================================

module pbr_mass_cancel_formal
  import pbr_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          walk_request,
    input logic                                          walk_ready,
    input logic         [PROBE_KEYS-1:0]                 found,
    input probe_key_t   [PROBE_KEYS-1:0]                 keys,
    input logic                                          verdict_valid,
    input logic                                          verdict_generated,
    input gen_outcome_e                                  verdict_outcome,
    input logic         [ SESSION_W-1:0]                 verdict_session,
    input logic         [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room
);

  localparam int unsigned POSITIONS = BOOK_BUCKETS + 1;
  localparam int unsigned POSITION_W = $clog2(POSITIONS);
  localparam int unsigned PASS_W = $clog2(POSITIONS + 1);
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned FLIGHT_W = 3;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(walk_req_t)) walk_c ();
  pbr_chan_if #(.T(verdict_t)) verdict_c ();

  logic          walk_active;
  logic          pass_waiting;
  probe_result_t probe_result;
  verdict_t      verdict;

  assign walk_c.ready    = walk_ready;
  assign verdict_c.valid = verdict_valid;
  assign verdict_c.ready = 1'b1;
  assign verdict_c.data  = verdict;

  always_comb begin
    verdict             = '0;
    verdict.generated   = verdict_generated;
    verdict.gen_outcome = verdict_outcome;
    verdict.session     = verdict_session;
  end

  pbr_mass_cancel dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .walk_request(walk_request),
      .walk_active (walk_active),
      .pass_waiting(pass_waiting),
      .walk        (walk_c),
      .probe_result(probe_result),
      .verdict     (verdict_c),
      .cancel_room (cancel_room)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  logic issue;
  logic issue_probe;
  logic issue_cancel;
  logic take_probe;

  assign issue        = walk_c.valid && walk_ready;
  assign issue_probe  = issue && walk_c.data.probe;
  assign issue_cancel = issue && !walk_c.data.probe;
  assign take_probe   = dut.take_probe;

  // The book answers every probe three cycles after its issue
  logic [2:0] probe_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) probe_delay <= '0;
    else probe_delay <= {probe_delay[1:0], issue_probe};
  end

  always_comb begin
    probe_result       = '0;
    probe_result.valid = probe_delay[2];
    probe_result.found = probe_delay[2] ? found : '0;
    probe_result.keys  = keys;
  end

  // A generated verdict follows an issued generated cancel
  logic [4:0] cancels_out;
  logic       generated_fire;

  assign generated_fire = verdict_valid && verdict_generated;

  always_ff @(posedge clk) begin
    if (!rst_n) cancels_out <= '0;
    else cancels_out <= cancels_out + 5'(issue_cancel) - 5'(generated_fire);
  end

  // Generated cancels issued in the last four cycles
  logic [3:0] issue_history;

  always_ff @(posedge clk) begin
    if (!rst_n) issue_history <= '0;
    else issue_history <= {issue_history[2:0], issue_cancel};
  end

  // Ops held in the output buffer, by kind
  logic [1:0] buffered_probes;
  logic [1:0] buffered_cancels;

  always_comb begin
    buffered_probes  = '0;
    buffered_cancels = '0;
    if (dut.u_offer_buffer.main_valid) begin
      if (dut.u_offer_buffer.main_data.probe) buffered_probes = buffered_probes + 1'b1;
      else buffered_cancels = buffered_cancels + 1'b1;
    end
    if (dut.u_offer_buffer.skid_valid) begin
      if (dut.u_offer_buffer.skid_data.probe) buffered_probes = buffered_probes + 1'b1;
      else buffered_cancels = buffered_cancels + 1'b1;
    end
  end

  always_comb assume (!generated_fire || cancels_out != '0);
  always_comb assume (cancels_out < 5'd24);

  // ---------------------------------------------------------------------------
  // Visits of the current pass
  // ---------------------------------------------------------------------------
  logic [POSITION_W-1:0] position;
  logic [ POSITIONS-1:0] visited;
  logic                  pass_seen;
  logic                  pass_load;

  assign position  = dut.at_cam ? POSITION_W'(POSITIONS - 1) : POSITION_W'(dut.bucket);
  assign pass_load = dut.start || dut.extra_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visited   <= '0;
      pass_seen <= 1'b0;
    end else if (pass_load) begin
      visited   <= '0;
      pass_seen <= 1'b1;
    end else if (take_probe) begin
      visited[position] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Key queue never overflows
      a_queue_bound : assert (dut.queue_count <= COUNT_W'(QUEUE_DEPTH));
      a_reserved_bound : assert (dut.reserved <= COUNT_W'(QUEUE_DEPTH));
      // Summed one bit wider, so that no wrapped sum can match
      a_reserved :
      assert ((COUNT_W + 1)'(dut.reserved) == (COUNT_W + 1)'(dut.queue_count)
              + (COUNT_W + 1)'(dut.head_valid)
              + (COUNT_W + 1)'(PROBE_KEYS) * (COUNT_W + 1)'(dut.probes_in_flight));

      // Every bucket and the CAM once per pass
      a_visit_once : assert (!(take_probe && !pass_load) || !visited[position]);
      a_visit_all :
      assert (!(take_probe && !pass_load && dut.probes_left == PASS_W'(1))
              || (visited | (POSITIONS'(1) << position)) == '1);

      // No walker op without a walk, and no wait for room during one
      a_no_op_idle : assert (!walk_c.valid || walk_active);
      a_status : assert (!(walk_active && pass_waiting));

      // Room is held back for exactly the generated cancels in the buffer
      // and those issued in the last four cycles
      a_untested :
      assert (dut.untested == 3'(buffered_cancels) + 3'(issue_history[0]) + 3'(issue_history[1])
              + 3'(issue_history[2]) + 3'(issue_history[3]));
      a_room_take : assert (!dut.take_cancel || (dut.out_of_room & ~dut.stalled) == '0);

      // The buffer is empty once the walk is idle
      a_idle_empty : assert (!dut.walk_idle || (!walk_c.valid && dut.offer_ready));
    end
  end

  // Reachability, checked in cover mode
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_pass_end : cover (take_probe && !pass_load && dut.probes_left == PASS_W'(1));
      c_queue_full :
      cover (dut.reserved == COUNT_W'(QUEUE_DEPTH) && dut.queue_count > COUNT_W'(16));
      c_extra_pass : cover (dut.extra_start);
      c_extended : cover (dut.start && dut.probes_left != '0 && pass_seen);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  logic [PASS_W-1:0] done;

  assign done = pass_seen ? PASS_W'(POSITIONS) - dut.probes_left : '0;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_flight :
      assert (dut.probes_in_flight == FLIGHT_W'(buffered_probes) + FLIGHT_W'(probe_delay[0])
              + FLIGHT_W'(probe_delay[1]) + FLIGHT_W'(probe_delay[2]));
      h_pass : assert (dut.probes_left <= PASS_W'(POSITIONS));
      h_pass_seen : assert (pass_seen || dut.probes_left == '0);
      h_cam : assert (!dut.at_cam || dut.bucket == '0);
      h_bucket : assert (POSITION_W'(dut.bucket) < POSITION_W'(BOOK_BUCKETS));
      h_cancels : assert (dut.cancels_in_flight == cancels_out + 5'(buffered_cancels));
      h_buffered : assert (dut.buffered_cancels == buffered_cancels);
      h_skid : assert (!dut.u_offer_buffer.skid_valid || dut.u_offer_buffer.main_valid);
      h_history : assert (dut.untested_history == issue_history);
    end
  end

  // The last `done` probes named the positions just behind the pointer
  for (genvar p = 0; p < POSITIONS; p++) begin : g_visit
    logic [POSITION_W-1:0] behind;

    always_comb begin
      if (position > POSITION_W'(p)) behind = position - POSITION_W'(p) - 1'b1;
      else behind = POSITION_W'(POSITIONS) + position - POSITION_W'(p) - 1'b1;
    end

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_visited : assert (visited[p] == (PASS_W'(behind) < done));
      end
    end
  end

endmodule
