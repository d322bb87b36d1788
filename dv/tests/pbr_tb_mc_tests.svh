// =============================================================================
// pbr_tb_mc_tests.svh : mass cancel on kill tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // One message as seen on a session stream
  // ---------------------------------------------------------------------------
  class pbr_tb_mc_message;
    int unsigned        session;
    int unsigned        tid;
    logic        [63:0] beats      [$];
    bit                 framing_ok;
    longint             first_cycle;
    longint             last_cycle;

    // Flags bit 7 marks a generated cancel
    function bit generated();
      return beats.size() > 0 && beats[0][31] === 1'b1;
    endfunction

    function logic [31:0] client_order_id();
      return (beats.size() > 2) ? beats[2][31:0] : '0;
    endfunction

    function longint order_key();
      return pbr_tb_model::order_key(tid, client_order_id());
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Tap of session messages and generated-cancel records
  // ---------------------------------------------------------------------------
  class pbr_tb_mc_tap extends pbr_tb_stp_tap;
    pbr_tb_mc_message          generated_of     [longint][$];
    pbr_tb_mc_message          copies_of        [longint][$];
    logic             [511:0]  records_of       [longint][$];
    logic             [7:0]    kind_of_seq      [longint];
    longint                    generated_total;
    longint                    records_total;
    longint                    copies_total;
    longint                    last_generated_end;
    longint                    responses_total;

    // Generated cancels not yet taken by a test that answers them
    pbr_tb_mc_message          fresh            [$];

    function new(pbr_tb_env env);
      super.new(env);
    endfunction

    function void start();
      bit first = !running;
      super.start();
      if (!first) return;
      foreach (env.session_monitors[s]) begin
        automatic int unsigned session = s;
        fork
          watch_session(session);
        join_none
      end
      fork
        count_responses();
      join_none
      if (AUDIT_EN) begin
        fork
          watch_generated_records();
        join_none
      end
    endfunction

    // Sequence numbers start again at 0 after a reset
    function void clear();
      fail_of.delete();
      cycle_of.delete();
      tod_of.delete();
      generated_of.delete();
      copies_of.delete();
      records_of.delete();
      kind_of_seq.delete();
    endfunction

    task watch_session(int unsigned session);
      virtual pbr_tb_axis_if vif = env.session_monitors[session].vif;
      pbr_tb_mc_message message;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n !== 1'b1) message = null;
        else if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
          if (message == null) begin
            message = new();
            message.session = session;
            message.tid = 32'(vif.id);
            message.framing_ok = 1;
            message.first_cycle = env.sys.cycle;
          end
          if (vif.keep !== 8'hFF || vif.id !== 4'(message.tid)) message.framing_ok = 0;
          message.beats.push_back(vif.data);
          if (vif.last === 1'b1) begin
            message.last_cycle = env.sys.cycle;
            if (message.generated()) begin
              generated_of[message.order_key()].push_back(message);
              fresh.push_back(message);
              generated_total++;
              last_generated_end = message.last_cycle;
            end else begin
              copies_of[message.order_key()].push_back(message);
              copies_total++;
            end
            message = null;
          end
        end
      end
    endtask

    task count_responses();
      forever begin
        @(posedge env.sys.clk);
        if (env.sys.rst_n === 1'b1)
          foreach (env.response_monitors[p]) begin
            virtual pbr_tb_axis_if vif = env.response_monitors[p].vif;
            if (vif.valid === 1'b1 && vif.ready === 1'b1 && vif.last === 1'b1) responses_total++;
          end
      end
    endtask

    task watch_generated_records();
      virtual pbr_tb_record_if vif = env.audit_monitor.vif;
      forever begin
        @(posedge vif.clk);
        if (env.sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1) begin
          if (vif.data[7:0] inside {AUD_DECISION, AUD_REPORT, 8'd6})
            kind_of_seq[longint'(vif.data[63:32])] = vif.data[7:0];
          if (vif.data[7:0] == 8'd6) begin
            records_of[pbr_tb_model::order_key(32'(vif.data[23:16]), vif.data[256+:32])]
                .push_back(vif.data);
            tod_of[longint'(vif.data[63:32])] = vif.data[64+:64];
            records_total++;
          end
        end
      end
    endtask

    function int unsigned generated_count(longint key);
      return generated_of.exists(key) ? generated_of[key].size() : 0;
    endfunction

    function int unsigned record_count(longint key);
      return records_of.exists(key) ? records_of[key].size() : 0;
    endfunction

    // Responses counted in a window of cycles
    function longint responses_between(longint first, longint last);
      longint count = 0;
      foreach (cycle_of[seq]) if (cycle_of[seq] >= first && cycle_of[seq] <= last) count++;
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Book index as the specification places orders
  // ---------------------------------------------------------------------------
  // A new order takes the emptier of its two candidate buckets, bank 0 on a
  // tie, and the overflow store only when both are full. The position of an
  // order is its bucket index, or BOOK_BUCKETS for the overflow store.
  class pbr_tb_mc_index;
    localparam int unsigned OVERFLOW_ENTRIES = 8;
    int unsigned filled          [2][int unsigned];
    int unsigned overflow;
    int          position_of     [longint];
    int unsigned bank_of         [longint];

    static function logic [31:0] signature(int unsigned port, logic [31:0] client_order_id,
                                           bit both = 1);
      return {both ? 16'(hash_book(1'b1, PORT_W'(port), client_order_id)) : 16'h0,
              16'(hash_book(1'b0, PORT_W'(port), client_order_id))};
    endfunction

    static function int unsigned bucket(bit bank, int unsigned port, logic [31:0] client_order_id);
      return 32'(hash_book(bank, PORT_W'(port), client_order_id));
    endfunction

    function int unsigned used(bit bank, int unsigned index);
      return filled[bank].exists(index) ? filled[bank][index] : 0;
    endfunction

    // Position the order would take, or -1 when it would find the book full
    function int would_place(int unsigned port, logic [31:0] client_order_id);
      int unsigned first = bucket(0, port, client_order_id);
      int unsigned second = bucket(1, port, client_order_id);
      if (used(0, first) < BOOK_WAYS && used(0, first) <= used(1, second)) return int'(first);
      if (used(1, second) < BOOK_WAYS) return int'(second);
      if (overflow < OVERFLOW_ENTRIES) return int'(BOOK_BUCKETS);
      return -1;
    endfunction

    function int place(int unsigned port, logic [31:0] client_order_id);
      longint key = pbr_tb_model::order_key(port, client_order_id);
      int unsigned first = bucket(0, port, client_order_id);
      int unsigned second = bucket(1, port, client_order_id);
      int position = would_place(port, client_order_id);
      if (position < 0) return position;
      if (position == int'(BOOK_BUCKETS)) begin
        overflow++;
        bank_of[key] = 2;
      end else if (used(0, first) < BOOK_WAYS && used(0, first) <= used(1, second)) begin
        filled[0][first] = used(0, first) + 1;
        bank_of[key] = 0;
      end else begin
        filled[1][second] = used(1, second) + 1;
        bank_of[key] = 1;
      end
      position_of[key] = position;
      return position;
    endfunction

    function void remove(longint key);
      int position;
      if (!position_of.exists(key)) return;
      position = position_of[key];
      if (bank_of[key] == 2) overflow--;
      else filled[bank_of[key]][position] = used(1'(bank_of[key]), position) - 1;
      position_of.delete(key);
      bank_of.delete(key);
    endfunction

    function void clear();
      filled[0].delete();
      filled[1].delete();
      overflow = 0;
      position_of.delete();
      bank_of.delete();
    endfunction

    // Client order IDs of one port that share both candidate buckets with
    // base, or its bank 0 bucket alone. The hash is linear over GF(2), so the
    // differences that map to no change are found by elimination, and every
    // result is checked by a direct call of the hash.
    static function void same_buckets(int unsigned port, logic [31:0] base, int unsigned count,
                                      ref logic [31:0] found[$], input bit both = 1);
      logic [31:0] vectors[32];
      logic [31:0] combos[32];
      logic [31:0] kernel[$];
      logic [31:0] zero = signature(port, 32'h0, both);
      int unsigned row = 0;
      for (int i = 0; i < 32; i++) begin
        vectors[i] = signature(port, 32'h1 << i, both) ^ zero;
        combos[i]  = 32'h1 << i;
      end
      for (int b = 0; b < 32 && row < 32; b++) begin
        int pivot = -1;
        for (int r = int'(row); r < 32; r++)
          if (vectors[r][b]) begin
            pivot = r;
            break;
          end
        if (pivot < 0) continue;
        begin
          logic [31:0] held_vector = vectors[pivot];
          logic [31:0] held_combo = combos[pivot];
          vectors[pivot] = vectors[row];
          combos[pivot]  = combos[row];
          vectors[row]   = held_vector;
          combos[row]    = held_combo;
        end
        for (int r = 0; r < 32; r++)
          if (r != int'(row) && vectors[r][b]) begin
            vectors[r] ^= vectors[row];
            combos[r]  ^= combos[row];
          end
        row++;
      end
      for (int r = int'(row); r < 32; r++) kernel.push_back(combos[r]);
      found.delete();
      for (longint unsigned m = 1; m < (longint'(1) << kernel.size()) && found.size() < count; m++)
      begin
        logic [31:0] candidate = base;
        foreach (kernel[k]) if (m[k]) candidate ^= kernel[k];
        if (candidate != 0 && signature(port, candidate, both) == signature(port, base, both))
          found.push_back(candidate);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Base of the mass-cancel tests
  // ---------------------------------------------------------------------------
  // Each test keeps its own record of the kills and enables it wrote and of
  // the orders it placed, and states from them which orders must be sent a
  // generated cancel, next to the scoreboard's checks of both rules of the
  // walk against the model.
  class pbr_tb_mc_test extends pbr_tb_test;
    pbr_tb_mc_tap   tap;
    pbr_tb_mc_index index;
    int unsigned    expectations;
    int unsigned    min_expectations = 1;
    int unsigned    min_generated    = 1;
    longint         frames_sent;

    // Kill sources and the enable bit of each
    typedef enum int {
      SOURCE_REGISTER,
      SOURCE_PIN,
      SOURCE_SESSION,
      SOURCE_ACCOUNT,
      SOURCE_FIRM,
      SOURCE_TRADER
    } source_e;

    // Kills and enables as written
    logic        [4:0] enables = '0;
    bit                global_set;
    bit                pin_set;
    logic        [7:0] session_mask = '0;
    bit                account_killed   [int unsigned];
    bit                firm_killed      [int unsigned];
    bit                trader_killed    [int unsigned];

    // Orders placed, by order key, with the firm kept with each
    pbr_tb_frame       placed           [longint];
    int unsigned       kept_firm        [longint];
    int unsigned       firm_of_account  [int unsigned];

    // Generated cancels per order at the last mark
    int unsigned       marked           [longint];
    longint            mark_cycle;

    // Firms, traders and accounts of the scenarios
    int unsigned       firms_used;
    int unsigned       traders          [$];
    int unsigned       book_accounts    [$];

    // Cycle of the latest walk request, as the testbench bounds it
    longint            request_cycle;

    localparam longint PRICE = REFERENCE_PRICE;
    localparam wide_t  OPEN  = wide_t'(1) << 80;

    function new(pbr_tb_env env, string name);
      super.new(env, name);
      tap = new(env);
      index = new();
      firms_used = (N_FIRMS < 4) ? N_FIRMS : 4;
      traders = '{1, 4, N_TRADERS / 2, N_TRADERS - 1};
      book_accounts = '{1, 2, 3, 5, 6};
    endfunction

    virtual task scenario();
    endtask

    task body();
      tap.start();
      foreach (env.ports[p]) env.ports[p].gap_percent = 0;
      env.report_driver.gap_percent = 0;
      levels_setup();
      scenario();
      end_open_walk();
      env.wait_quiet(64);
      final_checks();
    endtask

    // A scenario ends its own walks, so this waits only where one is left
    task end_open_walk();
      logic [31:0] status;
      read_status(status);
      if (status[3] !== 1'b0 || status[4] !== 1'b0) walk_end();
    endtask

    // Every account, firm and trader of the book can take the whole book
    task levels_setup();
      for (int f = 0; f < firms_used; f++) env.set_firm_risk(f, OPEN);
      foreach (traders[t]) env.set_trader_risk(traders[t], OPEN);
      foreach (book_accounts[a]) account_firm(book_accounts[a], a % firms_used);
      env.wait_quiet(24);
    endtask

    task account_firm(int unsigned account, int unsigned firm);
      env.set_account_risk(account, OPEN, 64'd1 << 40, 64'd1 << 40, 0, int'(firm));
      firm_of_account[account] = firm;
    endtask

    function void final_checks();
      $display("%s: %0d own expectations checked, %0d generated cancels seen, %0d records",
               name, expectations, tap.generated_total, tap.records_total);
      if (expectations < min_expectations)
        env.control_error($sformatf("%s: only %0d own expectations checked, at least %0d needed",
                                    name, expectations, min_expectations));
      if (tap.generated_total < longint'(min_generated))
        env.control_error($sformatf("%s: only %0d generated cancels seen, at least %0d needed",
                                    name, tap.generated_total, min_generated));

      // Generated cancels take no response, so every response answers a frame
      expectations++;
      if (tap.responses_total != frames_sent)
        env.control_error($sformatf("%s: %0d responses for %0d frames sent", name,
                                    tap.responses_total, frames_sent));
    endfunction

    // -------------------------------------------------------------------------
    // Orders
    // -------------------------------------------------------------------------
    static function longint key_of_frame(pbr_tb_frame frame);
      return pbr_tb_model::order_key(frame.port, frame.client_order_id());
    endfunction

    function int unsigned firm_of(int unsigned account);
      return firm_of_account.exists(account) ? firm_of_account[account] : 0;
    endfunction

    // A new order on a given port, session, account and trader
    function pbr_tb_frame book_order(int unsigned port, int unsigned session, int unsigned account,
                                     int unsigned trader, int unsigned k = 0,
                                     logic [31:0] client_order_id = 0);
      logic [7:0] side = 8'(k % 3);
      pbr_tb_frame frame = order(port, session, account, k % 2, side, 10 + 10 * (longint'(k) % 7),
                                 PRICE - 3000 + 100 * (longint'(k) % 61), client_order_id, MSG_NEW,
                                 trader);
      return frame;
    endfunction

    // Counts every frame for the response check, and keeps new orders with
    // the firm their account names now
    function void send(pbr_tb_frame frame);
      frames_sent++;
      if (frame.message_type() == MSG_NEW && !frame.malformed()) begin
        longint key = key_of_frame(frame);
        placed[key] = frame;
        kept_firm[key] = firm_of(frame.account());
      end
      super.send(frame);
    endfunction

    task send_wait(pbr_tb_frame frame, int unsigned after = 24);
      send(frame);
      env.wait_quiet(after);
    endtask

    function bit responded(pbr_tb_frame frame);
      return frame.seq >= 0 && tap.fail_of.exists(frame.seq);
    endfunction

    function bit approved(pbr_tb_frame frame);
      return responded(frame) && tap.fail_of[frame.seq] === 32'h0;
    endfunction

    // Orders of a book are placed with open limits and no kill in force, so
    // each must be approved. The index position is tracked from the
    // approval order, which is the send order when one port sends them.
    function void expect_placed(pbr_tb_frame frames[$], string what, bit track = 0);
      foreach (frames[k]) begin
        expectations++;
        if (!approved(frames[k]))
          env.control_error($sformatf("%s: %s: order not approved: %s bitmap %08h", name, what,
                                      frames[k].describe(),
                                      responded(frames[k]) ? tap.fail_of[frames[k].seq] : 'x));
        else if (track) void'(index.place(frames[k].port, frames[k].client_order_id()));
      end
    endfunction

    // An order is forgotten by the test once a report has removed it
    function void removed(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      live.delete(key);
      index.remove(key);
    endfunction

    task confirm(pbr_tb_frame frame);
      env.send_report(REPORT_CANCEL_CONFIRM, frame.port, frame.client_order_id());
      removed(frame);
    endtask

    task reject_cancel(pbr_tb_frame frame);
      env.send_report(REPORT_REJECT_CANCEL, frame.port, frame.client_order_id());
    endtask

    task partial_fill(pbr_tb_frame frame);
      env.send_report(REPORT_FILL, frame.port, frame.client_order_id(),
                      32'(frame.quantity() / 2));
    endtask

    // Live orders of the model that the test placed
    function bit is_live(pbr_tb_frame frame);
      return env.model.orders.exists(key_of_frame(frame));
    endfunction

    function bit is_pending(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      return env.model.orders.exists(key) && env.model.orders[key].cancel_pending;
    endfunction

    // -------------------------------------------------------------------------
    // Kills and enables
    // -------------------------------------------------------------------------
    static function int unsigned kind_of(source_e source);
      case (source)
        SOURCE_REGISTER, SOURCE_PIN: return 0;
        SOURCE_SESSION:              return 1;
        SOURCE_ACCOUNT:              return 2;
        SOURCE_FIRM:                 return 3;
        default:                     return 4;
      endcase
    endfunction

    static function string source_name(source_e source);
      case (source)
        SOURCE_REGISTER: return "global kill";
        SOURCE_PIN:      return "kill pin";
        SOURCE_SESSION:  return "session kill";
        SOURCE_ACCOUNT:  return "account kill";
        SOURCE_FIRM:     return "firm kill";
        default:         return "trader kill";
      endcase
    endfunction

    task set_enables(logic [4:0] value);
      env.set_cancel_on_kill(value);
      enables = value;
    endtask

    // Kill state as the test writes it
    function void note_kill(source_e source, int unsigned target, bit value);
      case (source)
        SOURCE_REGISTER: global_set = value;
        SOURCE_PIN:      pin_set = value;
        SOURCE_SESSION:  session_mask[target] = value;
        SOURCE_ACCOUNT:
        if (value) account_killed[target] = 1;
        else account_killed.delete(target);
        SOURCE_FIRM:
        if (value) firm_killed[target] = 1;
        else firm_killed.delete(target);
        default:
        if (value) trader_killed[target] = 1;
        else trader_killed.delete(target);
      endcase
    endfunction

    // The write of a noted kill. The pin's request takes effect once the pin
    // has passed its synchronizer, so the test waits for that.
    task write_kill(source_e source, int unsigned target, bit value);
      if (value) request_cycle = env.sys.cycle;
      case (source)
        SOURCE_REGISTER: env.set_global_kill(value);
        SOURCE_PIN: begin
          env.set_kill_pin(value);
          env.cycles(4);
        end
        SOURCE_SESSION:  env.set_session_kill(session_mask);
        SOURCE_ACCOUNT:  env.set_account_kill(target, value);
        SOURCE_FIRM:     env.set_firm_kill(target, value);
        default:         env.set_trader_kill(target, value);
      endcase
    endtask

    task kill(source_e source, int unsigned target, bit value);
      note_kill(source, target, value);
      write_kill(source, target, value);
    endtask

    // Kinds whose kill and enable are both set for a placed order
    function logic [4:0] matched(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      logic [4:0] kinds = '0;
      kinds[0] = global_set || pin_set;
      kinds[1] = session_mask[frame.session()];
      kinds[2] = account_killed.exists(frame.account());
      kinds[3] = firm_killed.exists(kept_firm[key]);
      kinds[4] = trader_killed.exists(frame.trader());
      return kinds & enables;
    endfunction

    function bit in_scope(pbr_tb_frame frame);
      return matched(frame) != 0;
    endfunction

    // Walk end by STATUS, with the scoreboard's check of rule 1 and the
    // spec's walk-time bound (plus margin for a stall made on purpose)
    function bit sessions_idle();
      foreach (env.session_monitors[s]) if (env.session_monitors[s].vif.valid === 1'b1) return 0;
      return 1;
    endfunction

    task walk_end(int unsigned margin = 0);
      int unsigned empty = 0;
      env.wait_walk_end(longint'(margin));
      env.wait_quiet(32);

      // The last generated cancels can still be on their way out
      for (int unsigned waited = 0; empty < 64 && waited < 8000; waited++) begin
        env.cycles(1);
        empty = sessions_idle() ? empty + 1 : 0;
      end
    endtask

    task read_status(output logic [31:0] value);
      env.read(REG_STATUS, value);
    endtask

    // -------------------------------------------------------------------------
    // Generated cancels
    // -------------------------------------------------------------------------
    function void mark();
      marked.delete();
      foreach (tap.generated_of[key]) marked[key] = tap.generated_of[key].size();
      mark_cycle = env.sys.cycle;
    endfunction

    function int unsigned sent_since_mark(longint key);
      int unsigned earlier = marked.exists(key) ? marked[key] : 0;
      return tap.generated_count(key) - earlier;
    endfunction

    // The message of a generated cancel, from the new order that placed it
    function void check_message(pbr_tb_mc_message message, string what);
      longint key = message.order_key();
      pbr_tb_frame original;
      logic [63:0] expected[4];
      expectations++;
      if (!placed.exists(key)) begin
        env.control_error($sformatf("%s: %s: generated cancel on session %0d names no placed order (tid %0d client_order_id %0d)",
                                    name, what, message.session, message.tid,
                                    message.client_order_id()));
        return;
      end
      original = placed[key];
      expected[0] = {16'(original.trader()), 16'(original.account()), 8'h80, original.side(),
                     8'(original.session()), MSG_CANCEL};
      expected[1] = original.key();
      expected[2] = {32'h0, original.client_order_id()};
      expected[3] = 64'h0;
      if (!message.framing_ok || message.beats.size() != 4 ||
          message.session != original.session() || message.tid != original.port ||
          message.beats[0] !== expected[0] || message.beats[1] !== expected[1] ||
          message.beats[2] !== expected[2] || message.beats[3] !== expected[3])
        env.control_error($sformatf(
                          "%s: %s: generated cancel on session %0d tid %0d framing %0d beats %p, expected session %0d tid %0d beats %p",
                          name, what, message.session, message.tid, message.framing_ok,
                          message.beats, original.session(), original.port, expected));
    endfunction

    // The audit record of a generated cancel. Matched kinds are compared
    // when the kills and enables stood still through the walk.
    function void check_record(logic [511:0] record, pbr_tb_frame original, bit kinds_known,
                               string what);
      longint key = key_of_frame(original);
      logic [511:0] expected = '0;
      logic [511:0] compare = '1;
      expected[7:0] = 8'd6;
      expected[15:8] = MSG_CANCEL;
      expected[23:16] = 8'(original.port);
      expected[31:24] = 8'(original.session());
      expected[128+:5] = matched(original);
      expected[128+32+:16] = 16'(original.account());
      expected[128+48+:8] = original.side();
      expected[128+63] = 1'b1;
      expected[192+:64] = original.key();
      expected[256+:32] = original.client_order_id();
      expected[448+32+:12] = 12'(original.trader());
      expected[448+58+:6] = 6'(kept_firm[key]);
      compare[32+:32] = '0;
      compare[64+:64] = '0;
      if (!kinds_known) compare[128+:5] = '0;
      expectations++;
      if (((record ^ expected) & compare) != 0 || (!kinds_known && record[128+:5] == 0))
        env.control_error($sformatf("%s: %s: generated-cancel record %h, expected %h under mask %h",
                                    name, what, record, expected, compare));
    endfunction

    // Each order of the list is sent the given number of generated cancels
    // since the mark, every other order none, and each new message and
    // record is checked field by field
    function void expect_cancels(int unsigned expected[longint], string what,
                                 bit kinds_known = 1);
      foreach (tap.generated_of[key]) begin
        int unsigned count = sent_since_mark(key);
        int unsigned first = tap.generated_of[key].size() - count;
        if (count == 0) continue;
        for (int unsigned m = first; m < tap.generated_of[key].size(); m++)
          check_message(tap.generated_of[key][m], what);
        if (!expected.exists(key) || expected[key] == 0)
          env.control_error($sformatf("%s: %s: %0d generated cancels of an order outside the expected set (%s)",
                                      name, what, count,
                                      placed.exists(key) ? placed[key].describe() : "unknown"));
      end
      foreach (expected[key]) begin
        int unsigned count = sent_since_mark(key);
        expectations++;
        if (count != expected[key])
          env.control_error($sformatf("%s: %s: %0d generated cancels, expected %0d (%s)", name,
                                      what, count, expected[key],
                                      placed.exists(key) ? placed[key].describe() : "unknown"));
        if (AUDIT_EN && placed.exists(key) && count > 0) begin
          int unsigned records = tap.record_count(key);
          if (records < tap.generated_count(key))
            env.control_error($sformatf("%s: %s: %0d generated-cancel records for %0d messages (%s)",
                                        name, what, records, tap.generated_count(key),
                                        placed[key].describe()));
          else check_record(tap.records_of[key][records-1], placed[key], kinds_known, what);
        end
      end
    endfunction

    // The expected set of a walk over a still kill state: every placed
    // order that is live, in scope and not cancel-pending
    function void expect_scope(ref int unsigned expected[longint]);
      expected.delete();
      foreach (placed[key])
        if (env.model.orders.exists(key) && !env.model.orders[key].cancel_pending &&
            in_scope(placed[key]))
          expected[key] = 1;
    endfunction

    // One walk from a kill written now, checked by the own expected set
    task walk(source_e source, int unsigned target, string what, int unsigned margin = 0);
      int unsigned expected[longint];
      mark();
      note_kill(source, target, 1);
      expect_scope(expected);
      write_kill(source, target, 1);
      walk_end(margin);
      expect_cancels(expected, what);
    endtask

    // -------------------------------------------------------------------------
    // Releases
    // -------------------------------------------------------------------------
    // Confirms every placed order that has had a generated cancel and is
    // still live, with a partial fill ahead of every third confirm
    task confirm_generated();
      int unsigned k = 0;
      foreach (placed[key]) begin
        if (tap.generated_count(key) == 0 || !env.model.orders.exists(key)) continue;
        while (env.report_driver.reports.size() > 8) env.cycles(1);
        if (k % 3 == 0) partial_fill(placed[key]);
        confirm(placed[key]);
        k++;
      end
      env.wait_quiet(40);
    endtask

    // Reserved notional of every level the book uses, against the model
    task check_levels();
      foreach (book_accounts[a]) env.check_account(book_accounts[a]);
      for (int f = 0; f < firms_used; f++) env.check_firm(f);
      foreach (traders[t]) env.check_trader(traders[t]);
      expectations += book_accounts.size() + firms_used + traders.size();
    endtask

    // Confirms every placed order still live, so the next scenario starts
    // from an empty book
    task clear_book();
      foreach (placed[key]) begin
        if (!env.model.orders.exists(key)) continue;
        while (env.report_driver.reports.size() > 8) env.cycles(1);
        confirm(placed[key]);
      end
      env.wait_quiet(40);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_kill_kinds: each kind of kill with its enable over a mixed book
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_kill_kinds extends pbr_tb_mc_test;
    int unsigned book_size;

    function new(pbr_tb_env env);
      super.new(env, "mc_kill_kinds");
      book_size = 6 * N_PORTS * N_SESSIONS;
      if (book_size < 48) book_size = 48;
      if (book_size > 400) book_size = 400;
      min_expectations = 8 * book_size;
      min_generated = book_size;
      min_reports = book_size;
    endfunction

    // Orders on every port and session, spread over the accounts, their
    // firms and the traders so that each scope holds some and misses some
    task place_book(string what);
      pbr_tb_frame frames[$];
      for (int unsigned k = 0; k < book_size; k++) begin
        int unsigned port = k % N_PORTS;
        int unsigned session = (k / N_PORTS + k) % N_SESSIONS;
        int unsigned account = book_accounts[k % book_accounts.size()];
        int unsigned trader = traders[(k / 3) % traders.size()];
        frames.push_back(book_order(port, session, account, trader, k));
        while (env.ports[port].queue.size() > 4) env.cycles(1);
        send(frames[$]);
      end
      env.wait_quiet(40);
      expect_placed(frames, what);
    endtask

    // One kind alone: the kill's scope is cancelled, the rest stays live,
    // then the cancelled orders are filled in part and confirmed
    task one_kind(source_e source, int unsigned target, logic [4:0] enable_mask);
      string what = $sformatf("%s %0d, enables %05b", source_name(source), target, enable_mask);
      place_book(what);
      set_enables(enable_mask);
      walk(source, target, what);
      kill(source, target, 0);
      set_enables(0);
      confirm_generated();
      check_levels();
    endtask

    task scenario();
      int unsigned firm = firms_used - 1;
      int unsigned session = N_SESSIONS - 1;
      int unsigned expected[longint];

      // Each kind with its own enable alone, then with every enable set
      one_kind(SOURCE_SESSION, session, 5'b00010);
      one_kind(SOURCE_ACCOUNT, book_accounts[1], 5'b00100);
      one_kind(SOURCE_FIRM, firm, 5'b01000);
      one_kind(SOURCE_TRADER, traders[2], 5'b10000);
      one_kind(SOURCE_ACCOUNT, book_accounts[2], 5'b11111);
      one_kind(SOURCE_TRADER, traders[0], 5'b11111);

      // Two kills in force for one walk, so the matched kinds name both
      // where they meet. The trader kill is written while its enable is
      // clear, so only the account kill requests the walk.
      place_book("account and trader kills together");
      set_enables(5'b00100);
      kill(SOURCE_TRADER, traders[1], 1);
      set_enables(5'b10100);
      mark();
      note_kill(SOURCE_ACCOUNT, book_accounts[0], 1);
      expect_scope(expected);
      write_kill(SOURCE_ACCOUNT, book_accounts[0], 1);
      walk_end();
      expect_cancels(expected, "account and trader kills together");
      kill(SOURCE_ACCOUNT, book_accounts[0], 0);
      kill(SOURCE_TRADER, traders[1], 0);
      set_enables(0);
      confirm_generated();
      check_levels();

      // Global kill by register and by pin take every live order
      one_kind(SOURCE_REGISTER, 0, 5'b00001);
      one_kind(SOURCE_PIN, 0, 5'b00001);
      clear_book();
      check_levels();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_disabled: the same kills with every enable at 0, and with the other
  // kinds enabled, request no walk
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_disabled extends pbr_tb_mc_test;
    int unsigned book_size;
    int unsigned windows;

    function new(pbr_tb_env env);
      super.new(env, "mc_disabled");
      book_size = 4 * N_PORTS * N_SESSIONS;
      if (book_size < 32) book_size = 32;
      if (book_size > 256) book_size = 256;
      min_expectations = 40;
      min_generated = 0;
    endfunction

    // Sequence numbers of one window are consecutive: with audit every
    // decision and report has a record, without it the window has no reports
    // and every decision a response
    function void expect_consecutive(longint first, longint last, string what);
      int unsigned missing = 0;
      longint gap = -1;
      for (longint n = first; n <= last; n++) begin
        bit seen = AUDIT_EN ? tap.kind_of_seq.exists(n) : tap.fail_of.exists(n);
        if (!seen) begin
          missing++;
          if (gap < 0) gap = n;
        end
      end
      expectations++;
      windows++;
      if (last < first || missing != 0)
        env.control_error($sformatf("%s: %s: sequence numbers %0d to %0d, %0d missing from %0d",
                                    name, what, first, last, missing, gap));
    endfunction

    function longint highest_seq();
      longint top = -1;
      foreach (tap.fail_of[seq]) if (seq > top) top = seq;
      if (AUDIT_EN) foreach (tap.kind_of_seq[seq]) if (seq > top) top = seq;
      return top;
    endfunction

    // Traffic through a kill: orders of every scope before and after it,
    // reports where the build has audit to place them
    task window(source_e source, int unsigned target, logic [4:0] enable_mask);
      string what = $sformatf("%s %0d with enables %05b", source_name(source), target,
                              enable_mask);
      pbr_tb_frame frames[$];
      logic [31:0] status;
      longint first = highest_seq() + 1;
      set_enables(enable_mask);
      for (int unsigned k = 0; k < book_size; k++) begin
        int unsigned port = k % N_PORTS;
        frames.push_back(book_order(port, (k + k / N_PORTS) % N_SESSIONS,
                                    book_accounts[k % book_accounts.size()],
                                    traders[(k / 3) % traders.size()], k));
        send(frames[$]);
        if (k == book_size / 2) begin
          env.wait_quiet(24);
          if (AUDIT_EN)
            foreach (frames[f])
              if (f % 4 == 0) env.send_report(REPORT_FILL, frames[f].port,
                                              frames[f].client_order_id(), 1);
          kill(source, target, 1);
          read_status(status);
          expectations++;
          if (status[3] !== 1'b0 || status[4] !== 1'b0)
            env.control_error($sformatf("%s: %s: STATUS %08h after the kill, walk flags set",
                                        name, what, status));
        end
      end
      env.wait_quiet(40);

      // Long enough for a whole pass, had one been requested
      env.cycles(2 * (BOOK_BUCKETS + 1) + 64);
      read_status(status);
      expectations++;
      if (status[3] !== 1'b0 || status[4] !== 1'b0)
        env.control_error($sformatf("%s: %s: STATUS %08h after the pass time", name, what,
                                    status));
      send_wait(book_order(0, 0, book_accounts[0], traders[0], 1));
      expect_consecutive(first, highest_seq(), what);
      kill(source, target, 0);
      env.wait_quiet(24);
    endtask

    task scenario();
      source_e sources[6] = '{SOURCE_REGISTER, SOURCE_PIN, SOURCE_SESSION, SOURCE_ACCOUNT,
                              SOURCE_FIRM, SOURCE_TRADER};
      int unsigned targets[6];
      logic [31:0] status;
      int unsigned expected[longint];
      targets = '{0, 0, N_SESSIONS - 1, book_accounts[1], firms_used - 1, traders[2]};

      // Every enable at 0, then every enable but the kill's own kind
      foreach (sources[s]) window(sources[s], targets[s], 5'b00000);
      foreach (sources[s]) window(sources[s], targets[s], ~(5'b1 << kind_of(sources[s])));

      // An enable set while its kill is already set cancels nothing
      set_enables(0);
      mark();
      kill(SOURCE_ACCOUNT, book_accounts[0], 1);
      set_enables(5'b00100);
      env.cycles(2 * (BOOK_BUCKETS + 1) + 64);
      read_status(status);
      expectations++;
      if (status[3] !== 1'b0)
        env.control_error($sformatf("%s: enable set after its kill: STATUS %08h", name, status));
      expect_cancels(expected, "enable set after its kill");
      kill(SOURCE_ACCOUNT, book_accounts[0], 0);
      set_enables(0);
      env.wait_quiet(24);

      expectations++;
      if (tap.generated_total != 0)
        env.control_error($sformatf("%s: %0d generated cancels with no enabled kill", name,
                                    tap.generated_total));
      env.expect_read(REG_GEN_CANCELS, 32'h0, "GEN_CANCELS with no enabled kill");
      clear_book();
      check_levels();
      $display("%s: %0d windows with consecutive sequence numbers", name, windows);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Base of the tests that place orders by index position
  // ---------------------------------------------------------------------------
  // Orders go out of port 0 one after another, so the index is filled in
  // send order and the test knows the position of each. The first walk after
  // reset starts at position 0, and a walk that no request extends issues
  // exactly one pass, so the pointer rests at 0 until an extension. A probe
  // is issued at most once per cycle from the start point, seven cycles
  // after the request, and a generated cancel at least three cycles after
  // the probe that found its key. So the cancel of an order at position p
  // is issued no earlier than 10 + p cycles after the write that requested
  // the walk was launched.
  class pbr_tb_mc_position_test extends pbr_tb_mc_test;
    bit pointer_at_zero = 1;

    function new(pbr_tb_env env, string name);
      super.new(env, name);
    endfunction

    function int position(pbr_tb_frame frame);
      longint key = key_of_frame(frame);
      return index.position_of.exists(key) ? index.position_of[key] : -1;
    endfunction

    // Client order ID of port 0 whose position falls in a range
    function logic [31:0] coid_at(int unsigned low, int unsigned high);
      for (int unsigned tries = 0; tries < 200000; tries++) begin
        logic [31:0] candidate = fresh_client_order_id(0);
        int place = index.would_place(0, candidate);
        if (place >= int'(low) && place <= int'(high)) return candidate;
      end
      $fatal(1, "%s: no client order ID found at positions %0d to %0d", name, low, high);
      return 0;
    endfunction

    // A tracked book of port 0: count orders, each in scope of the account
    // and trader given unless k is a multiple of four
    task track_book(int unsigned count, int unsigned account, int unsigned trader,
                    ref pbr_tb_frame in_scope_frames[$], ref pbr_tb_frame other_frames[$],
                    input string what);
      pbr_tb_frame frames[$];
      for (int unsigned k = 0; k < count; k++) begin
        bit inside_scope = k % 4 != 0;
        int unsigned other_account = (account == book_accounts[0]) ? book_accounts[1] :
            book_accounts[0];
        int unsigned other_trader = (trader == traders[0]) ? traders[1] : traders[0];
        pbr_tb_frame frame = book_order(0, k % N_SESSIONS, inside_scope ? account : other_account,
                                        inside_scope ? trader : other_trader, k);
        while (env.ports[0].queue.size() > 4) env.cycles(1);
        send(frame);
        frames.push_back(frame);
        if (inside_scope) in_scope_frames.push_back(frame);
        else other_frames.push_back(frame);
      end
      env.wait_quiet(40);
      expect_placed(frames, what, 1);
    endtask

    // A cancel issued no earlier than 10 + p cycles after launch reads the
    // kill state after a change whose write response came at or before
    // launch + p, with the spec's four cycles and a margin of three
    function bit surely_after(pbr_tb_frame frame, longint launched, longint changed);
      int p = position(frame);
      return pointer_at_zero && p >= 0 && launched + 10 + longint'(p) >= changed + 7;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // mc_midwalk: kill and enable cleared during a walk, a second kill and the
  // pin during a walk, and cancel-pending orders skipped
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_midwalk extends pbr_tb_mc_position_test;
    int unsigned book_size;
    int unsigned late_skipped;
    int unsigned early_cancelled;

    function new(pbr_tb_env env);
      super.new(env, "mc_midwalk");
      book_size = (BOOK_BUCKETS >= 4096) ? 480 : 160;
      min_expectations = 4 * book_size;
      min_generated = book_size;
      min_reports = book_size;
    endfunction

    // The kill, or its enable, is cleared half a pass after the start point.
    // Orders at positions the walk reaches after that are never cancelled,
    // and no order is cancelled twice or out of scope.
    task cleared_mid_walk(source_e source, int unsigned target, bit clear_enable);
      string what = $sformatf("%s %0d with its %s cleared mid-walk", source_name(source),
                              target, clear_enable ? "enable" : "kill");
      pbr_tb_frame targets[$];
      pbr_tb_frame bystanders[$];
      int unsigned expected[longint];
      longint launched;
      longint changed;
      int unsigned late = 0;
      int unsigned cancelled = 0;
      track_book(book_size, book_accounts[2], traders[2], targets, bystanders, what);
      set_enables(5'b1 << kind_of(source));
      mark();
      note_kill(source, target, 1);
      launched = env.sys.cycle;
      write_kill(source, target, 1);
      while (env.sys.cycle < launched + 7 + longint'(BOOK_BUCKETS) / 2) env.cycles(1);
      if (clear_enable) set_enables(0);
      else kill(source, target, 0);
      changed = env.axil.last_resp_cycle;
      walk_end();

      foreach (targets[k]) begin
        longint key = key_of_frame(targets[k]);
        int unsigned count = sent_since_mark(key);
        expectations++;
        if (count > 1)
          env.control_error($sformatf("%s: %s: %0d generated cancels of %s", name, what, count,
                                      targets[k].describe()));
        if (surely_after(targets[k], launched, changed)) begin
          late++;
          if (count != 0)
            env.control_error($sformatf("%s: %s: order at position %0d cancelled after the clear at cycle %0d (walk launched at %0d)",
                                        name, what, position(targets[k]), changed, launched));
        end
        if (count > 0) begin
          cancelled++;
          for (int m = tap.generated_of[key].size() - int'(count); m < tap.generated_of[key].size(); m++)
            check_message(tap.generated_of[key][m], what);
          if (AUDIT_EN && tap.record_count(key) > 0)
            check_record(tap.records_of[key][$], targets[k], 0, what);
        end
      end
      foreach (bystanders[k]) expected[key_of_frame(bystanders[k])] = 0;
      foreach (targets[k]) expected[key_of_frame(targets[k])] = sent_since_mark(key_of_frame(targets[k]));
      expect_cancels(expected, {what, ", outside the scope"}, 0);
      $display("%s: %s: walk launched at cycle %0d, cleared by cycle %0d, %0d of %0d orders cancelled, %0d past the clear",
               name, what, launched, changed, cancelled, targets.size(), late);
      early_cancelled += cancelled;
      late_skipped += late;
      expectations++;
      if (cancelled == 0 || late == 0)
        env.control_error($sformatf("%s: %s: %0d cancelled and %0d past the clear, the clear did not land mid-walk",
                                    name, what, cancelled, late));

      // The kill written again cancels the rest, each exactly once
      if (clear_enable) begin
        mark();
        set_enables(5'b1 << kind_of(source));
        env.cycles(2 * (BOOK_BUCKETS + 1));
        expected.delete();
        expect_cancels(expected, {what, ", enable set again with no request"});
        kill(source, target, 0);
      end
      walk(source, target, {what, ", written again"});
      kill(source, target, 0);
      set_enables(0);
      confirm_generated();
      check_levels();
    endtask

    // Orders made cancel-pending by a strategy cancel before the kill, and
    // during the walk ahead of their visit, are not sent a generated cancel
    task pending_skipped();
      string what = "cancel-pending orders";
      pbr_tb_frame targets[$];
      pbr_tb_frame bystanders[$];
      pbr_tb_frame late_cancels[$];
      pbr_tb_frame late_orders[$];
      int unsigned expected[longint];
      longint launched;
      int unsigned account = book_accounts[3];
      track_book(book_size, account, traders[3], targets, bystanders, what);
      foreach (targets[k]) if (k % 5 == 0) send(follow_up(targets[k], MSG_CANCEL, 0, 0));
      env.wait_quiet(40);
      set_enables(5'b00100);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      foreach (targets[k]) expected[key_of_frame(targets[k])] = (k % 5 == 0) ? 0 : 1;
      foreach (bystanders[k]) expected[key_of_frame(bystanders[k])] = 0;
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, account, 1);

      // Cancels of orders in the second half of the pass
      foreach (targets[k])
        if (k % 5 != 0 && position(targets[k]) > int'(BOOK_BUCKETS / 2) && late_orders.size() < 16)
        begin
          late_orders.push_back(targets[k]);
          late_cancels.push_back(follow_up(targets[k], MSG_CANCEL, 0, 0));
          send(late_cancels[$]);
        end
      walk_end();

      // A cancel answered before the earliest visit of its order decides it
      foreach (late_orders[k]) begin
        longint key = key_of_frame(late_orders[k]);
        longint answered = responded(late_cancels[k]) ? tap.cycle_of[late_cancels[k].seq] : -1;
        if (answered >= 0 && surely_after(late_orders[k], launched, answered)) begin
          expected[key] = 0;
          late_skipped++;
        end else expected[key] = sent_since_mark(key);
      end
      expect_cancels(expected, what);
      kill(SOURCE_ACCOUNT, account, 0);
      set_enables(0);
      confirm_generated();
      clear_book();
      check_levels();
    endtask

    // A second kill during a walk extends it over the whole book
    task extended();
      string what = "second account kill during a walk";
      pbr_tb_frame targets[$];
      pbr_tb_frame bystanders[$];
      int unsigned expected[longint];
      longint launched;
      track_book(book_size, book_accounts[0], traders[0], targets, bystanders, what);
      set_enables(5'b00100);
      mark();
      note_kill(SOURCE_ACCOUNT, book_accounts[0], 1);
      note_kill(SOURCE_ACCOUNT, book_accounts[1], 1);
      expect_scope(expected);
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, book_accounts[0], 1);
      while (env.sys.cycle < launched + longint'(BOOK_BUCKETS) / 3) env.cycles(1);
      write_kill(SOURCE_ACCOUNT, book_accounts[1], 1);
      pointer_at_zero = 0;
      walk_end();
      expect_cancels(expected, what);
      kill(SOURCE_ACCOUNT, book_accounts[0], 0);
      kill(SOURCE_ACCOUNT, book_accounts[1], 0);
      set_enables(0);
      confirm_generated();
      check_levels();
    endtask

    // The pin rises during a session kill's walk and extends it to every
    // order
    task pin_during_walk();
      string what = "kill pin during a session kill's walk";
      pbr_tb_frame targets[$];
      pbr_tb_frame bystanders[$];
      int unsigned expected[longint];
      longint launched;
      track_book(book_size, book_accounts[4], traders[1], targets, bystanders, what);
      set_enables(5'b00011);
      mark();
      note_kill(SOURCE_SESSION, 0, 1);
      note_kill(SOURCE_PIN, 0, 1);
      expect_scope(expected);
      launched = env.sys.cycle;
      write_kill(SOURCE_SESSION, 0, 1);
      while (env.sys.cycle < launched + longint'(BOOK_BUCKETS) / 3) env.cycles(1);
      write_kill(SOURCE_PIN, 0, 1);
      walk_end();
      expect_cancels(expected, what, 0);
      kill(SOURCE_PIN, 0, 0);
      kill(SOURCE_SESSION, 0, 0);
      set_enables(0);
      confirm_generated();

      // The pin alone
      track_book(book_size / 2, book_accounts[4], traders[1], targets, bystanders, "kill pin alone");
      set_enables(5'b00001);
      walk(SOURCE_PIN, 0, "kill pin alone");
      kill(SOURCE_PIN, 0, 0);
      set_enables(0);
      confirm_generated();
      clear_book();
      check_levels();
    endtask

    task scenario();
      cleared_mid_walk(SOURCE_ACCOUNT, book_accounts[2], 0);
      pending_skipped();
      cleared_mid_walk(SOURCE_TRADER, traders[2], 1);
      extended();
      pin_during_walk();
      $display("%s: %0d orders cancelled before a clear, %0d skipped past a clear or a cancel",
               name, early_cancelled, late_skipped);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_reject_cancel: REJECT_CANCEL of a strategy cancel before the visit,
  // and of a generated cancel followed by another request
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_reject_cancel extends pbr_tb_mc_position_test;
    int unsigned filler_count;
    bit          extension_seen;

    function new(pbr_tb_env env);
      super.new(env, "mc_reject_cancel");
      filler_count = (BOOK_BUCKETS >= 4096) ? 120 : 40;
      min_expectations = 2 * filler_count;
      min_generated = filler_count * 3 / 4;
      min_reports = filler_count;
    endfunction

    // Report of a reject, kept so that its transfer cycle can be read
    task reject_now(pbr_tb_frame frame, output pbr_tb_report report);
      reject_cancel(frame);
      report = env.report_driver.reports[$];
      while (env.report_driver.reports.size() > 0 || env.report_driver.busy) env.cycles(1);
    endtask

    task scenario();
      int unsigned account = book_accounts[1];
      int unsigned trader = traders[0];
      pbr_tb_frame fillers[$];
      pbr_tb_frame others[$];
      pbr_tb_frame late;
      pbr_tb_frame early;
      pbr_tb_frame again[$];
      pbr_tb_frame pair[$];
      pbr_tb_report report;
      int unsigned expected[longint];
      longint launched;
      int unsigned waited = 0;
      bit active;

      // Fillers in scope after a few early positions, one order late in the
      // pass and one early
      track_book(filler_count, account, trader, fillers, others, "fillers");
      late = book_order(0, 0, account, trader, 1, coid_at(3 * BOOK_BUCKETS / 4, BOOK_BUCKETS - 1));
      send(late);
      early = book_order(0, 0, account, trader, 2, coid_at(8, 24));
      send(early);
      env.wait_quiet(40);
      pair.push_back(late);
      pair.push_back(early);
      expect_placed(pair, "late and early orders", 1);

      // The late order's strategy cancel is rejected by the exchange just
      // after the kill, long before the walk reaches it
      send_wait(follow_up(late, MSG_CANCEL, 0, 0));
      set_enables(5'b00100);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      foreach (fillers[k]) expected[key_of_frame(fillers[k])] = 1;
      foreach (others[k]) expected[key_of_frame(others[k])] = 0;
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, account, 1);
      reject_now(late, report);

      // Reports wait at most 16 cycles for their turn
      expectations++;
      if (surely_after(late, launched, report.accept_cycle + 20))
        expected[key_of_frame(late)] = 1;
      else
        env.control_error($sformatf("%s: reject of the late order accepted at cycle %0d, too late for position %0d",
                                    name, report.accept_cycle, position(late)));

      // The early order's generated cancel is rejected, and the kill is
      // written again while the walk runs, so the order is cancelled twice
      while (sent_since_mark(key_of_frame(early)) == 0) begin
        env.cycles(1);
        if (++waited > 20 * (BOOK_BUCKETS + 1))
          $fatal(1, "%s: no generated cancel of the early order", name);
      end
      reject_now(early, report);
      env.cycles(24);
      env.walk_active(active);
      extension_seen = active;
      write_kill(SOURCE_ACCOUNT, account, 1);
      pointer_at_zero = 0;
      expected[key_of_frame(early)] = 2;
      walk_end();
      expect_cancels(expected, "strategy cancel rejected before the visit");
      $display("%s: generated cancel rejected %s, then cancelled again", name,
               extension_seen ? "during the walk" : "after the walk");

      // Generated cancels rejected after the walk, and a later walk
      foreach (fillers[k]) if (k % 4 == 1) again.push_back(fillers[k]);
      foreach (again[k]) reject_cancel(again[k]);
      env.wait_quiet(40);
      expected.delete();
      foreach (fillers[k]) expected[key_of_frame(fillers[k])] = 0;
      foreach (again[k]) expected[key_of_frame(again[k])] = 1;
      expected[key_of_frame(late)] = 0;
      expected[key_of_frame(early)] = 0;
      mark();
      write_kill(SOURCE_ACCOUNT, account, 1);
      walk_end();
      expect_cancels(expected, "generated cancels rejected, then a second kill");

      // Confirms release every level
      kill(SOURCE_ACCOUNT, account, 0);
      set_enables(0);
      confirm_generated();
      clear_book();
      check_levels();
      expectations++;
      if (BOOK_BUCKETS >= 4096 && !extension_seen)
        env.control_error($sformatf("%s: the walk had ended before the kill was written again",
                                    name));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_held_key: a key held in the key queue across a new start point
  // ---------------------------------------------------------------------------
  // One session holds tready low, so its generator FIFO fills and every
  // generated cancel waits for room while the probes go on. The target's key
  // is therefore still in the key queue when the kill is written again, and
  // its generated cancel is issued after the new start point. The exchange
  // rejects it, and the new pass, which began past the target's position,
  // visits the target once more at its end.
  class pbr_tb_test_mc_held_key extends pbr_tb_mc_position_test;
    localparam int unsigned BLOCKERS = 24;
    localparam int unsigned HOLD_CYCLES = 100;

    function new(pbr_tb_env env);
      super.new(env, "mc_held_key");
      min_expectations = BLOCKERS + 4;
      min_generated = BLOCKERS + 2;
      min_reports = BLOCKERS;
    endfunction

    task scenario();
      string what = "key held across a new start point";
      int unsigned account = book_accounts[1];
      int unsigned trader = traders[0];
      int unsigned held = N_SESSIONS - 1;
      pbr_tb_frame blockers[$];
      pbr_tb_frame single[$];
      pbr_tb_frame target;
      pbr_tb_report report;
      int unsigned expected[longint];
      longint target_key;
      longint launched;
      longint answered;
      int unsigned last_blocker = 0;
      int unsigned waited = 0;

      // Blockers on the held session early in the pass, then the target.
      // Each is placed in the index as it is chosen, because a blocker that
      // shares a bucket with an earlier one would otherwise go to its other
      // bank, far later in the pass.
      for (int unsigned k = 0; k < BLOCKERS; k++) begin
        blockers.push_back(book_order(0, held, account, trader, k, coid_at(8, 48)));
        void'(index.place(0, blockers[$].client_order_id()));
        while (env.ports[0].queue.size() > 4) env.cycles(1);
        send(blockers[$]);
      end
      env.wait_quiet(40);
      expect_placed(blockers, "blockers");
      foreach (blockers[k])
        if (position(blockers[k]) > int'(last_blocker)) last_blocker = position(blockers[k]);
      target = book_order(0, 0, account, trader, BLOCKERS,
                          coid_at(last_blocker + 8, last_blocker + 16));
      void'(index.place(0, target.client_order_id()));
      send_wait(target, 40);
      single.push_back(target);
      expect_placed(single, "target");
      target_key = key_of_frame(target);

      // First request with the session held. The target's probe is issued
      // within a cycle per position and per earlier generated cancel.
      env.session_monitors[held].sink.mode = READY_NEVER;
      set_enables(5'b00100);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      foreach (blockers[k]) expected[key_of_frame(blockers[k])] = 1;
      expected[target_key] = 2;
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, account, 1);
      while (env.sys.cycle < launched + 10 + longint'(position(target)) + longint'(BLOCKERS) + 40)
        env.cycles(1);

      // Second request while the key waits for room
      write_kill(SOURCE_ACCOUNT, account, 1);
      answered = env.axil.last_resp_cycle;
      pointer_at_zero = 0;
      env.cycles(HOLD_CYCLES);
      expectations++;
      if (tap.generated_count(target_key) != 0 || tap.record_count(target_key) != 0)
        env.control_error($sformatf(
                          "%s: %s: the target's generated cancel was sent before the hold ended at cycle %0d (second kill answered at %0d)",
                          name, what, env.sys.cycle, answered));

      // Room comes back, and the target's first generated cancel is rejected
      env.session_monitors[held].sink.mode = READY_ALWAYS;
      while (sent_since_mark(target_key) == 0) begin
        env.cycles(1);
        if (++waited > 20 * (BOOK_BUCKETS + 1))
          $fatal(1, "%s: %s: no generated cancel of the target", name, what);
      end
      reject_cancel(target);
      report = env.report_driver.reports[$];
      while (env.report_driver.reports.size() > 0 || env.report_driver.busy) env.cycles(1);

      // The pointer moves at most one position a cycle from the first start
      // point, so the new pass reaches the target again no earlier than a
      // whole pass after that point. Reports wait at most 16 cycles.
      expectations++;
      if (report.accept_cycle + 20 > launched + 10 + longint'(BOOK_BUCKETS) + 1 + longint'(position(target)))
        env.control_error($sformatf("%s: %s: reject accepted at cycle %0d, too late for the second visit (first kill launched at %0d)",
                                    name, what, report.accept_cycle, launched));
      walk_end();
      expect_cancels(expected, what);
      $display("%s: target at position %0d after blockers up to %0d, second kill answered at cycle %0d, reject accepted at %0d",
               name, position(target), last_blocker, answered, report.accept_cycle);

      // Confirms release every level
      kill(SOURCE_ACCOUNT, account, 0);
      set_enables(0);
      confirm_generated();
      clear_book();
      check_levels();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_race: orders approved just before the kill, and ops on one order at
  // every issue distance from its generated cancel
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_race extends pbr_tb_mc_test;
    typedef enum int {
      RACE_CANCEL,
      RACE_REPLACE,
      RACE_PARTIAL_FILL,
      RACE_FULL_FILL,
      RACE_CONFIRM,
      RACE_REJECT_CANCEL
    } race_e;

    localparam int DISTANCE = 8;
    int unsigned account;
    int unsigned trader;
    logic [31:0] race_coids[$];
    int unsigned next_race;
    longint      latency_of[race_e];
    longint      cancel_delay;
    bit          reached[string];
    bit          measured[string];
    int unsigned both_issued;
    int unsigned close_approvals;

    function new(pbr_tb_env env);
      super.new(env, "mc_race");
      account = book_accounts[2];
      trader = traders[1];
      min_expectations = 200;
      min_generated = 100;
    endfunction

    static function string race_name(race_e race);
      case (race)
        RACE_CANCEL:        return "strategy cancel";
        RACE_REPLACE:       return "growing replace";
        RACE_PARTIAL_FILL:  return "partial fill";
        RACE_FULL_FILL:     return "full fill";
        RACE_CONFIRM:       return "cancel confirm";
        default:            return "REJECT_CANCEL";
      endcase
    endfunction

    // Cycle of a time of day seen in a record
    function longint cycle_of_tod(logic [63:0] tod);
      return env.sys.cycle - longint'((env.sys.tod - tod) / 64'(TOD_STEP));
    endfunction

    function longint issue_cycle(longint seq);
      if (!tap.tod_of.exists(seq)) return -1;
      return cycle_of_tod(tap.tod_of[seq]);
    endfunction

    // -------------------------------------------------------------------------
    // Orders approved within 16 cycles of the kill
    // -------------------------------------------------------------------------
    // Every port streams new orders of the account, and the kill lands in
    // the stream. Each order that was approved is cancelled exactly once.
    task stream_kill(source_e source, int unsigned target, int unsigned delay);
      string what = $sformatf("%s %0d cycles into a stream", source_name(source), delay);
      pbr_tb_frame frames[$];
      int unsigned expected[longint];
      longint first_reject = -1;
      bit streaming = 1;
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      set_enables(5'b1 << kind_of(source));
      mark();
      note_kill(source, target, 1);
      expect_scope(expected);
      fork
        begin
          int unsigned k = 0;
          while (streaming) begin
            foreach (env.ports[p])
              if (env.ports[p].queue.size() < 2) begin
                frames.push_back(book_order(p, (p + k) % N_SESSIONS, account, trader, k));
                send(frames[$]);
                k++;
              end
            env.cycles(1);
          end
        end
        begin
          env.cycles(delay);
          write_kill(source, target, 1);
          env.cycles(48);
          streaming = 0;
        end
      join
      env.wait_quiet(40);
      walk_end();
      foreach (frames[k]) begin
        expected[key_of_frame(frames[k])] = (approved(frames[k]) && in_scope(frames[k])) ? 1 : 0;
        if (!approved(frames[k]) && responded(frames[k]) &&
            (first_reject < 0 || frames[k].seq < first_reject))
          first_reject = frames[k].seq;
      end
      expect_cancels(expected, what);

      // Approvals issued in the 16 cycles before the first kill reject
      if (AUDIT_EN && first_reject >= 0)
        foreach (frames[k])
          if (approved(frames[k]) && frames[k].seq < first_reject &&
              tap.tod_of.exists(frames[k].seq) && tap.tod_of.exists(first_reject) &&
              tap.tod_of[first_reject] - tap.tod_of[frames[k].seq] <= 16 * TOD_STEP)
            close_approvals++;
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      kill(source, target, 0);
      set_enables(0);
      confirm_generated();
    endtask

    // -------------------------------------------------------------------------
    // Ops on one order around its generated cancel
    // -------------------------------------------------------------------------
    // Every race order shares both candidate buckets, so each in turn takes
    // the same way of an otherwise empty index and the walker reaches it at
    // the same time after the kill
    function pbr_tb_frame race_order();
      pbr_tb_frame frame = book_order(0, 0, account, trader, next_race, race_coids[next_race]);
      next_race++;
      return frame;
    endfunction

    function pbr_tb_frame race_frame(race_e race, pbr_tb_frame original);
      case (race)
        RACE_CANCEL:  return follow_up(original, MSG_CANCEL, 0, 0);
        RACE_REPLACE: return follow_up(original, MSG_REPLACE, longint'(original.quantity()) + 50,
                                       longint'(original.price()));
        default:      return null;
      endcase
    endfunction

    task launch(race_e race, pbr_tb_frame original, pbr_tb_frame frame);
      case (race)
        RACE_CANCEL, RACE_REPLACE: send(frame);
        RACE_PARTIAL_FILL:         partial_fill(original);
        RACE_FULL_FILL:
        env.send_report(REPORT_FILL, original.port, original.client_order_id(),
                        32'(original.quantity()));
        RACE_CONFIRM:              env.send_report(REPORT_CANCEL_CONFIRM, original.port,
                                                   original.client_order_id());
        default:                   reject_cancel(original);
      endcase
    endtask

    // Issue cycle of the racing op from its record, or from its response
    // less the fixed latency where the build has no audit
    function longint race_issue(race_e race, pbr_tb_frame frame, longint first_seq);
      if (frame != null) begin
        if (AUDIT_EN) return issue_cycle(frame.seq);
        return responded(frame) ? tap.cycle_of[frame.seq] - longint'(STAGE_OUTPUT) + 1 : -1;
      end
      foreach (tap.kind_of_seq[seq])
        if (seq >= first_seq && tap.kind_of_seq[seq] == AUD_REPORT) return issue_cycle(seq);
      return -1;
    endfunction

    // Latency from the call to the issue of each kind of op, measured on a
    // live order with no walk
    task calibrate();
      race_e kinds[6] = '{RACE_CANCEL, RACE_REPLACE, RACE_PARTIAL_FILL, RACE_FULL_FILL,
                          RACE_CONFIRM, RACE_REJECT_CANCEL};
      foreach (kinds[k]) begin
        pbr_tb_frame original = race_order();
        pbr_tb_frame frame;
        longint called;
        longint first_seq;
        send_wait(original);
        if (kinds[k] == RACE_REJECT_CANCEL) send_wait(follow_up(original, MSG_CANCEL, 0, 0));
        frame = race_frame(kinds[k], original);
        first_seq = env.scoreboard.next_seq;
        called = env.sys.cycle;
        launch(kinds[k], original, frame);
        env.wait_quiet(40);
        latency_of[kinds[k]] = race_issue(kinds[k], frame, first_seq) - called;
        if (is_live(original)) confirm(original);
        else removed(original);
        env.wait_quiet(24);
      end
    endtask

    // One trial: the op is launched so that it issues offset cycles after
    // the generated cancel would issue alone
    task trial(race_e race, int offset);
      string what = $sformatf("%s at offset %0d", race_name(race), offset);
      pbr_tb_frame original = race_order();
      pbr_tb_frame frame;
      longint launched;
      longint first_seq;
      longint called;
      longint op_issue;
      longint generated_issue = -1;
      longint planned;
      int unsigned count;
      send_wait(original);
      if (race == RACE_REJECT_CANCEL) send_wait(follow_up(original, MSG_CANCEL, 0, 0));
      frame = race_frame(race, original);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      first_seq = env.scoreboard.next_seq;
      launched = env.sys.cycle;
      fork
        write_kill(SOURCE_ACCOUNT, account, 1);
        begin
          while (env.sys.cycle < launched + cancel_delay + longint'(offset) - latency_of[race]) env.cycles(1);
          called = env.sys.cycle;
          launch(race, original, frame);
        end
      join
      walk_end();
      count = sent_since_mark(key_of_frame(original));
      if (AUDIT_EN && count > 0) begin
        logic [511:0] record = tap.records_of[key_of_frame(original)][$];
        generated_issue = issue_cycle(longint'(record[63:32]));
      end
      // The distance at which the op was driven is that of its own issue
      // without a hold, against the generated cancel's issue alone
      planned = called + latency_of[race] - (launched + cancel_delay);
      if (planned >= -longint'(DISTANCE) && planned <= longint'(DISTANCE))
        reached[$sformatf("%0d:%0d", race, planned)] = 1;

      // Two ops of one order are never issued one to three slots apart
      op_issue = race_issue(race, frame, first_seq);
      if (op_issue >= 0 && generated_issue >= 0) begin
        longint distance = op_issue - generated_issue;
        both_issued++;
        measured[$sformatf("%0d:%0d", race, distance)] = 1;
        expectations++;
        if (distance >= -3 && distance <= 3)
          env.control_error($sformatf("%s: %s: issued %0d cycles from the generated cancel of its order",
                                      name, what, distance));
      end

      // Outcomes that do not depend on the order of the two
      expectations++;
      case (race)
        RACE_PARTIAL_FILL, RACE_REPLACE:
        if (count != 1)
          env.control_error($sformatf("%s: %s: %0d generated cancels, expected 1", name, what,
                                      count));
        default:
        if (count > 1)
          env.control_error($sformatf("%s: %s: %0d generated cancels, expected at most 1", name,
                                      what, count));
      endcase
      if (count > 0) check_message(tap.generated_of[key_of_frame(original)][$], what);
      kill(SOURCE_ACCOUNT, account, 0);
      if (is_live(original)) confirm(original);
      else removed(original);
      env.wait_quiet(24);
    endtask

    task scenario();
      race_e kinds[6] = '{RACE_CANCEL, RACE_REPLACE, RACE_PARTIAL_FILL, RACE_FULL_FILL,
                          RACE_CONFIRM, RACE_REJECT_CANCEL};
      pbr_tb_frame original;
      logic [511:0] record;
      longint launched;
      logic [31:0] base;

      // Orders approved up to the kill, for each way a kill takes effect
      for (int unsigned delay = 20; delay < 26; delay += 2) begin
        stream_kill(SOURCE_ACCOUNT, account, delay);
        stream_kill(SOURCE_SESSION, 0, delay + 1);
        stream_kill(SOURCE_REGISTER, 0, delay);
        stream_kill(SOURCE_PIN, 0, delay + 1);
      end
      clear_book();
      $display("%s: %0d orders approved within 16 cycles before the first kill reject", name,
               close_approvals);
      expectations++;
      if (AUDIT_EN && close_approvals < 16)
        env.control_error($sformatf("%s: only %0d approvals within 16 cycles of a kill", name,
                                    close_approvals));

      // Race orders share one bank 0 bucket a few dozen positions into the
      // pass, and each in turn meets an empty index, so takes bank 0
      do base = $urandom();
      while (index.bucket(0, 0, base) < 48 || index.bucket(0, 0, base) > 96);
      pbr_tb_mc_index::same_buckets(0, base, 256, race_coids, 0);
      if (race_coids.size() < 200) $fatal(1, "%s: only %0d race orders found", name, race_coids.size());
      set_enables(5'b00100);
      calibrate();

      // The generated cancel alone, from the kill write's launch
      original = race_order();
      send_wait(original);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, account, 1);
      walk_end();
      if (sent_since_mark(key_of_frame(original)) != 1 || !AUDIT_EN)
        $fatal(1, "%s: no generated cancel of the calibration order", name);
      record = tap.records_of[key_of_frame(original)][$];
      cancel_delay = issue_cycle(longint'(record[63:32])) - launched;
      kill(SOURCE_ACCOUNT, account, 0);
      confirm(original);
      env.wait_quiet(24);
      $display("%s: generated cancel issued %0d cycles after the kill write; op latencies %0d %0d %0d %0d %0d %0d",
               name, cancel_delay, latency_of[RACE_CANCEL], latency_of[RACE_REPLACE],
               latency_of[RACE_PARTIAL_FILL], latency_of[RACE_FULL_FILL],
               latency_of[RACE_CONFIRM], latency_of[RACE_REJECT_CANCEL]);

      foreach (kinds[k])
        for (int offset = -DISTANCE - 2; offset <= DISTANCE + 2; offset++) trial(kinds[k], offset);
      set_enables(0);
      clear_book();
      check_levels();

      // Every distance from 0 to 8 on both sides, for every kind of op
      foreach (kinds[k]) begin
        string line = $sformatf("%s: %s driven at distances", name, race_name(kinds[k]));
        string seen = "; issued at";
        int unsigned missing = 0;
        for (int d = -DISTANCE; d <= DISTANCE; d++)
          if (reached.exists($sformatf("%0d:%0d", kinds[k], d))) line = {line, $sformatf(" %0d", d)};
          else missing++;
        for (int d = -3 * DISTANCE; d <= 3 * DISTANCE; d++)
          if (measured.exists($sformatf("%0d:%0d", kinds[k], d))) seen = {seen, $sformatf(" %0d", d)};
        $display("%s%s", line, seen);
        expectations++;
        if (missing != 0)
          env.control_error($sformatf("%s: %s missed %0d distances from -8 to 8", name,
                                      race_name(kinds[k]), missing));
      end
      $display("%s: %0d trials with both the op and the generated cancel issued", name,
               both_issued);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_head_hold: a generated cancel waits for its order's own copy when the
  // order waits in its port behind a message for a stalled session
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_head_hold extends pbr_tb_mc_test;
    int unsigned port;
    int unsigned busy_session;
    int unsigned free_session;
    int unsigned held_checked;

    function new(pbr_tb_env env);
      super.new(env, "mc_head_hold");
      port = N_PORTS - 1;
      busy_session = 1;
      free_session = 0;
      min_expectations = 20;
      min_generated = 10;
    endfunction

    // An ID whose bank 0 bucket comes early in the pass, so that the walk
    // reaches the order while it still waits in its port
    function logic [31:0] early_coid(int unsigned from_port);
      logic [31:0] coid;
      do coid = fresh_client_order_id(from_port);
      while (index.bucket(0, from_port, coid) > 32);
      return coid;
    endfunction

    // Copy of the order leaves its session before its generated cancel
    function void expect_order_first(pbr_tb_frame frame, string what);
      longint key = key_of_frame(frame);
      expectations++;
      if (!tap.copies_of.exists(key) || tap.generated_count(key) == 0) begin
        env.control_error($sformatf("%s: %s: copy %0d, generated cancels %0d for %s", name, what,
                                    tap.copies_of.exists(key), tap.generated_count(key),
                                    frame.describe()));
        return;
      end
      if (tap.copies_of[key][0].last_cycle >= tap.generated_of[key][0].first_cycle)
        env.control_error($sformatf("%s: %s: generated cancel from cycle %0d on session %0d ahead of its order's copy ending at cycle %0d",
                                    name, what, tap.generated_of[key][0].first_cycle,
                                    tap.generated_of[key][0].session,
                                    tap.copies_of[key][0].last_cycle));
      held_checked++;
    endfunction

    // Orders for the stalled session fill its output and the port's buffer,
    // and the last order of the port goes to another session. All are
    // approved just before the account kill.
    task round(int unsigned stall, int unsigned ahead);
      string what = $sformatf("%0d orders for a session stalled %0d cycles", ahead, stall);
      pbr_tb_frame frames[$];
      pbr_tb_frame last;
      int unsigned expected[longint];
      int unsigned account = book_accounts[0];
      env.session_monitors[busy_session].sink.mode = READY_NEVER;
      env.ports[port].back_to_back = 1;
      for (int unsigned k = 0; k < ahead; k++) begin
        frames.push_back(book_order(port, busy_session, account, traders[0], k));
        send(frames[$]);
      end
      last = book_order(port, free_session, account, traders[0], ahead, early_coid(port));
      send(last);
      frames.push_back(last);
      for (int unsigned waited = 0; !responded(last) && waited < 4000; waited++) env.cycles(1);
      expectations++;
      if (!responded(last))
        env.control_error($sformatf("%s: %s: the last order was not decided behind the stall",
                                    name, what));
      set_enables(5'b00100);
      mark();
      note_kill(SOURCE_ACCOUNT, account, 1);
      expect_scope(expected);
      foreach (frames[k]) expected[key_of_frame(frames[k])] = 1;
      write_kill(SOURCE_ACCOUNT, account, 1);
      env.cycles(stall);
      env.session_monitors[busy_session].sink.mode = READY_ALWAYS;
      env.ports[port].back_to_back = 0;
      walk_end(stall);
      expect_placed(frames, what);
      expect_cancels(expected, what);
      foreach (frames[k]) expect_order_first(frames[k], what);
      kill(SOURCE_ACCOUNT, account, 0);
      set_enables(0);
      confirm_generated();
      check_levels();
    endtask

    task scenario();
      round(120, 1);
      round(600, 1);
      round(400, 3);
      round(3000, 2);
      $display("%s: %0d generated cancels checked behind their orders", name, held_checked);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_stalled_session: a global kill while one session holds tready low
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_stalled_session extends pbr_tb_mc_test;
    int unsigned book_size;

    function new(pbr_tb_env env);
      super.new(env, "mc_stalled_session");
      book_size = 16 * N_PORTS * N_SESSIONS;
      if (book_size > 600) book_size = 600;
      min_expectations = 2 * book_size;
      min_generated = book_size;
    endfunction

    task round(source_e source, int unsigned stalled, int unsigned stall_after);
      string what = $sformatf("%s with session %0d stalled", source_name(source), stalled);
      pbr_tb_frame frames[$];
      int unsigned expected[longint];
      logic [31:0] status;
      longint launched;
      int unsigned polls = 0;
      int unsigned limit;
      for (int unsigned k = 0; k < book_size; k++) begin
        int unsigned port = k % N_PORTS;
        frames.push_back(book_order(port, (k / N_PORTS + k) % N_SESSIONS,
                                    book_accounts[k % book_accounts.size()],
                                    traders[k % traders.size()], k));
        while (env.ports[port].queue.size() > 4) env.cycles(1);
        send(frames[$]);
      end
      env.wait_quiet(40);
      expect_placed(frames, what);
      env.session_monitors[stalled].sink.mode = READY_NEVER;
      set_enables(5'b1 << kind_of(source));
      mark();
      note_kill(source, 0, 1);
      expect_scope(expected);
      launched = env.sys.cycle;
      write_kill(source, 0, 1);

      // The pass ends and waits for room on the stalled session alone
      limit = 8 * (BOOK_BUCKETS + 1 + book_size) + 4 * book_size + 32'(WALK_STALL_CYCLES) + 64 * N_PORTS + 4000;
      do begin
        env.cycles(stall_after);
        read_status(status);
        if (++polls * stall_after > limit)
          $fatal(1, "%s: %s: the pass never ended, STATUS %08h", name, what, status);
      end while (!(status[3] === 1'b0 && status[4] === 1'b1));

      // The stalled session's cancels cannot leave, so the scoreboard is not
      // drained here
      env.cycles(200);
      foreach (expected[key]) begin
        bit on_stalled = placed[key].session() == stalled;
        expectations++;
        if (sent_since_mark(key) != (on_stalled ? 0 : 1))
          env.control_error($sformatf("%s: %s: %0d generated cancels while the pass waits, expected %0d (%s)",
                                      name, what, sent_since_mark(key), on_stalled ? 0 : 1,
                                      placed[key].describe()));
      end

      // Once the session moves, its orders are cancelled exactly once
      env.session_monitors[stalled].sink.mode = READY_ALWAYS;
      walk_end(32'(env.sys.cycle - launched));
      expect_cancels(expected, what);
      kill(source, 0, 0);
      set_enables(0);
      confirm_generated();
      check_levels();
    endtask

    task scenario();
      round(SOURCE_REGISTER, N_SESSIONS - 1, 64);
      round(SOURCE_REGISTER, 0, 16);
      round(SOURCE_PIN, N_SESSIONS - 1, 32);
      clear_book();
      check_levels();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_full_book_min: every order of a full book, the overflow store full
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_full_book_min extends pbr_tb_mc_test;
    function new(pbr_tb_env env);
      super.new(env, "mc_full_book_min");
      min_expectations = 2 * N_ORDERS;
      min_generated = N_ORDERS;
      min_reports = N_ORDERS;
      min_decisions = N_ORDERS + 1;
    endfunction

    task scenario();
      logic [31:0] shared[$];
      logic [31:0] base;
      pbr_tb_frame frames[$];
      int unsigned expected[longint];
      int unsigned in_overflow = 0;
      bit used_coid[logic [31:0]];
      int unsigned k = 0;
      pbr_tb_mc_index plan = new();

      // Sixteen orders of port 0 share both candidate buckets, so eight of
      // them fill the two buckets and eight the overflow store
      base = $urandom() | 32'h8000_0000;
      pbr_tb_mc_index::same_buckets(0, base, 15, shared);
      shared.push_front(base);
      if (shared.size() < 16) $fatal(1, "%s: only %0d orders share a bucket pair", name, shared.size());
      foreach (shared[s]) begin
        frames.push_back(book_order(0, 0, book_accounts[s % book_accounts.size()],
                                    traders[s % traders.size()], s, shared[s]));
        used_coid[shared[s]] = 1;
      end

      // The rest of the book on every port, skipping any ID that would find
      // both its buckets full
      foreach (shared[s]) void'(plan.place(0, shared[s]));
      while (frames.size() < N_ORDERS) begin
        int unsigned port = frames.size() % N_PORTS;
        logic [31:0] coid = $urandom();
        int place;
        if (coid == 0 || coid[31] || used_coid.exists(coid)) continue;
        place = plan.would_place(port, coid);
        if (place < 0 || place == int'(BOOK_BUCKETS)) continue;
        void'(plan.place(port, coid));
        used_coid[coid] = 1;
        frames.push_back(book_order(port, k % N_SESSIONS, book_accounts[k % book_accounts.size()],
                                    traders[(k / 2) % traders.size()], k, coid));
        k++;
      end
      foreach (frames[f]) begin
        while (env.ports[frames[f].port].queue.size() > 4) env.cycles(1);
        send(frames[f]);
        if (f == 15) env.wait_quiet(24);
      end
      env.wait_quiet(40);
      expect_placed(frames, "full book", N_PORTS == 1);
      foreach (index.bank_of[key]) if (index.bank_of[key] == 2) in_overflow++;
      $display("%s: %0d live orders, %0d of them in the overflow store", name,
               env.model.orders.size(), in_overflow);
      expectations++;
      if (N_PORTS == 1 && in_overflow != 8)
        env.control_error($sformatf("%s: %0d orders placed in the overflow store, expected 8",
                                    name, in_overflow));

      // One more finds the book full
      send_wait(book_order(0, 0, book_accounts[0], traders[0], 1));

      set_enables(5'b00001);
      walk(SOURCE_REGISTER, 0, "full book");
      kill(SOURCE_REGISTER, 0, 0);
      set_enables(0);
      confirm_generated();
      expectations++;
      if (env.model.orders.size() != 0)
        env.control_error($sformatf("%s: %0d orders live after every confirm", name,
                                    env.model.orders.size()));
      check_levels();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_reset: reset in mid-walk, and an order and control accesses in the
  // first cycle after reset
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_reset extends pbr_tb_mc_position_test;
    int unsigned book_size;

    function new(pbr_tb_env env);
      super.new(env, "mc_reset");
      book_size = (BOOK_BUCKETS >= 4096) ? 320 : 120;
      min_expectations = 2 * book_size;
      min_generated = book_size;
    endfunction

    // Own records start again with the block
    function void forget();
      tap.clear();
      live.delete();
      placed.delete();
      kept_firm.delete();
      firm_of_account.delete();
      next_client_order_id.delete();
      index.clear();
      marked.delete();
      enables = '0;
      global_set = 0;
      session_mask = '0;
      account_killed.delete();
      firm_killed.delete();
      trader_killed.delete();
      pointer_at_zero = 1;
      frames_sent = 0;
      tap.responses_total = 0;
    endfunction

    // Reset with the walk under way and traffic on every port. In the first
    // cycle after reset every port offers an order, CANCEL_ON_KILL is
    // written and a control op is launched.
    task restart(int unsigned hold, ref pbr_tb_frame first[$], ref pbr_tb_control read);
      env.in_reset = 1;
      env.sys.rst_n <= 1'b0;
      foreach (env.ports[p]) begin
        env.ports[p].abort = 1;
        env.ports[p].flush();
      end
      env.report_driver.abort = 1;
      env.report_driver.flush();
      env.reference_driver.abort = 1;
      env.reference_driver.flush();
      env.cycles(hold);
      env.scoreboard.reset();
      forget();
      env.cycles(2);
      foreach (env.ports[p]) begin
        first.push_back(book_order(p, 0, book_accounts[0], traders[0], p));
        send(first[$]);
      end
      read = new();
      read.kind = CTL_OP_READ_FIRM;
      read.account = 0;
      env.sys.rst_n <= 1'b1;
      env.in_reset = 0;
      if (env.pin_level) env.pin_edge(1'b1);
      env.control_launch(read);
      set_enables(5'b00100);
      env.wait_init();
      env.control_finish(read);
    endtask

    task round(int unsigned number, bit pin_high);
      string what = $sformatf("reset %0d", number);
      pbr_tb_frame targets[$];
      pbr_tb_frame bystanders[$];
      pbr_tb_frame first[$];
      pbr_tb_control read;
      int unsigned expected[longint];
      logic [31:0] status;
      logic [31:0] value;
      longint generated_before;
      longint launched;

      // A walk with orders still arriving on every port
      track_book(book_size, book_accounts[1], traders[1], targets, bystanders, what);
      set_enables(5'b00101);
      note_kill(SOURCE_ACCOUNT, book_accounts[1], 1);
      launched = env.sys.cycle;
      write_kill(SOURCE_ACCOUNT, book_accounts[1], 1);
      if (pin_high) kill(SOURCE_PIN, 0, 1);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      while (env.sys.cycle < launched + 7 + longint'(BOOK_BUCKETS) / 3) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 2)
            send(book_order(p, p % N_SESSIONS, book_accounts[3], traders[3], p));
        env.cycles(1);
      end
      expectations++;
      if (tap.generated_total == 0)
        env.control_error($sformatf("%s: no generated cancel before the reset", name));
      restart(3 + number, first, read);
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
      generated_before = tap.generated_total;

      // Nothing of the walk survives
      env.cycles(2 * (BOOK_BUCKETS + 1));
      read_status(status);
      env.read(REG_CANCEL_ON_KILL, value);
      expectations += 3;
      if (tap.generated_total != generated_before)
        env.control_error($sformatf("%s: %s: %0d generated cancels after the reset", name, what,
                                    tap.generated_total - generated_before));
      if (status[3] !== 1'b0 || status[4] !== 1'b0)
        env.control_error($sformatf("%s: %s: STATUS %08h after the reset", name, what, status));
      if (value !== 32'h4)
        env.control_error($sformatf("%s: %s: CANCEL_ON_KILL reads %08h, written 4 in the first cycle after reset",
                                    name, what, value));
      env.expect_read(REG_GEN_CANCELS, 32'h0, "GEN_CANCELS after reset");

      // The order of the first cycle met an empty symbol table
      foreach (first[k]) begin
        expectations++;
        if (!responded(first[k]) || tap.fail_of[first[k].seq][CHK_UNKNOWN_SYMBOL] !== 1'b1)
          env.control_error($sformatf("%s: %s: order of the first cycle after reset: response %0d bitmap %08h",
                                      name, what, responded(first[k]),
                                      responded(first[k]) ? tap.fail_of[first[k].seq] : 'x));
      end
      expectations++;
      if (!read.ok || {read.results[1][31:0], read.results[0]} !== '0)
        env.control_error($sformatf("%s: %s: firm read of the first cycle: ok %0d value %0d",
                                    name, what, read.ok, {read.results[1][31:0], read.results[0]}));

      // The block works again, from position 0
      if (pin_set) kill(SOURCE_PIN, 0, 0);
      configure();
      levels_setup();
      send_wait(book_order(0, 0, book_accounts[0], traders[0], 0));
      env.control_compare(read);
      targets.delete();
      bystanders.delete();
      track_book(book_size, book_accounts[2], traders[2], targets, bystanders, {what, ", after"});
      set_enables(5'b00100);
      walk(SOURCE_ACCOUNT, book_accounts[2], {what, ", first walk after it"});
      kill(SOURCE_ACCOUNT, book_accounts[2], 0);
      set_enables(0);
      confirm_generated();
      clear_book();
      check_levels();
    endtask

    task scenario();
      round(0, 0);
      round(1, 1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_walk_time: walk time of a full book on one session, with idle ports
  // and under full order load
  // ---------------------------------------------------------------------------
  class pbr_tb_test_mc_walk_time extends pbr_tb_mc_test;
    int unsigned    anchors;
    pbr_tb_frame    anchor_frames[$];
    pbr_tb_frame    book[$];
    bit             loading;

    function new(pbr_tb_env env);
      super.new(env, "mc_walk_time");
      anchors = N_PORTS;
      min_expectations = 2 * N_ORDERS;
      min_generated = 2 * (N_ORDERS - anchors);
      min_decisions = N_ORDERS;
      min_reports = N_ORDERS;
    endfunction

    // Walk time bound of the specification for random placement, from the
    // live orders that the walk visits, the cancels expected per session and
    // the sessions that the loaded ports send to
    function longint bound(int unsigned expected[longint], longint live, int unsigned k,
                           pbr_tb_frame targets[$]);
      longint cancels[N_SESSIONS];
      longint ports[N_SESSIONS];
      bit sends[int unsigned][int unsigned];
      foreach (cancels[session]) begin
        cancels[session] = 0;
        ports[session]   = 0;
      end
      foreach (expected[key]) cancels[placed[longint'(key)].session()]++;
      foreach (targets[t]) sends[targets[t].session()][targets[t].port] = 1;
      foreach (sends[session]) ports[session] = longint'(sends[session].size());
      return walk_time_bound(longint'(k), live, 0, cancels, ports, targets.size() > 0, 1);
    endfunction

    // Every order with a random client order ID, all on session 0 but one
    // anchor per port on the other sessions
    task fill();
      bit used[longint];
      for (int unsigned p = 0; p < anchors; p++) begin
        anchor_frames.push_back(book_order(p, 1 + p % (N_SESSIONS - 1), book_accounts[4],
                                           traders[3], p));
        send(anchor_frames[$]);
      end
      while (book.size() + anchors < N_ORDERS) begin
        int unsigned port = book.size() % N_PORTS;
        logic [31:0] coid = $urandom();
        longint key = pbr_tb_model::order_key(port, coid);
        if (coid == 0 || used.exists(key) || coid < 1000) continue;
        used[key] = 1;
        book.push_back(book_order(port, 0, book_accounts[book.size() % 4],
                                  traders[book.size() % 3], book.size(), coid));
        while (env.ports[port].queue.size() > 4) env.cycles(1);
        send(book[$]);
      end
      env.wait_quiet(64);
      expect_placed(anchor_frames, "anchors");
      expect_placed(book, "full book");
    endtask

    // Walk time from the request cycle to the last beat of the last
    // generated cancel, and the ports' decisions per cycle in that time
    task measure(string what, int unsigned k, pbr_tb_frame targets[$]);
      int unsigned expected[longint];
      longint live;
      longint request;
      longint finish_cycle;
      longint walk_cycles;
      longint limit;
      longint decisions;
      logic [31:0] status;
      mark();
      note_kill(SOURCE_SESSION, 0, 1);
      expect_scope(expected);
      live = longint'(env.model.orders.size());
      write_kill(SOURCE_SESSION, 0, 1);

      // SESSION_KILL takes effect in the cycle before its write response.
      // The walk's end is polled here with no limit, so that a walk past the
      // bound is still measured, and the environment then checks the bound
      // and rule 1.
      request = env.axil.last_resp_cycle - 1;
      do begin
        env.cycles(16);
        read_status(status);
      end while (status[3] !== 1'b0 || status[4] !== 1'b0);
      env.wait_walk_end(0, 1);
      loading = 0;
      finish_cycle = tap.last_generated_end;
      walk_cycles = finish_cycle - request;
      decisions = tap.responses_between(request, finish_cycle);
      limit = bound(expected, live, k, targets);
      env.wait_quiet(64);
      expect_cancels(expected, what);
      $display("%s: %s: %0d generated cancels, walk time %0d cycles, bound %0d, ports' decisions per cycle during the walk %0.3f",
               name, what, expected.size(), walk_cycles, limit,
               real'(decisions) / real'(walk_cycles));
      expectations++;
      if (walk_cycles > limit)
        env.control_error($sformatf("%s: %s: walk time %0d cycles above the bound of %0d", name,
                                    what, walk_cycles, limit));
      kill(SOURCE_SESSION, 0, 0);
    endtask

    // Every port sends cancels of one order of its own back to back. A
    // cancel of a cancel-pending order is approved and leaves on the
    // order's session, so the load never fills the book.
    task load(pbr_tb_frame targets[$]);
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      while (loading) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 2) send(follow_up(targets[p], MSG_CANCEL, 0, 0));
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
    endtask

    // The exchange rejects every generated cancel of the book, so the same
    // book can be walked again
    task reject_all();
      foreach (book[k])
        if (is_pending(book[k])) begin
          while (env.report_driver.reports.size() > 8) env.cycles(1);
          reject_cancel(book[k]);
        end
      env.wait_quiet(64);
    endtask

    task loaded(string what, pbr_tb_frame targets[$]);
      loading = 1;
      fork
        load(targets);
      join_none
      env.cycles(200);
      measure(what, 4, targets);
      wait (!env.ports[0].back_to_back);
      env.wait_quiet(64);
    endtask

    task scenario();
      pbr_tb_frame own[$];
      pbr_tb_frame idle[$];
      fill();
      set_enables(5'b00010);
      measure("full book on one session, idle ports", 1, idle);

      // Every port loaded with messages for the other sessions, then with
      // messages for the walked session itself
      reject_all();
      loaded("full book on one session, every port loaded on the other sessions",
             anchor_frames);
      reject_all();
      for (int unsigned p = 0; p < N_PORTS; p++) own.push_back(book[p]);
      loaded("full book on one session, every port loaded on that session", own);
      set_enables(0);
      clear_book();
      check_levels();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_stall_time: working sessions held for room under the head rule
  // ---------------------------------------------------------------------------
  // The book is packed into the first positions of the pass, so the walk
  // runs into the room hold at once. During the walk port 0 sends short
  // messages and every other port long ones back to back to session 1, so
  // each generated cancel of port 0 waits for the older messages of its port
  // behind the round-robin turns of session 1. No output stream stops, so
  // no session is ever stalled. The second round adds orders of the other
  // ports on session 1, whose generated cancels take turns of their own there.
  class pbr_tb_test_mc_stall_time extends pbr_tb_mc_test;
    int unsigned book_size;
    pbr_tb_frame anchor;
    pbr_tb_frame marker;
    pbr_tb_frame book[$];
    pbr_tb_frame own_load[$];
    bit          loading;
    longint      request;
    bit          waiting_seen;

    // Generated cancels of the book on one session, by first beat
    longint      issue_of[longint];
    longint      seq_of[longint];
    longint      last_of[longint];
    int          position_of[longint];

    function new(pbr_tb_env env);
      super.new(env, "mc_stall_time");
      book_size = 256;
      void'($value$plusargs("ORDERS=%d", book_size));
      min_expectations = 3 * book_size;
      min_generated = 2 * book_size;
    endfunction

    function longint cycle_of_tod(logic [63:0] tod);
      return env.sys.cycle - longint'((env.sys.tod - tod) / 64'(TOD_STEP));
    endfunction

    // Port 0 keeps one order on session 1, whose cancels are its load. The
    // book takes only IDs that land in the first positions of the pass, and
    // each order is decided before the next port sends, so that the index
    // fills in the order planned. With other ports' orders, every group of
    // 32 positions holds 15 orders of the other ports on session 1 ahead of
    // 16 orders of port 0 on session 0. One more order of port 0 sits near
    // the end of the pass, so that a later pass can only follow its cancel.
    task fill(int unsigned account, bit others);
      pbr_tb_mc_index plan = new();
      pbr_tb_frame anchors[$];
      int unsigned total = others ? book_size + book_size / 16 * 15 : book_size;
      bit used[longint];
      book.delete();
      anchor = book_order(0, 1, book_accounts[4], traders[3], 0);
      anchors.push_back(anchor);
      send_wait(anchor);
      expect_placed(anchors, "anchor", 1);
      void'(plan.place(0, anchor.client_order_id()));

      while (book.size() < total) begin
        int unsigned group = book.size() / 31;
        int unsigned slot = book.size() % 31;
        int unsigned port = (others && slot < 15) ? 1 + (group * 15 + slot) % (N_PORTS - 1) : 0;
        int unsigned session = (port == 0) ? 0 : 1;
        int unsigned low = others ? 32 * group + ((port == 0) ? 16 : 0) : 0;
        int unsigned high = others ? low + 16 : book_size;
        int position;
        logic [31:0] coid;
        longint key;
        do begin
          coid = $urandom() | 32'h8000_0000;
          key = pbr_tb_model::order_key(port, coid);
          position = plan.would_place(port, coid);
        end while (used.exists(key) || position < int'(low) || position >= int'(high));
        void'(plan.place(port, coid));
        used[key] = 1;
        if (book.size() > 0 && book[$].port != port)
          for (int unsigned waited = 0; !responded(book[$]) && waited < 2000; waited++)
            env.cycles(1);
        book.push_back(book_order(port, session, account, traders[book.size() % 3], book.size(),
                                  coid));
        while (env.ports[port].queue.size() > 4) env.cycles(1);
        send(book[$]);
      end

      // Marker near the end of the pass
      begin
        logic [31:0] coid;
        int position;
        do begin
          coid = $urandom() | 32'h8000_0000;
          position = plan.would_place(0, coid);
        end while (used.exists(pbr_tb_model::order_key(0, coid)) ||
                   position < int'(BOOK_BUCKETS) - 64 || position >= int'(BOOK_BUCKETS));
        void'(plan.place(0, coid));
        for (int unsigned waited = 0; !responded(book[$]) && waited < 2000; waited++)
          env.cycles(1);
        marker = book_order(0, 0, account, traders[0], book.size(), coid);
        book.push_back(marker);
        send(marker);
      end
      env.wait_quiet(64);
      expect_placed(book, "packed book", 1);
    endtask

    // Port 0 sends cancels of its order on session 1 (four beats), and
    // every other port new orders of other accounts for session 1 (eight
    // beats)
    task load(int unsigned killed_account);
      int unsigned k = 0;
      foreach (env.ports[p]) env.ports[p].back_to_back = 1;
      while (loading) begin
        foreach (env.ports[p])
          if (env.ports[p].queue.size() < 2) begin
            if (p == 0) begin
              own_load.push_back(follow_up(anchor, MSG_CANCEL, 0, 0));
              send(own_load[$]);
            end else begin
              int unsigned account = book_accounts[1 + p % 4];
              if (account == killed_account) account = book_accounts[4];
              send(book_order(p, 1, account, traders[p % 3], k));
              k++;
            end
          end
        env.cycles(1);
      end
      foreach (env.ports[p]) env.ports[p].back_to_back = 0;
    endtask

    // Cancels seen of the packed orders, the marker left out
    function int unsigned book_cancels_seen();
      int unsigned count = 0;
      foreach (book[b])
        if (book[b] != marker && tap.generated_count(key_of_frame(book[b])) > 0) count++;
      return count;
    endfunction

    // The load stops once every packed order has had its cancel, or once no
    // new cancel has come for three stall times, so the rest of the pass
    // runs without it
    task wait_walk(output longint load_stop);
      logic [31:0] status;
      longint limit;
      longint last_seen_cycle = env.sys.cycle;
      int unsigned seen = 0;
      load_stop = -1;
      do begin
        env.cycles(16);
        read_status(status);
        if (status[STATUS_PASS_WAITING] === 1'b1) waiting_seen = 1;
        if (loading) begin
          int unsigned now_seen = book_cancels_seen();
          if (now_seen != seen) last_seen_cycle = env.sys.cycle;
          seen = now_seen;
          if (seen == book.size() - 1 || waiting_seen ||
              env.sys.cycle - last_seen_cycle > 3 * WALK_STALL_CYCLES) begin
            loading = 0;
            load_stop = env.sys.cycle;
          end
        end
        limit = 4 * env.scoreboard.walks.walk_bound(1);
        if (env.sys.cycle - request > limit) begin
          env.control_error($sformatf("%s: walk still active %0d cycles after its request, STATUS %08h",
                                      name, env.sys.cycle - request, status));
          break;
        end
      end while (status[STATUS_WALK_ACTIVE] !== 1'b0 || status[STATUS_PASS_WAITING] !== 1'b0);
      if (loading) begin
        loading = 0;
        load_stop = env.sys.cycle;
      end
    endtask

    // Issue cycle, sequence number, last beat and pass position of each
    // generated cancel of the book on one session
    function void collect(int unsigned session);
      issue_of.delete();
      seq_of.delete();
      last_of.delete();
      position_of.delete();
      foreach (book[b]) begin
        longint key = key_of_frame(book[b]);
        pbr_tb_mc_message message;
        logic [511:0] record;
        if (book[b].session() != session) continue;
        if (tap.generated_count(key) == 0 || tap.record_count(key) == 0) continue;
        message = tap.generated_of[key][0];
        record = tap.records_of[key][0];
        issue_of[message.first_cycle] = cycle_of_tod(record[64+:64]);
        seq_of[message.first_cycle] = longint'(record[63:32]);
        last_of[message.first_cycle] = message.last_cycle;
        position_of[message.first_cycle] = index.position_of.exists(key) ?
            index.position_of[key] : -1;
      end
    endfunction

    // Every cancel of the first pass comes in pass order from position 0,
    // so a cancel that was skipped for room and sent by a later pass shows
    // as a step back in position, at the latest from the marker
    function int unsigned position_steps_back(string what);
      int previous = -1;
      int unsigned steps = 0;
      foreach (position_of[first]) begin
        if (position_of[first] < 0)
          env.control_error($sformatf("%s: %s: generated cancel at cycle %0d of an order with no tracked position",
                                      name, what, first));
        else if (position_of[first] < previous) begin
          steps++;
          env.control_error($sformatf("%s: %s: generated cancel at cycle %0d is at position %0d, after one at position %0d",
                                      name, what, first, position_of[first], previous));
        end
        if (position_of[first] > previous) previous = position_of[first];
      end
      return steps;
    endfunction

    // Longest run of cycles in which the session had a generator FIFO's
    // worth of cancels between issue and the cycle after their last beat,
    // which is when the specification counts it out of room
    function longint longest_out_of_room();
      int delta[longint];
      int count = 0;
      longint start = -1;
      longint longest = 0;
      foreach (issue_of[first]) begin
        longint freed = last_of[first] + 1;
        delta[issue_of[first]] = delta.exists(issue_of[first]) ? delta[issue_of[first]] + 1 : 1;
        delta[freed] = delta.exists(freed) ? delta[freed] - 1 : -1;
      end
      foreach (delta[cycle]) begin
        bit was_out = count >= int'(ROOM_TURN_CANCELS);
        count += delta[cycle];
        if (!was_out && count >= int'(ROOM_TURN_CANCELS)) start = cycle;
        if (was_out && count < int'(ROOM_TURN_CANCELS) && cycle - start > longest)
          longest = cycle - start;
      end
      return longest;
    endfunction

    // Longest wait of a cancel at the head of its FIFO, from the later of
    // its offer and the last beat of the cancel ahead of it
    function longint longest_head_wait();
      longint previous_last = -1;
      longint longest = 0;
      foreach (issue_of[first]) begin
        longint ready = issue_of[first] + HEAD_OFFER_CYCLES;
        if (previous_last + 1 > ready) ready = previous_last + 1;
        if (first - ready > longest) longest = first - ready;
        previous_last = last_of[first];
      end
      return longest;
    endfunction

    // Most older messages of port 0 not yet started on session 1 when a
    // cancel was offered, and the longest time from a cancel's issue until
    // the last of them started
    function void older_messages(output int unsigned most, output longint longest);
      pbr_tb_mc_message copies[$];
      longint key = key_of_frame(anchor);
      most = 0;
      longest = 0;
      expectations++;
      if (!tap.copies_of.exists(key) || tap.copies_of[key].size() != own_load.size() + 1) begin
        env.control_error($sformatf("%s: %0d copies of the order and load of port 0, %0d messages sent",
                                    name, tap.copies_of.exists(key) ? tap.copies_of[key].size() : 0,
                                    own_load.size() + 1));
        return;
      end
      copies = tap.copies_of[key];
      foreach (issue_of[first]) begin
        int unsigned older = 0;
        longint offered = issue_of[first] + HEAD_OFFER_CYCLES;
        foreach (own_load[m])
          if (own_load[m].seq >= 0 && own_load[m].seq < seq_of[first] &&
              copies[m+1].first_cycle > offered) begin
            older++;
            if (copies[m+1].first_cycle - issue_of[first] > longest)
              longest = copies[m+1].first_cycle - issue_of[first];
          end
        if (older > most) most = older;
      end
    endfunction

    // Figures and checks of one session's generated cancels
    function void judge_session(string what, int unsigned session, int unsigned count);
      string where = $sformatf("%s, session %0d", what, session);
      longint out_of_room;
      longint head_wait;
      int unsigned steps;
      collect(session);
      steps = position_steps_back(where);
      out_of_room = longest_out_of_room();
      head_wait = longest_head_wait();
      $display("%s: %s: %0d generated cancels, longest out of room %0d cycles against a stall time of %0d, longest head wait %0d cycles, %0d out of pass order",
               name, where, issue_of.size(), out_of_room, WALK_STALL_CYCLES, head_wait, steps);
      if (session == 0) begin
        int unsigned older_most;
        longint older_wait;
        older_messages(older_most, older_wait);
        $display("%s: %s: at most %0d older messages of port 0 behind a cancel, the last started up to %0d cycles after its issue",
                 name, where, older_most, older_wait);
      end
      expectations += 3;
      if (issue_of.size() != count)
        env.control_error($sformatf("%s: %s: %0d generated cancels of the book with their records, expected %0d",
                                    name, where, issue_of.size(), count));
      if (out_of_room >= WALK_STALL_CYCLES)
        env.control_error($sformatf("%s: %s: out of room for %0d cycles with every stream ready, stall time %0d",
                                    name, where, out_of_room, WALK_STALL_CYCLES));
      if (session == 0 && out_of_room == 0)
        env.control_error($sformatf("%s: %s: never out of room, so the hold was not reached", name,
                                    where));
    endfunction

    task round(string what, source_e source, int unsigned account, bit others);
      int unsigned expected[longint];
      longint load_stop;
      longint walk_cycles;
      longint bound;
      int unsigned target = (source == SOURCE_SESSION) ? 0 : account;

      fill(account, others);
      own_load.delete();
      waiting_seen = 0;
      set_enables(5'b1 << kind_of(source));
      loading = 1;
      fork
        load(account);
      join_none
      env.cycles(400);

      mark();
      note_kill(source, target, 1);
      expect_scope(expected);
      write_kill(source, target, 1);
      request = (source == SOURCE_SESSION) ? env.axil.last_resp_cycle - 1 : request_cycle;
      wait_walk(load_stop);
      wait (!env.ports[0].back_to_back);
      env.wait_walk_end(0, 1);
      if (env.scoreboard.walks.saw_waiting) waiting_seen = 1;
      bound = env.scoreboard.walks.walk_bound(1);
      walk_cycles = tap.last_generated_end - request;
      env.wait_quiet(64);
      expect_cancels(expected, what);

      $display("%s: %s: load stopped %0d cycles after the request, walk time %0d cycles, walk end %0d cycles, bound %0d, pass waiting %s",
               name, what, load_stop - request, walk_cycles, env.scoreboard.walks.walk_cycles,
               bound, waiting_seen ? "seen set" : "never seen");
      expectations += 2;
      if (expected.size() != book.size())
        env.control_error($sformatf("%s: %s: %0d orders in the killed scope, expected the %0d of the book",
                                    name, what, expected.size(), book.size()));
      if (waiting_seen)
        env.control_error($sformatf("%s: %s: STATUS pass waiting was set during the walk", name,
                                    what));
      judge_session(what, 0, book_size + 1);
      if (others) judge_session(what, 1, book.size() - book_size - 1);

      kill(source, target, 0);
      set_enables(0);
      clear_book();
      check_levels();
    endtask

    task scenario();
      round("session kill, cancels on session 0", SOURCE_SESSION, book_accounts[0], 0);
      if (N_PORTS > 1)
        round("account kill, cancels on sessions 0 and 1", SOURCE_ACCOUNT, book_accounts[0], 1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // mc_random: random traffic with kills, enables and mass cancels
  // ---------------------------------------------------------------------------
  // The traffic of random_hier, with the enables, the global kill and the
  // pin written among its writes. The exchange answers most generated
  // cancels with a confirm and some with a reject, after a random delay. The
  // scoreboard checks both rules of every walk against the model. Level
  // reads are made only right after a walk's end, when no walker op can
  // fall among the reads' sequence numbers.
  class pbr_tb_test_mc_random extends pbr_tb_test_random_hier;
    pbr_tb_mc_tap tap;
    longint       confirms;
    longint       rejects;
    longint       enable_writes;
    longint       pin_pulses;
    longint       walk_waits;
    bit           walk_turn_owed;

    function new(pbr_tb_env env);
      super.new(env);
      name = "mc_random";
      orders = 4000;
      write_gap = 240;
      void'($value$plusargs("ORDERS=%d", orders));
      tap = new(env);
      walk_turn_owed = AUDIT_EN && BOOK_BUCKETS <= 1024;
    endfunction

    // The hierarchy writes of random_hier but its level reads
    task hierarchy_write_no_read();
      int unsigned account = $urandom_range(accounts_used - 1);
      int unsigned firm = random_firm();
      int unsigned trader = random_trader();
      case ($urandom_range(7))
        0, 1: begin
          env.move_account(account, firm);
          moves++;
        end
        2: env.set_firm_risk(firm, firm_limit(firm));
        3: env.set_trader_risk(trader, trader_limit(trader));
        4:
        account_risk(account, account_limit(account), 64'($urandom_range(1500, 300)),
                     64'($urandom_range(1500, 300)));
        default: table_write();
      endcase
    endtask

    // Where the writes wait for walks, the first turn kills globally and
    // waits for that walk while the ports keep sending. The random waits
    // alone can find no walk running, or not come up at all in a short run.
    task walk_turn();
      if (!env.model.latest(TABLE_CANCEL_ON_KILL, 0) [CANCEL_ENABLE_GLOBAL])
        env.set_cancel_on_kill(5'h1F);
      env.set_global_kill(1);
      env.cycles($urandom_range(60, 4));
      env.set_global_kill(0);
      if (!env.scoreboard.walks.any_open())
        env.control_error("mc_random: the global kill of the walk turn requested no walk");
      env.wait_walk_end();
      walk_waits++;
      level_read();
    endtask

    virtual task random_write();
      if (walk_turn_owed) begin
        walk_turn_owed = 0;
        walk_turn();
        return;
      end
      case ($urandom_range(9))
        0, 1: begin
          env.set_cancel_on_kill(($urandom_range(4) == 0) ? 5'h00 : 5'($urandom_range(31, 1)));
          enable_writes++;
        end
        2: begin
          env.set_global_kill(1);
          env.cycles($urandom_range(200, 20));
          env.set_global_kill(0);
        end
        3: begin
          env.set_kill_pin(1);
          env.cycles($urandom_range(60, 4));
          env.set_kill_pin(0);
          pin_pulses++;
        end
        // A walk under load lasts four times its pass, so the writes wait
        // for one only where the pass is short
        4:
        if (AUDIT_EN && BOOK_BUCKETS <= 1024 && $urandom_range(7) == 0) begin
          env.wait_walk_end();
          walk_waits++;
          level_read();
        end
        default: begin
          level_kills();
          repeat ($urandom_range(writes_per_turn, 1)) hierarchy_write_no_read();
        end
      endcase
    endtask

    // With the traffic over, the credit limit of one level at a time is set
    // below the cost of every order sent in the turn, so that CREDIT fails
    // there at every build. No kill is set, because a kill would start a
    // walk. The accounts are many at the larger builds, and the random
    // limits alone can leave an account's credit never reached.
    task credit_turn(int unsigned level);
      int unsigned account = $urandom_range(accounts_used - 1);
      int unsigned trader = random_trader();
      logic [511:0] risk = env.model.latest(TABLE_ACCOUNT_RISK, account);
      int unsigned firm = 32'(risk[32*ACCOUNT_FIRM_WORD+:16]);
      wide_t limit = wide_t'($urandom_range(100)) * REFERENCE_PRICE;
      int unsigned table_id;
      int unsigned index;
      logic [511:0] saved;
      logic [511:0] squeezed;
      pbr_tb_frame frames[$];
      longint unsigned credit_before = env.scoreboard.credit_levels_failed[level];

      // Squeeze
      case (level)
        HIER_ACCOUNT: begin
          table_id = TABLE_ACCOUNT_RISK;
          index = account;
        end
        HIER_FIRM: begin
          table_id = TABLE_FIRM_RISK;
          index = firm;
        end
        default: begin
          table_id = TABLE_TRADER_RISK;
          index = trader;
        end
      endcase
      saved = env.model.latest(table_id, index);
      squeezed = saved;
      squeezed[0+:96] = limit[95:0];
      env.commit_entry(table_id, index, squeezed);
      env.cycles(SETTLE_CYCLES);

      // Costly orders
      repeat ($urandom_range(4, 1)) begin
        frames.push_back(costly_order(account, trader, limit));
        send(frames[$]);
        env.cycles($urandom_range(12));
      end
      wait_decided(frames);
      env.commit_entry(table_id, index, saved);
      if (env.scoreboard.credit_levels_failed[level] - credit_before < 64'(frames.size()))
        env.control_error($sformatf(
            "mc_random: %0d orders of the credit turn at the %s, credit failed %0d times",
            frames.size(), level_names[level],
            env.scoreboard.credit_levels_failed[level] - credit_before));
    endtask

    // The exchange's answer to each generated cancel
    task respond();
      forever begin
        pbr_tb_mc_message message;
        while (tap.fresh.size() == 0) env.cycles(1);
        message = tap.fresh.pop_front();
        fork
          begin
            automatic int unsigned port = message.tid;
            automatic logic [31:0] coid = message.client_order_id();
            automatic int unsigned choice = $urandom_range(9);
            env.cycles($urandom_range(200, 2));
            if (choice < 6) begin
              env.send_report(REPORT_CANCEL_CONFIRM, port, coid);
              confirms++;
            end else if (choice < 8) begin
              env.send_report(REPORT_REJECT_CANCEL, port, coid);
              rejects++;
            end
          end
        join_none
      end
    endtask

    task body();
      int unsigned sent = 0;
      for (int t = 0; t < traders.size(); t++)
        env.set_trader_risk(traders[t], trader_limit(traders[t]));
      for (int f = 0; f < firms_used; f++) env.set_firm_risk(f, firm_limit(f));
      for (int a = 0; a < accounts_used; a++) env.move_account(a, a % firms_used);
      for (int s = symbols_used; s < random_symbols; s++) begin
        env.insert_symbol(key_of(s), s);
        env.send_reference(s, REFERENCE_BPS, REFERENCE_PRICE);
        env.send_quote(s, 0, 0);
      end
      for (int a = 0; a < accounts_used; a++) begin
        account_risk(a, 20_000 * REFERENCE_PRICE, 1500, 1500);
        if (a % 3 == 0) env.set_throttle(0, a, 200, 4000, 7'(notional_shift), 3000, 1, 1);
      end
      for (int s = 0; s < session_throttles && s < N_SESSIONS; s++)
        env.set_throttle(1, s, 100, 2000, 23, 3000, 1, 1);
      env.set_cancel_on_kill(5'h1F);
      env.wait_quiet(40);
      tap.start();
      fork
        respond();
      join_none
      set_sinks();
      fork
        begin
          writing = 1;
          forever begin
            env.cycles($urandom_range(write_gap, write_gap / 3));
            if (sent >= orders) break;
            random_write();
          end
          writing = 0;
        end
      join_none
      while (sent < orders) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (env.ports[p].queue.size() < 2 && sent < orders) begin
            send(random_frame(p));
            sent++;
          end
        end
        if ($urandom_range(3) == 0) random_report();
        if ($urandom_range(999) == 0) set_sinks();
        env.cycles(1);
      end
      wait (!writing);

      // Every walk ends before the state is read back. A global kill with
      // its enable then cancels every order still live, which at the larger
      // builds is where most generated cancels come from, because their walks
      // outlast the kills written under traffic.
      env.wait_walk_end();
      env.wait_quiet(300);
      begin
        int unsigned levels[$] = '{HIER_ACCOUNT, HIER_FIRM, HIER_TRADER};
        levels.shuffle();
        foreach (levels[l]) credit_turn(levels[l]);
      end
      env.wait_quiet(300);
      env.set_cancel_on_kill(5'h01);
      env.set_global_kill(1);
      env.wait_walk_end();
      env.set_global_kill(0);
      env.set_cancel_on_kill(5'h00);
      env.wait_quiet(300);
      foreach (env.response_monitors[p]) env.response_monitors[p].sink.mode = READY_ALWAYS;
      foreach (env.session_monitors[s]) env.session_monitors[s].sink.mode = READY_ALWAYS;
      env.audit_monitor.sink.mode = READY_ALWAYS;
      env.wait_walk_end();
      env.wait_quiet(64);
      if (AUDIT_EN) repeat (2) level_read();
      for (int a = 0; a < accounts_used; a++) begin
        env.check_account(a);
        for (int s = 0; s < random_symbols; s++) env.check_pair(a, key_of(s));
      end
      check_reach();
      send_wait(order(0, 0, 0, 0, SIDE_BUY, 10, 2 * REFERENCE_PRICE));
      foreach (reads[k]) env.control_compare(reads[k]);
      foreach (traders[t]) env.check_trader(traders[t]);
      for (int f = 0; f < N_FIRMS; f++) env.check_firm(f);
      hierarchy_reach();
      $display("mc_random: %0d generated cancels, %0d confirmed, %0d rejected, %0d enable writes, %0d pin pulses, %0d waits for a walk's end under traffic",
               tap.generated_total, confirms, rejects, enable_writes, pin_pulses, walk_waits);
      $display("mc_random: %0d walk requests, %0d generated cancels matched, %0d sequence gaps, %0d orders owed by rule 1",
               env.scoreboard.walks.walk_requests, env.scoreboard.walks.generated_checked,
               env.scoreboard.walks.sequence_gaps, env.scoreboard.walks.rule_one_checked);
      if (env.scoreboard.walks.walk_requests < 4)
        env.control_error($sformatf("mc_random: only %0d walk requests",
                                    env.scoreboard.walks.walk_requests));
      if (tap.generated_total == 0) env.control_error("mc_random: no generated cancel");
      if (confirms == 0 || rejects == 0)
        env.control_error("mc_random: generated cancels never both confirmed and rejected");
      if (AUDIT_EN && BOOK_BUCKETS <= 1024 && walk_waits == 0)
        env.control_error("mc_random: no walk was waited for under traffic");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Selection of the mass-cancel tests by name
  // ---------------------------------------------------------------------------
  function automatic pbr_tb_test mc_test(string name, pbr_tb_env env);
    pbr_tb_test_mc_kill_kinds       test_kill_kinds;
    pbr_tb_test_mc_disabled         test_disabled;
    pbr_tb_test_mc_midwalk          test_midwalk;
    pbr_tb_test_mc_reject_cancel    test_reject_cancel;
    pbr_tb_test_mc_held_key         test_held_key;
    pbr_tb_test_mc_race             test_race;
    pbr_tb_test_mc_head_hold        test_head_hold;
    pbr_tb_test_mc_stalled_session  test_stalled_session;
    pbr_tb_test_mc_full_book_min    test_full_book_min;
    pbr_tb_test_mc_reset            test_reset;
    pbr_tb_test_mc_walk_time        test_walk_time;
    pbr_tb_test_mc_stall_time       test_stall_time;
    pbr_tb_test_mc_random           test_random;
    case (name)
      "mc_kill_kinds": begin
        test_kill_kinds = new(env);
        return test_kill_kinds;
      end
      "mc_disabled": begin
        test_disabled = new(env);
        return test_disabled;
      end
      "mc_midwalk": begin
        test_midwalk = new(env);
        return test_midwalk;
      end
      "mc_reject_cancel": begin
        test_reject_cancel = new(env);
        return test_reject_cancel;
      end
      "mc_held_key": begin
        test_held_key = new(env);
        return test_held_key;
      end
      "mc_race": begin
        test_race = new(env);
        return test_race;
      end
      "mc_head_hold": begin
        test_head_hold = new(env);
        return test_head_hold;
      end
      "mc_stalled_session": begin
        test_stalled_session = new(env);
        return test_stalled_session;
      end
      "mc_full_book_min": begin
        test_full_book_min = new(env);
        return test_full_book_min;
      end
      "mc_reset": begin
        test_reset = new(env);
        return test_reset;
      end
      "mc_walk_time": begin
        test_walk_time = new(env);
        return test_walk_time;
      end
      "mc_stall_time": begin
        test_stall_time = new(env);
        return test_stall_time;
      end
      "mc_random": begin
        test_random = new(env);
        return test_random;
      end
      default: return null;
    endcase
  endfunction
