// =============================================================================
// tb_walker.sv : mass-cancel walker against a stub book
// =============================================================================

module tb_walker;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Rules under test
  // ---------------------------------------------------------------------------
  localparam int POSITIONS = BOOK_BUCKETS + 1;
  localparam int START_DELAY = 6;
  localparam int PROBE_LATENCY = 3;
  localparam int VERDICT_LATENCY = 8;
  localparam int QUEUE_KEYS = 32;
  localparam int CAM_ENTRIES = 8;
  localparam longint WATCHDOG = 2000000;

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

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           walk_request;
  logic                           walk_active;
  logic                           walk_ready;
  probe_result_t                  probe_result;
  logic                           verdict_valid;
  verdict_t                       verdict_data;
  logic          [N_SESSIONS-1:0] cancel_room;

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
      .walk        (walk_c),
      .probe_result(probe_result),
      .verdict     (verdict_c),
      .cancel_room (cancel_room)
  );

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
  string         test_name;
  int            ready_percent;
  int            orders;
  int            stalled_session;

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
  int            issued_count     [string];
  int            no_room_count;
  int            extra_passes;
  int            cancels_flight;
  int            idle_offers;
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
        cancels_flight == 0;
  endfunction

  function automatic bit any_marked();
    foreach (marked[s]) if (marked[s]) return 1;
    return 0;
  endfunction

  function automatic bit marked_have_room();
    foreach (marked[s]) if (marked[s] && !cancel_room[s]) return 0;
    return 1;
  endfunction

  // Model of this cycle, compared with the DUT at the falling edge. The
  // model's counts are those of the start of the cycle until its end.
  always @(negedge clk) begin
    bit take;
    bit start_now;
    bit extra_now;
    if (!rst_n) begin
      pending_results.delete();
      pending_cycles.delete();
      expected_keys.delete();
      pending_verdicts.delete();
      verdict_cycles.delete();
      request_cycles.delete();
      probes_in_flight = 0;
      probes_left      = 0;
      cancels_flight   = 0;
      last_position    = -1;
      foreach (marked[s]) marked[s] = 0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);

      // Start point of a request, and the extra pass once the walk is over
      start_now = 0;
      while (request_cycles.size() > 0 && request_cycles[0] + START_DELAY <= cycle) begin
        void'(request_cycles.pop_front());
        start_now = 1;
      end
      if (start_now) probes_left = POSITIONS;
      extra_now = !start_now && request_cycles.size() == 0 && walk_idle() && any_marked()
          && marked_have_room();

      // No op without a walk, and no idle slot while a probe is allowed
      if (walk_c.valid && !walk_active) fail("walker op while no walk is active");
      if (!walk_c.valid && probes_left > 0 &&
          expected_keys.size() + PROBE_KEYS * (probes_in_flight + 1) <= QUEUE_KEYS) begin
        idle_offers++;
        fail("no probe offered while the queue has room");
      end

      take = walk_c.valid && walk_ready;
      if (take && walk_c.data.probe) begin
        int position;
        position = position_of(walk_c.data);
        if (probes_left == 0) fail("probe after the end of the walk");
        if (expected_keys.size() + PROBE_KEYS * (probes_in_flight + 1) > QUEUE_KEYS) begin
          fail($sformatf(
               "probe with %0d keys queued and %0d probes in flight",
               expected_keys.size(),
               probes_in_flight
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
        pending_results.push_back(answer(walk_c.data));
        pending_cycles.push_back(cycle + PROBE_LATENCY);
      end else if (take) begin
        key_t   want;
        entry_t e;
        string  name;
        name = key_name(walk_c.data.port, walk_c.data.coid);
        if (expected_keys.size() == 0) begin
          fail($sformatf("generated cancel for %s with no key returned", name));
        end else begin
          want = expected_keys.pop_front();
          if (want.port != walk_c.data.port || want.coid != walk_c.data.coid) begin
            fail($sformatf(
                 "generated cancel for %s, expected %s", name, key_name(want.port, want.coid)));
          end
        end
        if (walk_c.data.book0 != hash_book(
                1'b0, walk_c.data.port, walk_c.data.coid
            ) || walk_c.data.book1 != hash_book(
                1'b1, walk_c.data.port, walk_c.data.coid
            )) begin
          fail($sformatf("generated cancel for %s names the wrong buckets", name));
        end
        if (!issued_count.exists(name)) issued_count[name] = 0;
        issued_count[name]++;
        cancels_total++;
        cancels_flight++;
        if (by_key.exists(name)) begin
          verdict_t v;
          e = by_key[name];
          v = '0;
          v.kind = OP_CANCEL;
          v.generated = 1'b1;
          v.port = e.port;
          v.coid = e.coid;
          v.session = e.session;
          v.gen_outcome = cancel_room[e.session] ? GEN_SENT : GEN_NO_ROOM;
          v.approve = cancel_room[e.session];
          pending_verdicts.push_back(v);
          verdict_cycles.push_back(cycle + VERDICT_LATENCY);
        end else begin
          fail($sformatf("generated cancel for %s, which is not in the book", name));
        end
      end
      if (walk_active) active_cycles++;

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
        probes_left = POSITIONS;
        foreach (marked[s]) marked[s] = 0;
        extra_passes++;
      end
    end
  end

  // Results and verdicts driven for the next cycle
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
        verdict_t v;
        v = pending_verdicts.pop_front();
        void'(verdict_cycles.pop_front());
        verdict_valid <= 1'b1;
        verdict_data  <= v;
      end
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
    do @(posedge clk); while (walk_active || request_cycles.size() > 0);
    repeat (4) @(posedge clk);
    if (!walk_idle()) fail("walk status fell while the walk had work left");
  endtask

  // Every order in the book issued the given number of times
  task automatic check_issued(input int times, input string what);
    foreach (by_key[name]) begin
      int seen;
      seen = issued_count.exists(name) ? issued_count[name] : 0;
      if (seen != times) begin
        fail($sformatf("%s: order %s issued %0d times, expected %0d", what, name, seen, times));
        break;
      end
    end
    issued_count.delete();
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // One whole pass from a request, with the given share of ready cycles
  task automatic test_pass();
    fill_book(orders);
    request_walk();
    wait_walk_end();
    check_issued(1, "one pass");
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
    if (probes_total < POSITIONS + 2)
      fail($sformatf("extended walk took %0d probes", probes_total));
    issued_count.delete();

    // A second walk, later, visits every order once more
    request_walk();
    wait_walk_end();
    check_issued(1, "walk after the extended one");
  endtask

  // A session without room is marked, and the extra pass follows its room
  task automatic test_no_room();
    fill_book(orders);
    cancel_room <= ~(N_SESSIONS'(1) << stalled_session);
    request_walk();
    wait (probes_total > 0);
    do @(posedge clk); while (!(probes_left == 0 && walk_idle()));
    repeat (50) @(posedge clk);
    if (!walk_active) fail("walk status low while a session is marked");
    if (probes_total != POSITIONS) fail($sformatf("%0d probes before room returned", probes_total));
    if (no_room_count == 0) fail("no generated cancel met a full session");
    issued_count.delete();
    cancel_room <= '1;
    wait_walk_end();
    if (extra_passes != 1) fail($sformatf("%0d extra passes", extra_passes));
    check_issued(1, "extra pass");
  endtask

  // Reset in the middle of a walk, then a walk from a clean state
  task automatic test_reset();
    fill_book(orders);
    request_walk();
    repeat (POSITIONS / 2) @(posedge clk);
    apply_reset();
    if (walk_active) fail("walk status survived reset");
    issued_count.delete();
    probes_total = 0;
    request_walk();
    wait_walk_end();
    check_issued(1, "walk after reset");
  endtask

  function automatic void configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass";
    ready_percent   = 50;
    orders          = 2 * BOOK_BUCKETS;
    stalled_session = N_SESSIONS - 1;
    case (test_name)
      "pass":    ;
      "dense": begin
        ready_percent = 100;
        orders        = N_ORDERS;
      end
      "sparse": begin
        ready_percent = 100;
        orders        = BOOK_BUCKETS / 8;
      end
      "extend":  ready_percent = 70;
      "no_room": ready_percent = 80;
      "reset":   ;
      default:   $fatal(1, "unknown test %s", test_name);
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
    idle_offers   = 0;
    active_cycles = 0;
    walk_request  = 1'b0;
    walk_ready    = 1'b0;
    cancel_room   = '1;
    clear_book();
    apply_reset();
    repeat (10) @(posedge clk);
    if (walk_active || walk_c.valid) fail("walker busy before any request");

    case (test_name)
      "pass", "dense", "sparse": test_pass();
      "extend": test_extend();
      "no_room": test_no_room();
      "reset": test_reset();
      default: ;
    endcase

    $display("%0d orders in the book, %0d probes, %0d generated cancels, %0d without room",
             by_key.size(), probes_total, cancels_total, no_room_count);
    $display("%0d cycles with the walk active, %0.2f cycles per op", active_cycles,
             real'(active_cycles) / real'(probes_total + cancels_total));
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
