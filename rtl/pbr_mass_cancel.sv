// =============================================================================
// pbr_mass_cancel.sv : mass-cancel walker over the book index
// =============================================================================

module pbr_mass_cancel
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk request from control and walk status
    input  logic walk_request,
    output logic walk_active,
    output logic pass_waiting,

    // Probes and generated cancels to the sequencer
    pbr_chan_if.src walk,

    // Probe results, one per probe in probe order
    input probe_result_t probe_result,

    // Verdict tap
    pbr_chan_if.tap verdict,

    // Generator FIFO room count per session
    input logic [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Every bucket of the index, then the overflow CAM
  localparam int unsigned POSITIONS = BOOK_BUCKETS + 1;
  localparam int unsigned PASS_W = $clog2(POSITIONS + 1);

  // The request pulse comes one cycle after the kill takes effect. The first
  // probe of its pass is taken START_DELAY cycles after the pulse and issued
  // from the output buffer a cycle or more later, when every order approved
  // before the kill has written its index way.
  localparam int unsigned START_DELAY = 5;

  localparam int unsigned QUEUE_DEPTH = 4 * PROBE_KEYS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(PROBE_KEYS + 1);
  localparam int unsigned FLIGHT_W = $clog2(QUEUE_DEPTH / PROBE_KEYS + 1);

  // Generated cancels between take and verdict, bounded by the pipeline depth
  localparam int unsigned CANCEL_FLIGHT_W = 5;

  // Room is taken four cycles after issue and shows on cancel_room one cycle
  // later, so the cancels still in the output buffer and those issued in the
  // last four cycles are not in the count yet
  localparam int unsigned BUFFER_SLOTS = 2;
  localparam int unsigned BUFFER_W = $clog2(BUFFER_SLOTS + 1);
  localparam int unsigned UNTESTED_SLOTS = 4;
  localparam int unsigned UNTESTED_W = $clog2(BUFFER_SLOTS + UNTESTED_SLOTS + 1);

  // Above the longest out-of-room run of a working session at the largest
  // build, 2,330 cycles for one turn of the room hold with 16 ports
  localparam int unsigned STALL_TIME = 4096;
  localparam int unsigned STALL_W = $clog2(STALL_TIME + 1);

  // ---------------------------------------------------------------------------
  // Offer into the output buffer
  // ---------------------------------------------------------------------------
  logic                        at_cam;
  logic       [BOOK_BKT_W-1:0] bucket;
  logic       [    PASS_W-1:0] probes_left;
  logic       [   COUNT_W-1:0] reserved;
  logic       [   COUNT_W-1:0] reserved_now;
  logic                        probe_room;
  logic                        head_valid;
  probe_key_t                  head_key;
  logic       [BOOK_BKT_W-1:0] head_book0;
  logic       [BOOK_BKT_W-1:0] head_book1;

  logic                        probe_allowed;
  logic                        cancel_allowed;
  logic                        offer_valid;
  logic                        offer_ready;
  walk_req_t                   offer_data;
  logic                        take;
  logic                        take_probe;
  logic                        take_cancel;

  // A probe goes only when the queue has room for every key that it and the
  // probes in flight can return
  assign probe_allowed = (probes_left != '0) && probe_room;

  assign offer_valid   = probe_allowed || cancel_allowed;

  always_comb begin
    offer_data = '0;
    if (probe_allowed) begin
      offer_data.probe  = 1'b1;
      offer_data.cam    = at_cam;
      offer_data.bucket = bucket;
    end else begin
      offer_data.port  = head_key.port;
      offer_data.coid  = head_key.coid;
      offer_data.book0 = head_book0;
      offer_data.book1 = head_book1;
    end
  end

  assign take        = offer_valid && offer_ready;
  assign take_probe  = take && probe_allowed;
  assign take_cancel = take && !probe_allowed;

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // The sequencer sees registered ops and its pick lands on registers. An op
  // in the buffer keeps its place under back-pressure, so a result landing in
  // the key queue never changes what is offered.
  logic                issue;
  logic                issue_cancel;
  logic [BUFFER_W-1:0] buffered_cancels;

  pbr_eb2 #(
      .T(walk_req_t)
  ) u_offer_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer_valid),
      .in_ready (offer_ready),
      .in_data  (offer_data),
      .out_valid(walk.valid),
      .out_ready(walk.ready),
      .out_data (walk.data)
  );

  assign issue        = walk.valid && walk.ready;
  assign issue_cancel = issue && !walk.data.probe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffered_cancels <= '0;
    end else begin
      buffered_cancels <= buffered_cancels + BUFFER_W'(take_cancel) - BUFFER_W'(issue_cancel);
    end
  end

  // ---------------------------------------------------------------------------
  // Start point and walk end
  // ---------------------------------------------------------------------------
  logic [START_DELAY-2:0] request_delay;
  logic                   start;
  logic                   extra_start;
  logic                   walk_idle;

  assign start = request_delay[START_DELAY-2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_delay <= '0;
    end else begin
      request_delay <= {request_delay[START_DELAY-3:0], walk_request};
    end
  end

  // A request moves the end to one whole pass from its start point, so the
  // probe taken in the start cycle itself is not counted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probes_left <= '0;
    end else if (start || extra_start) begin
      probes_left <= PASS_W'(POSITIONS);
    end else if (take_probe) begin
      probes_left <= probes_left - 1'b1;
    end
  end

  // Bucket pointer, the CAM after the last bucket
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket <= '0;
      at_cam <= 1'b0;
    end else if (take_probe) begin
      if (at_cam) begin
        at_cam <= 1'b0;
      end else if (bucket == BOOK_BKT_W'(BOOK_BUCKETS - 1)) begin
        bucket <= '0;
        at_cam <= 1'b1;
      end else begin
        bucket <= bucket + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Probes in flight and key room
  // ---------------------------------------------------------------------------
  logic [FLIGHT_W-1:0] probes_in_flight;
  logic [  RANK_W-1:0] key_rank         [PROBE_KEYS];
  logic [  RANK_W-1:0] found_count;
  logic                pop;

  always_comb begin
    found_count = '0;
    for (int k = 0; k < PROBE_KEYS; k++) begin
      key_rank[k] = found_count;
      found_count = found_count + RANK_W'(probe_result.found[k]);
    end
    if (!probe_result.valid) found_count = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probes_in_flight <= '0;
    end else begin
      probes_in_flight <= probes_in_flight + FLIGHT_W'(take_probe) - FLIGHT_W'(probe_result.valid);
    end
  end

  // Keys returned and not yet taken, the head included, plus the most that
  // the probes in flight can still return. A probe counts from its take, so
  // the result arriving in this cycle frees its unused keys at once to keep
  // one probe a cycle going through the buffer's extra cycle.
  logic [COUNT_W-1:0] free_keys;

  assign reserved_now = reserved
      - (probe_result.valid ? COUNT_W'(PROBE_KEYS) - COUNT_W'(found_count) : '0);

  // Room for one more probe, the same test as reserved_now against the queue
  // depth less PROBE_KEYS. The found count is compared with the free keys
  // rather than summed into the reservation, to keep the result bus off a
  // carry chain.
  assign free_keys = COUNT_W'(QUEUE_DEPTH) - reserved;
  assign probe_room = probe_result.valid ? (free_keys >= COUNT_W'(found_count))
                                         : (free_keys >= COUNT_W'(PROBE_KEYS));

  // Each sum is formed ahead of the late take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (take_probe) begin
      reserved <= reserved_now + COUNT_W'(PROBE_KEYS);
    end else if (take_cancel) begin
      reserved <= reserved_now - 1'b1;
    end else begin
      reserved <= reserved_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Key queue
  // ---------------------------------------------------------------------------
  probe_key_t               keys          [QUEUE_DEPTH];
  logic       [COUNT_W-1:0] write_pointer;
  logic       [COUNT_W-1:0] read_pointer;
  logic       [COUNT_W-1:0] queue_count;
  logic       [QUEUE_W-1:0] read_entry;

  // The found keys of one result land in consecutive entries, in way order
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
    logic       [QUEUE_W-1:0] offset;
    logic                     write;
    probe_key_t               data;

    assign offset = QUEUE_W'(e) - write_pointer[QUEUE_W-1:0];

    always_comb begin
      write = 1'b0;
      data  = '0;
      for (int k = 0; k < PROBE_KEYS; k++) begin
        if (probe_result.found[k] && QUEUE_W'(key_rank[k]) == offset) begin
          write = probe_result.valid;
          data  = probe_result.keys[k];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write) keys[e] <= data;
    end
  end

  // The pointers carry one bit past the entry index, so their difference is
  // the fill. A count register would put the late pop in front of an adder.
  assign queue_count = write_pointer - read_pointer;
  assign read_entry  = read_pointer[QUEUE_W-1:0];
  assign pop         = (queue_count != '0) && (!head_valid || take_cancel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      write_pointer <= write_pointer + COUNT_W'(found_count);
      read_pointer  <= read_pointer + COUNT_W'(pop);
    end
  end

  // Head key and its buckets, registered ahead of the offer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (pop) begin
      head_valid <= 1'b1;
    end else if (take_cancel) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head_key   <= keys[read_entry];
      head_book0 <= hash_book(1'b0, keys[read_entry].port, keys[read_entry].coid);
      head_book1 <= hash_book(1'b1, keys[read_entry].port, keys[read_entry].coid);
    end
  end

  // ---------------------------------------------------------------------------
  // Room hold
  // ---------------------------------------------------------------------------
  // A generated cancel waits while a session that is not stalled is out of
  // room. Its own session is not known before the book reads the record.
  logic [UNTESTED_SLOTS-1:0]              untested_history;
  logic [    UNTESTED_W-1:0]              untested;
  logic [    N_SESSIONS-1:0]              out_of_room;
  logic [    N_SESSIONS-1:0]              stalled;
  logic [    N_SESSIONS-1:0][STALL_W-1:0] stall_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      untested_history <= '0;
    end else begin
      untested_history <= {untested_history[UNTESTED_SLOTS-2:0], issue_cancel};
    end
  end

  always_comb begin
    untested = UNTESTED_W'(buffered_cancels);
    for (int slot = 0; slot < UNTESTED_SLOTS; slot++) begin
      untested = untested + UNTESTED_W'(untested_history[slot]);
    end
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    assign out_of_room[s] = (GEN_ROOM_W + UNTESTED_W)'(cancel_room[s])
        <= (GEN_ROOM_W + UNTESTED_W)'(untested);
    assign stalled[s] = (stall_count[s] == STALL_W'(STALL_TIME));

    always_ff @(posedge clk) begin
      if (!rst_n || !out_of_room[s]) begin
        stall_count[s] <= '0;
      end else if (!stalled[s]) begin
        stall_count[s] <= stall_count[s] + 1'b1;
      end
    end
  end

  assign cancel_allowed = head_valid && ((out_of_room & ~stalled) == '0);

  // ---------------------------------------------------------------------------
  // Generated cancels in flight and sessions without room
  // ---------------------------------------------------------------------------
  logic                       verdict_generated;
  logic [CANCEL_FLIGHT_W-1:0] cancels_in_flight;
  logic [     N_SESSIONS-1:0] marked;
  logic [     N_SESSIONS-1:0] mark;

  assign verdict_generated = verdict.valid && verdict.ready && verdict.data.generated;

  always_comb begin
    mark = '0;
    if (verdict_generated && verdict.data.gen_outcome == GEN_NO_ROOM) begin
      mark[verdict.data.session] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancels_in_flight <= '0;
    end else begin
      cancels_in_flight <= cancels_in_flight + CANCEL_FLIGHT_W'(take_cancel)
                         - CANCEL_FLIGHT_W'(verdict_generated);
    end
  end

  // The extra pass waits until nothing of the walk is left, so no later
  // verdict of it can mark a session that the pass has already cleared
  assign walk_idle = (request_delay == '0) && (probes_left == '0) && (probes_in_flight == '0) &&
      (queue_count == '0) && !head_valid && (cancels_in_flight == '0);

  always_comb begin
    logic [N_SESSIONS-1:0] has_room;
    for (int s = 0; s < N_SESSIONS; s++) has_room[s] = (cancel_room[s] != '0);
    extra_start = walk_idle && (marked != '0) && ((marked & ~has_room) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
    end else begin
      marked <= (extra_start ? '0 : marked) | mark;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // An extra pass that starts at once shows as active from the next cycle,
  // so both bits are never 0 between a walk and its extra pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active  <= 1'b0;
      pass_waiting <= 1'b0;
    end else begin
      walk_active  <= walk_request || !walk_idle || extra_start;
      pass_waiting <= walk_idle && (marked != '0) && !extra_start && !walk_request;
    end
  end

endmodule
