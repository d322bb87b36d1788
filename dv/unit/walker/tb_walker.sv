// =============================================================================
// tb_walker.sv : mass-cancel walker against a stub book
// =============================================================================

module tb_walker;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Rules under test
  // ---------------------------------------------------------------------------
  localparam int POSITIONS = BOOK_BUCKETS + 1;
  localparam int PROBE_LATENCY = 3;
  localparam int VERDICT_LATENCY = 8;
  localparam int QUEUE_KEYS = 32;
  localparam int CAM_ENTRIES = 8;
  localparam int STALL_TIME = 4096;
  localparam int BUFFER_SLOTS = 2;
  localparam longint WATCHDOG = 2000000;

  // Start point, counted from the request cycle, which is the cycle before
  // the request pulse. The probes of its pass are taken into the output
  // buffer from the cycle before it.
  localparam int START_POINT = 7;
  localparam int TAKE_START = START_POINT - 2;

  typedef struct {
    bit                   valid;
    logic [PORT_W-1:0]    port;
    logic [COID_W-1:0]    coid;
    logic [SESSION_W-1:0] session;
  } entry_t;

  typedef struct {
    longint            cycle;
    logic [PORT_W-1:0] port;
    logic [COID_W-1:0] coid;
  } key_t;

  typedef struct {
    walk_req_t op;
    longint    earliest;
  } buffered_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                           clk = 1'b0;
  logic                                           rst_n;
  logic                                           walk_request;
  logic                                           walk_active;
  logic                                           walk_ready;
  probe_result_t                                  probe_result;
  logic                                           verdict_valid;
  verdict_t                                       verdict_data;
  logic          [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room;

  always #5 clk = ~clk;

  pbr_chan_if #(.T(walk_req_t)) walk_c ();
  pbr_chan_if #(.T(verdict_t)) verdict_c ();

  assign walk_c.ready    = walk_ready;
  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;
  assign verdict_c.ready = 1'b1;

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

  // The readiness and room rules apply where an op is taken into the
  // walker's output buffer, which the ports do not show
  logic      take_valid;
  logic      take_ready;
  walk_req_t take_data;

  assign take_valid = dut.u_offer_buffer.in_valid;
  assign take_ready = dut.u_offer_buffer.in_ready;
  assign take_data  = dut.u_offer_buffer.in_data;

  // ---------------------------------------------------------------------------
  // Stub book: index contents, answered three cycles after each probe
  // ---------------------------------------------------------------------------
  entry_t              bank      [          2] [BOOK_BUCKETS][BOOK_WAYS];
  entry_t              cam       [CAM_ENTRIES];
  entry_t              by_key    [string];
  logic   [COID_W-1:0] next_coid;

  function automatic string key_name(logic [PORT_W-1:0] port, logic [COID_W-1:0] coid);
    return $sformatf("%0d:%0d", port, coid);
  endfunction

  function automatic void clear_book();
    foreach (bank[b, k, w]) bank[b][k][w].valid = 0;
    foreach (cam[e]) cam[e].valid = 0;
    by_key.delete();
  endfunction

  // Each order goes where the book would put it: bank 0 or 1 of its own
  // buckets, else the CAM
  function automatic void fill_book(int orders);
    for (int i = 0; i < orders; i++) begin
      entry_t e;
      logic [BOOK_BKT_W-1:0] home[2];
      bit placed;
      e.valid   = 1;
      e.port    = PORT_W'($urandom_range(N_PORTS - 1));
      e.coid    = next_coid;
      e.session = SESSION_W'($urandom_range(N_SESSIONS - 1));
      next_coid++;
      home[0] = hash_book(1'b0, e.port, e.coid);
      home[1] = hash_book(1'b1, e.port, e.coid);
      placed  = 0;
      for (int b = 0; b < 2 && !placed; b++) begin
        for (int w = 0; w < BOOK_WAYS && !placed; w++) begin
          if (!bank[b][home[b]][w].valid) begin
            bank[b][home[b]][w] = e;
            placed = 1;
          end
        end
      end
      for (int c = 0; c < CAM_ENTRIES && !placed; c++) begin
        if (!cam[c].valid) begin
          cam[c] = e;
          placed = 1;
        end
      end
      if (placed) by_key[key_name(e.port, e.coid)] = e;
    end
  endfunction

  function automatic probe_result_t answer(walk_req_t probe);
    probe_result_t r;
    r = '0;
    r.valid = 1'b1;
    for (int k = 0; k < PROBE_KEYS; k++) begin
      entry_t e;
      if (probe.cam) e = cam[k];
      else e = bank[k/BOOK_WAYS][probe.bucket][k%BOOK_WAYS];
      if (e.valid) begin
        r.found[k]     = 1'b1;
        r.keys[k].port = e.port;
        r.keys[k].coid = e.coid;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int    ready_percent;
  int    orders;
  int    stalled_session;

  // ---------------------------------------------------------------------------
  // Room credits, generator FIFOs and session links
  // ---------------------------------------------------------------------------
  // Room is taken four cycles after a cancel's issue when a credit is free,
  // returned in its verdict cycle when it does not commit, and returned by
  // the FIFO once its message has taken four cycles on the link.
  typedef struct {
    longint cycle;
    int     session;
    string  name;
    bit     took;
    bit     pending;
  } cancel_t;

  int            credits          [N_SESSIONS];
  longint        written          [N_SESSIONS] [$];
  longint        credit_due       [N_SESSIONS] [$];
  longint        link_free        [N_SESSIONS];
  int            committed        [N_SESSIONS];
  longint        last_beat;
  bit            link_up          [N_SESSIONS];
  int            stall_cycles     [N_SESSIONS];
  bit            stall_seen       [N_SESSIONS];
  cancel_t       cancels          [         $];
  longint        pick_cycles      [         $];
  int            sent_count       [string];
  bit            pending_order    [string];
  buffered_t     buffer           [         $];
  longint        pass_earliest;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int            errors;
  longint        cycle;
  probe_result_t pending_results  [         $];
  longint        pending_cycles   [         $];
  key_t          expected_keys    [         $];
  verdict_t      pending_verdicts [         $];
  longint        verdict_cycles   [         $];
  int            probes_in_flight;
  int            probes_left;
  longint        request_cycles   [         $];
  int            last_position;
  int            probes_total;
  int            cancels_total;
  int            no_room_count;
  int            extra_passes;
  int            cancels_flight;
  int            held_cycles;
  bit            marked           [N_SESSIONS];
  longint        active_cycles;

  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int position_of(walk_req_t probe);
    return probe.cam ? POSITIONS - 1 : int'(probe.bucket);
  endfunction

  function automatic bit walk_idle();
    return probes_left == 0 && probes_in_flight == 0 && expected_keys.size() == 0 &&
        cancels_flight == 0 && buffer.size() == 0;
  endfunction

  function automatic bit any_marked();
    foreach (marked[s]) if (marked[s]) return 1;
    return 0;
  endfunction

  function automatic bit marked_have_room();
    foreach (marked[s]) if (marked[s] && cancel_room[s] == '0) return 0;
    return 1;
  endfunction

  // Generated cancels in the output buffer and those issued in the four
  // cycles before this one
  function automatic int untested();
    int count;
    count = 0;
    foreach (buffer[k]) if (!buffer[k].op.probe) count++;
    foreach (pick_cycles[k]) if (pick_cycles[k] >= cycle - 4) count++;
    return count;
  endfunction

  function automatic bit room_blocks();
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (int'(cancel_room[s]) <= untested() && stall_cycles[s] < STALL_TIME) return 1;
    end
    return 0;
  endfunction

  function automatic void reset_model();
    pending_results.delete();
    pending_cycles.delete();
    expected_keys.delete();
    pending_verdicts.delete();
    verdict_cycles.delete();
    request_cycles.delete();
    cancels.delete();
    pick_cycles.delete();
    probes_in_flight = 0;
    probes_left      = 0;
    cancels_flight   = 0;
    last_position    = -1;
    pass_earliest    = 0;
    buffer.delete();
    foreach (marked[s]) begin
      marked[s]  = 0;
      credits[s] = GEN_FIFO_DEPTH;
      written[s].delete();
      credit_due[s].delete();
      link_free[s]    = 0;
      stall_cycles[s] = 0;
    end
  endfunction

  // Model of this cycle, compared with the DUT at the falling edge. The
  // model's counts are those of the start of the cycle until its end.
  always @(negedge clk) begin
    bit take;
    bit start_now;
    bit extra_now;
    bit blocked;
    bit probe_ready;
    int untested_now;
    int keys_now;
    int flight_now;
    if (!rst_n) begin
      reset_model();
    end else begin
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
      while (pick_cycles.size() > 0 && pick_cycles[0] < cycle - 4) void'(pick_cycles.pop_front());

      // Start point of a request, and the extra pass once the walk is over
      start_now = 0;
      while (request_cycles.size() > 0 && request_cycles[0] + TAKE_START <= cycle) begin
        pass_earliest = request_cycles.pop_front() + START_POINT - 1;
        start_now = 1;
      end
      if (start_now) probes_left = POSITIONS;
      extra_now = !start_now && request_cycles.size() == 0 && walk_idle() && any_marked()
          && marked_have_room();

      // Buffer occupancy at the start of the cycle: the walker takes an op
      // while fewer than two are held, and offers the oldest
      untested_now = untested();
      blocked = room_blocks();
      if (blocked && expected_keys.size() > 0) held_cycles++;
      if (walk_c.valid && !walk_active) fail("walker op while no walk is active");
      if (take_ready != (buffer.size() < BUFFER_SLOTS)) begin
        fail($sformatf("buffer ready %b with %0d ops held", take_ready, buffer.size()));
      end
      if (walk_c.valid != (buffer.size() > 0)) begin
        fail($sformatf(
             "offer valid %b with %0d ops taken and not issued", walk_c.valid, buffer.size()));
      end else if (walk_c.valid && walk_c.data != buffer[0].op) begin
        fail("offer is not the oldest op taken");
      end

      // Keys of a result arriving in this cycle count as queued
      keys_now   = expected_keys.size();
      flight_now = probes_in_flight;
      if (probe_result.valid) begin
        flight_now--;
        for (int k = 0; k < PROBE_KEYS; k++) keys_now += int'(probe_result.found[k]);
      end
      probe_ready = probes_left > 0 && keys_now + PROBE_KEYS * (flight_now + 1) <= QUEUE_KEYS;

      // No idle take while an op is ready, a probe ahead of a generated
      // cancel, and a generated cancel only while every session that is not
      // stalled has room
      take = take_valid && take_ready;
      if (take_ready && !take && probe_ready) fail("no probe taken while the queue has room");
      if (take_ready && !take && !blocked && expected_keys.size() > 0 &&
          expected_keys[0].cycle + 2 <= cycle) begin
        fail("no generated cancel taken while a key waits and every session has room");
      end
      if (take && probe_ready && !take_data.probe) fail("generated cancel taken ahead of a probe");
      if (take && !take_data.probe && blocked) begin
        fail("generated cancel taken while a session that is not stalled is out of room");
      end

      // Issue from the buffer
      if (walk_c.valid && walk_ready) begin
        buffered_t head;
        head = buffer.pop_front();
        if (cycle < head.earliest) begin
          fail($sformatf("probe issued %0d cycles before its start point", head.earliest - cycle));
        end
        if (walk_c.data.probe) begin
          pending_results.push_back(answer(walk_c.data));
          pending_cycles.push_back(cycle + PROBE_LATENCY);
        end else begin
          string name;
          name = key_name(walk_c.data.port, walk_c.data.coid);
          if (walk_c.data.book0 != hash_book(
                  1'b0, walk_c.data.port, walk_c.data.coid
              ) || walk_c.data.book1 != hash_book(
                  1'b1, walk_c.data.port, walk_c.data.coid
              )) begin
            fail($sformatf("generated cancel for %s names the wrong buckets", name));
          end
          pick_cycles.push_back(cycle);
          if (by_key.exists(name)) begin
            cancels.push_back('{cycle, int'(by_key[name].session), name, 1'b0, 1'b0});
          end else begin
            fail($sformatf("generated cancel for %s, which is not in the book", name));
          end
        end
      end

      // Take into the buffer, offered from the next cycle
      if (take && take_data.probe) begin
        int position;
        position = position_of(take_data);
        if (probes_left == 0) fail("probe after the end of the walk");
        if (!probe_ready) begin
          fail($sformatf("probe with %0d keys queued and %0d probes in flight", keys_now, flight_now
               ));
        end
        if (last_position >= 0 && position != (last_position + 1) % POSITIONS) begin
          fail($sformatf("probe of position %0d after %0d", position, last_position));
        end
        if (last_position < 0 && position != 0) begin
          fail($sformatf("first probe after reset names position %0d", position));
        end
        last_position = position;
        if (probes_left > 0) probes_left--;
        probes_in_flight++;
        probes_total++;
        buffer.push_back('{take_data, pass_earliest});
      end else if (take) begin
        key_t  want;
        string name;
        name = key_name(take_data.port, take_data.coid);
        if (expected_keys.size() == 0) begin
          fail($sformatf("generated cancel for %s with no key returned", name));
        end else begin
          want = expected_keys.pop_front();
          if (want.port != take_data.port || want.coid != take_data.coid) begin
            fail($sformatf(
                 "generated cancel for %s, expected %s", name, key_name(want.port, want.coid)));
          end
        end
        cancels_total++;
        cancels_flight++;
        buffer.push_back('{take_data, 0});
      end
      if (walk_active) active_cycles++;

      // Room test four cycles after issue, verdict eight cycles after it
      foreach (cancels[k]) begin
        if (cancels[k].cycle + 4 == cycle) begin
          cancels[k].pending = pending_order.exists(cancels[k].name);
          cancels[k].took    = credits[cancels[k].session] > 0;
          if (cancels[k].took) credits[cancels[k].session]--;
        end
        if (cancels[k].cycle + VERDICT_LATENCY - 1 == cycle) begin
          verdict_t v;
          v = '0;
          v.kind = OP_CANCEL;
          v.generated = 1'b1;
          v.session = SESSION_W'(cancels[k].session);
          if (cancels[k].pending) v.gen_outcome = GEN_CANCEL_PENDING;
          else if (!cancels[k].took) v.gen_outcome = GEN_NO_ROOM;
          else v.gen_outcome = GEN_SENT;
          v.approve = (v.gen_outcome == GEN_SENT);
          pending_verdicts.push_back(v);
          verdict_cycles.push_back(cycle + 1);
        end
      end
      while (cancels.size() > 0 && cancels[0].cycle + VERDICT_LATENCY <= cycle) begin
        cancel_t done;
        done = cancels.pop_front();
        if (done.took && !done.pending) begin
          written[done.session].push_back(cycle);
          committed[done.session]++;
          pending_order[done.name] = 1;
          if (!sent_count.exists(done.name)) sent_count[done.name] = 0;
          sent_count[done.name]++;
        end else if (done.took) begin
          credits[done.session]++;
        end
      end

      // Result and verdict of this cycle, taken in at its end
      if (probe_result.valid) begin
        probes_in_flight--;
        for (int k = 0; k < PROBE_KEYS; k++) begin
          if (probe_result.found[k]) begin
            expected_keys.push_back('{cycle, probe_result.keys[k].port, probe_result.keys[k].coid});
          end
        end
      end
      if (verdict_valid) begin
        cancels_flight--;
        if (verdict_data.gen_outcome == GEN_NO_ROOM) begin
          marked[verdict_data.session] = 1;
          no_room_count++;
        end
      end
      if (extra_now) begin
        probes_left   = POSITIONS;
        pass_earliest = 0;
        foreach (marked[s]) marked[s] = 0;
        extra_passes++;
      end

      // Session links: a message written in its verdict cycle has its four
      // beats from two cycles later, and its entry is freed in the cycle after
      // the last beat
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (written[s].size() > 0 && link_up[s] && cycle >= written[s][0] + 2 &&
            cycle >= link_free[s]) begin
          void'(written[s].pop_front());
          link_free[s] = cycle + 4;
          last_beat = cycle + 3;
          credit_due[s].push_back(cycle + 4);
        end
        if (credit_due[s].size() > 0 && credit_due[s][0] == cycle) begin
          void'(credit_due[s].pop_front());
          credits[s]++;
        end
        if (int'(cancel_room[s]) <= untested_now) begin
          if (stall_cycles[s] < STALL_TIME) stall_cycles[s]++;
          if (stall_cycles[s] == STALL_TIME) stall_seen[s] = 1;
        end else begin
          stall_cycles[s] = 0;
        end
      end
    end
  end

  // Results, verdicts and room counts driven for the next cycle
  always @(posedge clk) begin
    probe_result  <= '0;
    verdict_valid <= 1'b0;
    verdict_data  <= '0;
    if (rst_n) begin
      if (pending_cycles.size() > 0 && pending_cycles[0] == cycle + 1) begin
        probe_result <= pending_results.pop_front();
        void'(pending_cycles.pop_front());
      end
      if (verdict_cycles.size() > 0 && verdict_cycles[0] == cycle + 1) begin
        verdict_valid <= 1'b1;
        verdict_data  <= pending_verdicts.pop_front();
        void'(verdict_cycles.pop_front());
      end
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      cancel_room[s] <= rst_n ? GEN_ROOM_W'(credits[s]) : GEN_ROOM_W'(GEN_FIFO_DEPTH);
    end
    walk_ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic request_walk();
    @(posedge clk);
    walk_request <= 1'b1;
    @(posedge clk);
    walk_request <= 1'b0;
    request_cycles.push_back(cycle);
  endtask

  task automatic wait_walk_end();
    do @(posedge clk); while (walk_active || pass_waiting || request_cycles.size() > 0);
    repeat (4) @(posedge clk);
    if (!walk_idle() || any_marked()) fail("walk status fell while the walk had work left");
  endtask

  // Every order in the book sent the given number of times
  task automatic check_sent(input int times, input string what);
    foreach (by_key[name]) begin
      int seen;
      seen = sent_count.exists(name) ? sent_count[name] : 0;
      if (seen != times) begin
        fail($sformatf("%s: order %s sent %0d times, expected %0d", what, name, seen, times));
        break;
      end
    end
    sent_count.delete();
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // One whole pass from a request, with the given share of ready cycles.
  // With every cycle free for the walker, the walk time is held to the
  // specification's bound.
  task automatic test_pass();
    longint request_cycle;
    longint bound;
    longint issue_bound;
    longint egress_bound;
    fill_book(orders);
    foreach (committed[s]) committed[s] = 0;
    last_beat = 0;
    request_walk();
    request_cycle = cycle - 1;
    wait_walk_end();
    while (last_beat >= cycle) @(posedge clk);
    check_sent(1, "one pass");
    if (no_room_count != 0) begin
      fail($sformatf("%0d generated cancels ended without room on working links", no_room_count));
    end
    if (ready_percent == 100) begin
      issue_bound  = POSITIONS + cancels_total;
      egress_bound = 0;
      foreach (committed[s]) begin
        if (4 * committed[s] > egress_bound) egress_bound = 4 * committed[s];
      end
      bound = 7 + ((issue_bound > egress_bound) ? issue_bound : egress_bound) + 256 + 64 * N_PORTS;
      $display("walk time %0d cycles, bound %0d (issue %0d, egress %0d)",
               last_beat - request_cycle, bound, issue_bound, egress_bound);
      if (last_beat - request_cycle > bound) begin
        fail($sformatf(
             "walk time %0d cycles over the bound of %0d", last_beat - request_cycle, bound));
      end
    end
  endtask

  // A request during a walk runs one whole pass from its own start point
  task automatic test_extend();
    fill_book(orders);
    request_walk();
    repeat ($urandom_range(POSITIONS / 4, POSITIONS)) @(posedge clk);
    request_walk();
    repeat ($urandom_range(10, POSITIONS / 2)) @(posedge clk);
    request_walk();
    wait_walk_end();
    if (probes_total < POSITIONS + 2) begin
      fail($sformatf("extended walk took %0d probes", probes_total));
    end
    check_sent(1, "extended walk");

    // A second walk, later, finds every order cancel-pending
    request_walk();
    wait_walk_end();
    check_sent(0, "walk after the extended one");
  endtask

  // A session whose link stops holds the walk back for the stall time, is
  // then passed over and marked, and the extra pass follows its room
  task automatic test_stall();
    fill_book(orders);
    link_up[stalled_session] = 0;
    request_walk();
    wait (probes_total > 0);
    do @(posedge clk); while (!(probes_left == 0 && walk_idle()));
    repeat (20) @(posedge clk);
    if (!stall_seen[stalled_session]) fail("the stopped session never stalled");
    if (held_cycles < STALL_TIME) fail($sformatf("walk held for %0d cycles only", held_cycles));
    if (no_room_count == 0) fail("no generated cancel met the stalled session");
    if (walk_active || !pass_waiting) begin
      fail($sformatf("status %b%b while the extra pass waits", pass_waiting, walk_active));
    end
    link_up[stalled_session] = 1;
    wait_walk_end();
    if (extra_passes == 0) fail("no extra pass");
    check_sent(1, "walk and extra pass");
  endtask

  // Reset in the middle of a walk, then a walk from a clean state
  task automatic test_reset();
    fill_book(orders);
    request_walk();
    repeat (POSITIONS / 2) @(posedge clk);
    apply_reset();
    if (walk_active) fail("walk status survived reset");
    sent_count.delete();
    pending_order.delete();
    probes_total = 0;
    request_walk();
    wait_walk_end();
    check_sent(1, "walk after reset");
  endtask

  function automatic void configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass";
    ready_percent   = 50;
    orders          = 2 * BOOK_BUCKETS;
    stalled_session = N_SESSIONS - 1;
    case (test_name)
      "pass":   ;
      "dense": begin
        ready_percent = 100;
        orders        = N_ORDERS;
      end
      "sparse": begin
        ready_percent = 100;
        orders        = BOOK_BUCKETS / 8;
      end
      "extend": ready_percent = 70;
      "stall":  ready_percent = 80;
      "reset":  ;
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  initial begin
    configure();
    errors        = 0;
    cycle         = 0;
    next_coid     = 32'h100;
    probes_total  = 0;
    cancels_total = 0;
    no_room_count = 0;
    extra_passes  = 0;
    held_cycles   = 0;
    active_cycles = 0;
    walk_request  = 1'b0;
    walk_ready    = 1'b0;
    foreach (link_up[s]) begin
      link_up[s]    = 1;
      stall_seen[s] = 0;
    end
    clear_book();
    apply_reset();
    repeat (10) @(posedge clk);
    if (walk_active || walk_c.valid) fail("walker busy before any request");

    case (test_name)
      "pass", "dense", "sparse": test_pass();
      "extend": test_extend();
      "stall": test_stall();
      "reset": test_reset();
      default: ;
    endcase

    $display("%0d orders in the book, %0d probes, %0d generated cancels, %0d without room",
             by_key.size(), probes_total, cancels_total, no_room_count);
    $display("%0d cycles with the walk active, %0.2f cycles per op, %0d held for room",
             active_cycles, real'(active_cycles) / real'(probes_total + cancels_total),
             held_cycles);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
