// =============================================================================
// tb_symbol_resolver.sv : symbol resolver unit test against a key model
// =============================================================================

module tb_symbol_resolver;

  import pbr_pkg::*;
  import sym_tb_pkg::*;

  localparam int unsigned CLUSTER_SLOTS = 4;
  localparam int unsigned HOT_DEPTH = 16;
  localparam int unsigned CROWD_SLOTS = 128;

  logic                        clk = 1'b0;
  logic                        rst_n;
  sym_status_e                 status;
  logic                        clear_valid;
  logic        [SYM_IDX_W-1:0] clear_index;
  logic                        clear_done;

  pbr_chan_if #(.T(op_t)) issue_c ();
  pbr_chan_if #(.T(sym_res_t)) result_c ();
  pbr_chan_if #(.T(sym_cmd_t)) cmd_c ();
  pbr_cfg_if cfg_c ();

  pbr_symbol_resolver dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue_c),
      .result     (result_c),
      .cmd        (cmd_c),
      .status     (status),
      .clear_valid(clear_valid),
      .clear_index(clear_index),
      .clear_done (clear_done),
      .cfg        (cfg_c)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  sym_model                  model;
  sym_scoreboard             board;
  cluster_model              cluster;

  string                     test_name;
  int unsigned               watchdog;
  int unsigned               cycle;
  int unsigned               errors;
  bit                        traffic;
  bit                        cluster_exact;
  int unsigned               crowd_percent;
  bit            [SEQ_W-1:0] seq;

  sym_cmd_t                  cmd_queue           [$];
  bit                        fire_next;
  bit                        inflight;
  bit                        seen_busy;
  sym_cmd_t                  inflight_cmd;
  int unsigned               completed;
  sym_status_e               last_status;

  key_t                      hot                 [$];
  key_t                      deleted             [$];
  key_t                      moving_key;
  int unsigned               moving_cycle;
  bit                        moving_valid;

  int unsigned               count_status        [8];
  int unsigned               moves;
  int unsigned               move_lookups;
  int unsigned               rehome_writes;
  int unsigned               moves_in_cmd;
  int unsigned               delete_behind_moves;
  int unsigned               accept_cycle;
  int unsigned               longest_insert;
  int unsigned               longest_delete;

  // Index clear stand-in for control
  int unsigned               clear_delay;
  int unsigned               clears_in_cmd;
  bit                        clear_acked;
  int unsigned               clear_count;
  int unsigned               lookups_in_clear;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic key_t fresh_key();
    key_t key;
    do begin
      key = {$urandom, $urandom};
    end while (model.present(
        key
    ));
    return key;
  endfunction

  // The symbol hashes are linear over GF(2), so a key can be steered onto
  // chosen slots by adding keys whose hashes form a basis.
  localparam int unsigned PAIR_W = 2 * SYM_WAY_W;

  typedef bit [PAIR_W-1:0] pair_t;

  key_t  basis_key[PAIR_W];
  pair_t basis_value[PAIR_W];
  bit    basis_set[PAIR_W];

  function automatic pair_t slot_pair(key_t key);
    return {hash_symbol(1'b1, key), hash_symbol(1'b0, key)};
  endfunction

  function automatic void build_basis();
    key_t  key;
    pair_t value;
    basis_set = '{default: 1'b0};
    for (int j = 0; j < KEY_W; j++) begin
      key   = key_t'(1) << j;
      value = slot_pair(key);
      for (int b = PAIR_W - 1; b >= 0; b--) begin
        if (value[b] && basis_set[b]) begin
          value = value ^ basis_value[b];
          key   = key ^ basis_key[b];
        end
      end
      for (int b = PAIR_W - 1; b >= 0; b--) begin
        if (value[b]) begin
          basis_set[b]   = 1'b1;
          basis_value[b] = value;
          basis_key[b]   = key;
          break;
        end
      end
    end
  endfunction

  function automatic key_t key_on_slots(int unsigned slot0, int unsigned slot1);
    key_t  key;
    pair_t error;
    do begin
      key   = {$urandom, $urandom};
      error = slot_pair(key) ^ {SYM_WAY_W'(slot1), SYM_WAY_W'(slot0)};
      for (int b = PAIR_W - 1; b >= 0; b--) begin
        if (error[b]) begin
          if (!basis_set[b]) $fatal(1, "symbol hash has no key for slot bit %0d", b);
          error = error ^ basis_value[b];
          key   = key ^ basis_key[b];
        end
      end
    end while (model.present(
        key
    ));
    return key;
  endfunction

  function automatic key_t cluster_key();
    return key_on_slots($urandom_range(CLUSTER_SLOTS - 1), $urandom_range(CLUSTER_SLOTS - 1));
  endfunction

  function automatic key_t crowded_key();
    return key_on_slots($urandom_range(CROWD_SLOTS - 1), $urandom_range(CROWD_SLOTS - 1));
  endfunction

  function automatic int unsigned stash_count();
    return $countones(dut.stash_occupied);
  endfunction

  function automatic sym_cmd_t make_cmd(sym_cmd_e kind, key_t key, int unsigned idx);
    sym_cmd_t c;
    c.cmd        = kind;
    c.key        = key;
    c.sym_idx    = SYM_IDX_W'(idx);
    c.tick_class = CLASS_W'($urandom);
    c.lot_class  = CLASS_W'($urandom);
    return c;
  endfunction

  // Outcome of a command from the model state before it
  function automatic void complete(sym_cmd_t c, sym_status_e got);
    sym_status_e want;
    sym_value_t  value;
    bit          full_allowed;
    int unsigned clears_wanted;
    full_allowed = 1'b0;

    unique case (c.cmd)
      SYM_CMD_INSERT: begin
        if (32'(c.sym_idx) >= N_SYMBOLS) begin
          want = SYM_ST_BAD_INDEX;
        end else if (model.present(c.key) || model.index_used(32'(c.sym_idx))) begin
          want = SYM_ST_DUPLICATE;
        end else if (cluster_exact) begin
          want = cluster.insert(c.key);
        end else begin
          want         = SYM_ST_DONE;
          full_allowed = (got == SYM_ST_FULL) && (model.size() >= STASH_DEPTH + 2);
        end
        if (got == SYM_ST_DONE && want == SYM_ST_DONE) begin
          value.sym_idx    = c.sym_idx;
          value.tick_class = c.tick_class;
          value.lot_class  = c.lot_class;
          model.insert(c.key, value);
        end
      end

      SYM_CMD_DELETE: begin
        want = model.present(c.key) ? SYM_ST_DONE : SYM_ST_NOT_FOUND;
        if (got == SYM_ST_DONE && want == SYM_ST_DONE) begin
          model.remove(c.key);
          deleted.push_back(c.key);
          if (deleted.size() > 64) void'(deleted.pop_front());
        end
      end

      default: begin
        want = model.present(c.key) ? SYM_ST_DONE : SYM_ST_NOT_FOUND;
        if (got == SYM_ST_DONE && want == SYM_ST_DONE) begin
          model.set_class(c.key, c.tick_class, c.lot_class);
        end
      end
    endcase

    // Exactly one clear for an insert that passes its index and key checks
    clears_wanted = (c.cmd == SYM_CMD_INSERT && want inside {SYM_ST_DONE, SYM_ST_FULL}) ? 1 : 0;
    if (clears_in_cmd != clears_wanted) begin
      $error("command %s key %h index %0d status %s: %0d clear requests", c.cmd.name(), c.key,
             c.sym_idx, got.name(), clears_in_cmd);
      errors++;
    end

    if (got != want && !full_allowed) begin
      $error("command %s key %h index %0d: status %s, expected %s", c.cmd.name(), c.key, c.sym_idx,
             got.name(), want.name());
      errors++;
    end
    count_status[got]++;
    last_status = got;
    completed++;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup stimulus
  // ---------------------------------------------------------------------------
  function automatic key_t pick_key(output bit lookup);
    int unsigned roll;
    roll   = $urandom_range(99);
    lookup = 1'b1;
    if (moving_valid && (cycle <= moving_cycle + 1) && roll < 70) return moving_key;
    roll = $urandom_range(99);
    if (roll < 8) begin
      lookup = 1'b0;
      return (model.size() != 0) ? model.any_key() : fresh_key();
    end
    if (roll < 40 && hot.size() != 0) return hot[$urandom_range(hot.size()-1)];
    if (roll < 72 && model.size() != 0) return model.any_key();
    if (roll < 80 && inflight) return inflight_cmd.key;
    if (roll < 90 && deleted.size() != 0) return deleted[$urandom_range(deleted.size()-1)];
    return fresh_key();
  endfunction

  function automatic void issue_lookup();
    op_t            op;
    lookup_expect_t item;
    bit             lookup;
    key_t           key;
    key = pick_key(lookup);

    op = '0;
    op.seq = seq;
    op.kind = lookup ? op_kind_e'($urandom_range(int'(OP_NEW), int'(OP_REPLACE))) :
        op_kind_e'($urandom_range(int'(OP_MALFORMED), int'(OP_CONTROL)));
    op.sym_key = key;
    op.hash.sym0 = hash_symbol(1'b0, key);
    op.hash.sym1 = hash_symbol(1'b1, key);
    op.now = 64'(cycle);

    item.seq = seq;
    item.lookup = lookup;
    item.key = key;
    item.hit_before = model.present(key);
    item.value_before = item.hit_before ? model.entries[key] : '0;
    item.either = inflight && (key == inflight_cmd.key);
    item.hit_after = 1'b0;
    item.value_after = '0;
    if (item.either && inflight_cmd.cmd != SYM_CMD_DELETE) begin
      item.hit_after = 1'b1;
      item.value_after.sym_idx = item.hit_before ? item.value_before.sym_idx : inflight_cmd.sym_idx;
      item.value_after.tick_class = inflight_cmd.tick_class;
      item.value_after.lot_class = inflight_cmd.lot_class;
    end
    board.expect_result(item);

    if (moving_valid && key == moving_key && cycle <= moving_cycle + 1) move_lookups++;

    issue_c.valid = 1'b1;
    issue_c.data  = op;
    seq++;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle driver, monitor and checks, at the falling edge
  // ---------------------------------------------------------------------------
  task automatic tick();
    cycle++;

    // Result of the op issued two cycles ago
    if (result_c.valid) board.check(result_c.data);

    // Command accepted at the last rising edge
    if (fire_next) begin
      inflight      = 1'b1;
      seen_busy     = 1'b0;
      inflight_cmd  = cmd_c.data;
      moves_in_cmd  = 0;
      accept_cycle  = cycle;
      clears_in_cmd = 0;
      clear_acked   = 1'b0;
    end

    // Acknowledge taken at the last rising edge
    if (clear_done) begin
      clear_done  = 1'b0;
      clear_acked = 1'b1;
      clears_in_cmd++;
      clear_count++;
    end

    // An insert writes nothing before its clear is acknowledged
    if (inflight && inflight_cmd.cmd == SYM_CMD_INSERT && !clear_acked &&
        (dut.way_we != 2'b00 || dut.stash_we)) begin
      $error("insert of key %h wrote a table before its clear was acknowledged", inflight_cmd.key);
      errors++;
    end

    // Clear request: only for the insert in flight, for its index
    if (clear_valid) begin
      if (!inflight || inflight_cmd.cmd != SYM_CMD_INSERT || clear_index != inflight_cmd.sym_idx ||
          clear_acked) begin
        $error("clear request for index %0d outside an insert that owes one", clear_index);
        errors++;
      end
      if (traffic) lookups_in_clear++;
      if (clear_delay == 0) clear_done = 1'b1;
      else clear_delay--;
    end else begin
      clear_delay = $urandom_range(0, 8);
    end

    // Command completion
    if (inflight) begin
      if (status == SYM_ST_BUSY) begin
        seen_busy = 1'b1;
      end else if (!seen_busy) begin
        $error("status %s right after a command was accepted", status.name());
        errors++;
        inflight = 1'b0;
      end else begin
        complete(inflight_cmd, status);
        if (inflight_cmd.cmd == SYM_CMD_INSERT && cycle - accept_cycle > longest_insert) begin
          longest_insert = cycle - accept_cycle;
        end
        if (inflight_cmd.cmd == SYM_CMD_DELETE && cycle - accept_cycle > longest_delete) begin
          longest_delete = cycle - accept_cycle;
        end
        if (moves_in_cmd != 0 && cmd_c.valid && cmd_c.data.cmd == SYM_CMD_DELETE) begin
          delete_behind_moves++;
        end
        inflight = 1'b0;
      end
    end

    // Command channel
    if (fire_next || !cmd_c.valid) begin
      if (cmd_queue.size() != 0) begin
        cmd_c.valid = 1'b1;
        cmd_c.data  = cmd_queue.pop_front();
      end else begin
        cmd_c.valid = 1'b0;
      end
    end
    fire_next = cmd_c.valid && cmd_c.ready;

    // Keys the inserter is touching
    if (dut.u_inserter.directory_re && model.index_used(32'(dut.u_inserter.directory_raddr))) begin
      hot.push_back(model.key_of[32'(dut.u_inserter.directory_raddr)]);
      if (hot.size() > HOT_DEPTH) void'(hot.pop_front());
    end
    if (!cfg_c.sweep && dut.way_we != 2'b00 && dut.way_wdata.valid && model.present(
            dut.way_wdata.key
        ) && !(inflight && dut.way_wdata.key == inflight_cmd.key)) begin
      moves++;
      moves_in_cmd++;
      moving_key   = dut.way_wdata.key;
      moving_cycle = cycle;
      moving_valid = 1'b1;
      if (inflight && inflight_cmd.cmd == SYM_CMD_DELETE) rehome_writes++;
    end

    // One op per cycle at full load
    if (traffic) begin
      issue_lookup();
    end else begin
      issue_c.valid = 1'b0;
    end
  endtask

  bit running;
  always @(negedge clk) begin
    if (running) tick();
  end

  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    do @(posedge clk); while (cmd_queue.size() != 0 || cmd_c.valid || inflight || fire_next);
  endtask

  task automatic run(sym_cmd_t c, sym_status_e want);
    cmd_queue.push_back(c);
    wait_idle();
    if (last_status != want) begin
      $error("directed %s key %h: status %s, expected %s", c.cmd.name(), c.key, last_status.name(),
             want.name());
      errors++;
    end
  endtask

  task automatic reset_and_sweep();
    running       = 1'b0;
    rst_n         = 1'b0;
    issue_c.valid = 1'b0;
    cmd_c.valid   = 1'b0;
    cfg_c.sweep   = 1'b0;
    clear_done    = 1'b0;
    clear_acked   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // No command is taken before the tables are cleared
    cmd_c.valid = 1'b1;
    cmd_c.data = make_cmd(SYM_CMD_INSERT, {$urandom, $urandom}, 0);
    for (int unsigned a = 0; a <= SWEEP_DEPTH; a++) begin
      @(negedge clk);
      if (cmd_c.ready || status != SYM_ST_IDLE) begin
        $error("ready %0d status %s in cycle %0d after reset", cmd_c.ready, status.name(), a);
        errors++;
      end
      cfg_c.sweep      = (a < SWEEP_DEPTH);
      cfg_c.sweep_addr = SWEEP_W'(a);
    end

    // The resolver registers the sweep, so the held command is taken in the
    // second cycle after it
    @(negedge clk);
    #1;
    fire_next = cmd_c.valid && cmd_c.ready;
    if (!fire_next) begin
      $error("command not taken after the sweep");
      errors++;
    end
    model.reset();
    cluster.reset();
    board.pending.delete();
    hot.delete();
    inflight     = 1'b0;
    moving_valid = 1'b0;
    running      = 1'b1;
  endtask

  task automatic directed_checks();
    key_t        first;
    key_t        second;
    int unsigned index;
    int unsigned other;
    sym_cmd_t    c;
    first  = fresh_key();
    second = fresh_key();
    index  = model.any_free_index();
    do other = model.any_free_index(); while (other == index);

    run(make_cmd(SYM_CMD_INSERT, first, index), SYM_ST_DONE);
    run(make_cmd(SYM_CMD_INSERT, first, other), SYM_ST_DUPLICATE);
    run(make_cmd(SYM_CMD_INSERT, second, index), SYM_ST_DUPLICATE);
    if (N_SYMBOLS < (1 << SYM_IDX_W)) begin
      run(make_cmd(SYM_CMD_INSERT, second, N_SYMBOLS), SYM_ST_BAD_INDEX);
    end else begin
      $display("note: every %0d-bit index is below N_SYMBOLS, bad index not reachable", SYM_IDX_W);
    end
    run(make_cmd(SYM_CMD_DELETE, second, 0), SYM_ST_NOT_FOUND);
    run(make_cmd(SYM_CMD_SET_CLASS, second, 0), SYM_ST_NOT_FOUND);
    run(make_cmd(SYM_CMD_SET_CLASS, first, 0), SYM_ST_DONE);
    run(make_cmd(SYM_CMD_DELETE, first, 0), SYM_ST_DONE);
    run(make_cmd(SYM_CMD_DELETE, first, 0), SYM_ST_NOT_FOUND);
    run(make_cmd(SYM_CMD_INSERT, second, index), SYM_ST_DONE);

    // Status holds between commands
    repeat (20) @(posedge clk);
    if (status != SYM_ST_DONE) begin
      $error("status %s while idle after a completed insert", status.name());
      errors++;
    end

    // Delete queued behind a running insert
    c = make_cmd(SYM_CMD_INSERT, first, other);
    cmd_queue.push_back(c);
    cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, first, 0));
    cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, second, 0));
    wait_idle();
    if (model.present(first) || model.present(second)) begin
      $error("keys left after the queued deletes");
      errors++;
    end
  endtask

  // Random commands, queued in bursts so each waits behind the one running
  task automatic random_commands(int unsigned count, int unsigned fill_percent);
    int unsigned target;
    int unsigned roll;
    int unsigned burst;
    key_t        key;
    target = (N_SYMBOLS * fill_percent) / 100;
    for (int unsigned n = 0; n < count; n += burst) begin
      burst = $urandom_range(1, 3);
      for (int unsigned b = 0; b < burst; b++) begin
        roll = $urandom_range(99);
        if (model.size() != 0 && model.free_idx.size() != 0 && roll < 5) begin
          cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, model.any_key(), model.any_free_index()));
        end else if (model.size() != 0 && roll < 10) begin
          cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, fresh_key(), model.any_used_index()));
        end else if (model.size() == 0 || (model.size() < target && roll < 60) || (roll < 35)) begin
          if (model.free_idx.size() == 0) continue;
          key = ($urandom_range(99) < crowd_percent) ? crowded_key() : fresh_key();
          cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, key, model.any_free_index()));
          // Sometimes delete the new key straight behind its insert
          if ($urandom_range(99) < 10) cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, key, 0));
        end else if (roll < 70) begin
          cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, model.any_key(), 0));
        end else if (roll < 74) begin
          cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, fresh_key(), 0));
        end else if (roll < 96) begin
          cmd_queue.push_back(make_cmd(SYM_CMD_SET_CLASS, model.any_key(), 0));
        end else begin
          cmd_queue.push_back(make_cmd(SYM_CMD_SET_CLASS, fresh_key(), 0));
        end
      end
      wait_idle();
    end
  endtask

  // Fill a few slots past the stash, then delete from the ways to pull
  // stash entries back in
  task automatic overflow();
    key_t        keys         [$];
    key_t        way_key;
    key_t        twin;
    int unsigned stash_before;
    int unsigned full_seen;
    int unsigned removed;
    bit          found;

    cluster_exact = 1'b1;
    for (int unsigned n = 0; n < 2 * CLUSTER_SLOTS + 4; n++) begin
      keys.push_back(cluster_key());
      cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, keys[$], model.any_free_index()));
      wait_idle();
    end

    // A stash key that shares both slots with a key in the ways
    way_key = cluster.way_keys[0];
    twin = key_on_slots(32'(hash_symbol(1'b0, way_key)), 32'(hash_symbol(1'b1, way_key)));
    keys.push_back(twin);
    cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, twin, model.any_free_index()));
    wait_idle();

    // Up to the stash and past it
    full_seen = count_status[SYM_ST_FULL];
    for (int unsigned n = 0; n < STASH_DEPTH + 4; n++) begin
      keys.push_back(cluster_key());
      cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, keys[$], model.any_free_index()));
      wait_idle();
    end
    if (count_status[SYM_ST_FULL] - full_seen < 3) begin
      $error("only %0d full inserts past the stash", count_status[SYM_ST_FULL] - full_seen);
      errors++;
    end
    if (stash_count() != cluster.stash_keys.size()) begin
      $error("stash holds %0d entries, expected %0d", stash_count(), cluster.stash_keys.size());
      errors++;
    end

    // The failed inserts left their indices free
    repeat (2) begin
      cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, fresh_key(), model.any_free_index()));
      wait_idle();
    end
    repeat (4 * model.size()) @(posedge clk);

    // Free the twin's slot: one stash entry must move into the ways
    cluster_exact = 1'b0;
    found = 1'b0;
    foreach (cluster.stash_keys[i]) if (cluster.stash_keys[i] == twin) found = 1'b1;
    stash_before = stash_count();
    run(make_cmd(SYM_CMD_DELETE, way_key, 0), SYM_ST_DONE);
    if (found && stash_count() != stash_before - 1) begin
      $error("stash went from %0d to %0d entries after a way delete", stash_before, stash_count());
      errors++;
    end
    if (!found) $display("note: the twin key did not land in the stash");

    // Empty the table in random order
    keys.shuffle();
    removed = 0;
    foreach (keys[i]) begin
      if (!model.present(keys[i])) continue;
      cmd_queue.push_back(make_cmd(SYM_CMD_DELETE, keys[i], 0));
      removed++;
      wait_idle();
    end
    repeat (8) @(posedge clk);
    if (stash_count() != 0) begin
      $error("stash holds %0d entries after every cluster key was deleted", stash_count());
      errors++;
    end
    if (rehome_writes == 0) begin
      $error("no stash entry moved into the ways");
      errors++;
    end

    // Empty again: every cluster key must fit once more
    cluster.reset();
    cluster_exact = 1'b1;
    for (int unsigned n = 0; n < 2 * CLUSTER_SLOTS; n++) begin
      cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, cluster_key(), model.any_free_index()));
      wait_idle();
    end
    cluster_exact = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned commands;
    int unsigned fill;

    model            = new();
    board            = new();
    cluster          = new();
    errors           = 0;
    cycle            = 0;
    seq              = '0;
    traffic          = 1'b0;
    running          = 1'b0;
    cluster_exact    = 1'b0;
    result_c.ready   = 1'b1;
    issue_c.ready    = 1'b1;
    issue_c.valid    = 1'b0;
    issue_c.data     = '0;
    cmd_c.valid      = 1'b0;
    cmd_c.data       = '0;
    cfg_c.valid      = 1'b0;
    cfg_c.table_id   = CFG_NONE;
    cfg_c.index      = '0;
    cfg_c.data       = '0;
    cfg_c.sweep      = 1'b0;
    cfg_c.sweep_addr = '0;
    clear_done       = 1'b0;
    clear_delay      = 0;
    clear_count      = 0;
    lookups_in_clear = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("commands=%d", commands)) commands = 2000;
    if (!$value$plusargs("fill=%d", fill)) fill = 60;
    if (!$value$plusargs("crowd=%d", crowd_percent)) crowd_percent = 10;
    build_basis();
    watchdog = SWEEP_DEPTH + 2000 + commands * 400;

    reset_and_sweep();
    traffic = 1'b1;

    directed_checks();
    if (test_name == "overflow") begin
      overflow();
      random_commands(commands, fill);
    end else if (test_name == "reset") begin
      // Reset with a command running and lookups in flight
      random_commands(commands / 2, fill);
      cmd_queue.push_back(make_cmd(SYM_CMD_INSERT, crowded_key(), model.any_free_index()));
      do @(posedge clk); while (!(inflight && seen_busy));
      repeat ($urandom_range(0, 6)) @(posedge clk);
      reset_and_sweep();
      directed_checks();
      random_commands(commands / 2, fill);
    end else begin
      random_commands(commands, fill);
      // Drain the table through deletes, then refill
      random_commands(commands / 4, 10);
      random_commands(commands / 4, fill);
    end

    traffic = 1'b0;
    repeat (4) @(posedge clk);
    running = 1'b0;

    if (board.pending.size() != 0) begin
      $error("%0d results never arrived", board.pending.size());
      errors++;
    end
    if (clear_count == 0 || lookups_in_clear == 0) begin
      $error("%0d clears, %0d lookups while a clear was pending", clear_count, lookups_in_clear);
      errors++;
    end
    if (moves == 0) begin
      $error("no key was displaced");
      errors++;
    end
    if (N_SYMBOLS <= 256 && test_name == "random" && delete_behind_moves == 0) begin
      $error("no delete waited behind a displacement");
      errors++;
    end
    errors += board.errors;

    $display("lookups %0d hits %0d, commands %0d, keys %0d, moves %0d, lookups of moving keys %0d",
             board.checked, board.hits, completed, model.size(), moves, move_lookups);
    $display(
        "status done %0d duplicate %0d not found %0d full %0d bad index %0d, rehome writes %0d",
        count_status[SYM_ST_DONE], count_status[SYM_ST_DUPLICATE], count_status[SYM_ST_NOT_FOUND],
        count_status[SYM_ST_FULL], count_status[SYM_ST_BAD_INDEX], rehome_writes);
    $display("deletes queued behind a displacement %0d, longest insert %0d delete %0d cycles",
             delete_behind_moves, longest_insert, longest_delete);
    $display("index clears %0d, lookups while a clear was pending %0d", clear_count,
             lookups_in_clear);
    if (errors == 0) $display("TEST PASSED tb_symbol_resolver %s", test_name);
    else $display("TEST FAILED tb_symbol_resolver %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
