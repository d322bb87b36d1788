// =============================================================================
// pbr_control_events.sv : kill state, audit record slots and grant
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_control_events
  import pbr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [TIME_W-1:0]     tod,
    input  logic [SEQ_W-1:0]      next_seq,
    input  logic                  cfg_busy,

    // Kill pin, asynchronous
    input  logic                  kill_in,

    // Kill state to the static checks
    output logic                  kill_global,
    output logic [N_SESSIONS-1:0] kill_session,

    // Generated cancels on kill
    output kill_kind_map_t        cancel_enable,
    output logic                  walk_request,

    // Register writes, sequencer status and symbol records
    pbr_control_write_if.unit     write,
    pbr_control_event_if.events   events,
    pbr_chan_if.dst               symbol_record,

    // Audit events
    pbr_chan_if.src               evt
);
// verilog_format: on

  // Kill scopes in the audit record
  localparam logic [31:0] SCOPE_GLOBAL = 32'd0;
  localparam logic [31:0] SCOPE_SESSION = 32'd1;
  localparam logic [31:0] SCOPE_ACCOUNT = 32'd2;
  localparam logic [31:0] SCOPE_PIN = 32'd3;
  localparam logic [31:0] SCOPE_FIRM = 32'd4;
  localparam logic [31:0] SCOPE_TRADER = 32'd5;

  // next_seq of this cycle and of the three before. Class commits take
  // effect in the last cycle of cfg_busy and are stamped one cycle later.
  localparam int unsigned SEQ_HISTORY = 4;

  // Edges counted in one pin record, saturating
  localparam int unsigned PIN_COUNT_W = 32;

  typedef logic [$clog2(SEQ_HISTORY)-1:0] history_index_t;
  typedef logic [PIN_COUNT_W-1:0] pin_count_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic history_index_t sample_index(input cfg_table_e table_id);
    int unsigned sample;
    case (table_id)
      CFG_ACCOUNT_ORDER:                          sample = SAMPLE_ACCOUNT_ORDER;
      CFG_ACCOUNT_RISK:                           sample = SAMPLE_ACCOUNT_RISK;
      CFG_ACCOUNT_THROTTLE, CFG_SESSION_THROTTLE: sample = SAMPLE_THROTTLE;
      CFG_SYMBOL_ATTR:                            sample = SAMPLE_SYMBOL_ATTR;
      CFG_TICK_CLASS, CFG_LOT_CLASS:              sample = SAMPLE_CLASS;
      CFG_STALE_LIMIT:                            sample = SAMPLE_STALE;
      CFG_REF_INVALIDATE:                         sample = SAMPLE_REFERENCE;
      CFG_TRADER_RISK, CFG_FIRM_RISK:             sample = SAMPLE_LEVEL_RISK;
      CFG_FIRM_KILL, CFG_TRADER_KILL:             sample = SAMPLE_LEVEL_KILL;
      default:                                    sample = SAMPLE_KILL;
    endcase
    return history_index_t'(sample - 2);
  endfunction

  function automatic audit_evt_t audit_record(
      input audit_kind_e kind, input cfg_table_e table_id, input logic [31:0] index,
      input logic [SEQ_W-1:0] seq_first, input logic [TIME_W-1:0] now, input logic [255:0] data);
    audit_evt_t record;
    record.kind      = kind;
    record.table_id  = table_id;
    record.index     = index;
    record.seq_first = seq_first;
    record.now       = now;
    record.data      = data;
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence number history
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] seq_past   [SEQ_HISTORY-1];
  logic [SEQ_W-1:0] seq_history[SEQ_HISTORY];

  always_comb begin
    seq_history[0] = next_seq;
    for (int k = 1; k < SEQ_HISTORY; k++) begin
      seq_history[k] = seq_past[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SEQ_HISTORY - 1; k++) begin
      if (!rst_n) seq_past[k] <= '0;
      else seq_past[k] <= seq_history[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Kill pin
  // ---------------------------------------------------------------------------
  logic kill_pin;
  logic kill_pin_previous;
  logic pin_change;

  pbr_sync #(
      .WIDTH(1)
  ) u_kill_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(kill_in),
      .sync_out(kill_pin)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_pin_previous <= 1'b0;
    end else begin
      kill_pin_previous <= kill_pin;
    end
  end

  assign pin_change = kill_pin ^ kill_pin_previous;

  // ---------------------------------------------------------------------------
  // Kill registers
  // ---------------------------------------------------------------------------
  logic                  kill_reg;
  logic [N_SESSIONS-1:0] session_kill_reg;
  logic                  kill_next;
  logic [N_SESSIONS-1:0] session_kill_next;

  assign kill_next = write.kill_enable ? write.kill_value : kill_reg;
  assign session_kill_next = (session_kill_reg & ~write.session_enable) |
      (write.session_mask & write.session_enable);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_reg         <= 1'b0;
      session_kill_reg <= '0;
    end else if (write.start) begin
      if (write.select_kill) kill_reg <= kill_next;
      if (write.select_session_kill) session_kill_reg <= session_kill_next;
    end
  end

  assign kill_global  = kill_reg | kill_pin;
  assign kill_session = session_kill_reg;

  // ---------------------------------------------------------------------------
  // Cancel on kill
  // ---------------------------------------------------------------------------
  kill_kind_map_t cancel_on_kill;
  kill_kind_map_t kill_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_on_kill <= '0;
    end else if (write.start && write.select_cancel_on_kill) begin
      cancel_on_kill <= (cancel_on_kill & ~write.cancel_mask_enable) |
          (write.cancel_mask & write.cancel_mask_enable);
    end
  end

  assign cancel_enable = cancel_on_kill;

  // Kinds of kill set in this cycle, written again or not
  always_comb begin
    kill_set = '0;
    kill_set[KILL_KIND_GLOBAL] = (write.start && write.select_kill && write.kill_enable &&
                                  write.kill_value) || (kill_pin && !kill_pin_previous);
    kill_set[KILL_KIND_SESSION] = write.start && write.select_session_kill &&
        ((write.session_mask & write.session_enable) != '0);
    kill_set[KILL_KIND_ACCOUNT] = write.commit_valid && write.value &&
        (write.table_id == CFG_ACCOUNT_KILL);
    kill_set[KILL_KIND_FIRM] = write.commit_valid && write.value &&
        (write.table_id == CFG_FIRM_KILL);
    kill_set[KILL_KIND_TRADER] = write.commit_valid && write.value &&
        (write.table_id == CFG_TRADER_KILL);
  end

  // The request is registered, so it follows the kill by one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_request <= 1'b0;
    end else begin
      walk_request <= (kill_set & cancel_on_kill) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record slots
  // ---------------------------------------------------------------------------
  logic                    write_slot_valid;
  audit_evt_t              write_slot;
  logic                    global_slot_valid;
  audit_evt_t              global_slot;
  logic                    session_slot_valid;
  audit_evt_t              session_slot;
  logic                    symbol_slot_valid;
  audit_evt_t              symbol_slot;
  logic                    pin_waiting_valid;
  audit_evt_t              pin_waiting;
  pin_count_t              held_count;
  logic                    held_value;
  logic       [ SEQ_W-1:0] held_seq;
  logic       [TIME_W-1:0] held_now;

  logic                    global_fire;
  logic                    session_fire;
  logic                    write_fire;
  logic                    symbol_fire;
  logic                    pin_fire;
  logic                    global_hold;
  logic                    session_hold;
  logic                    global_write;
  logic                    session_write;
  logic                    class_record;
  logic                    commit_record;

  assign global_hold = global_slot_valid && !global_fire;
  assign session_hold = session_slot_valid && !session_fire;
  assign global_write = write.start && write.select_kill && kill_next != kill_reg;
  assign session_write = write.start && write.select_session_kill &&
      session_kill_next != session_kill_reg;
  assign class_record = write.settle && write.class_wait && !cfg_busy;
  assign commit_record = write.commit_cycle && !write.class_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot_valid   <= 1'b0;
      global_slot_valid  <= 1'b0;
      session_slot_valid <= 1'b0;
      symbol_slot_valid  <= 1'b0;
    end else begin
      if (write_fire) write_slot_valid <= 1'b0;
      if (global_fire) global_slot_valid <= 1'b0;
      if (session_fire) session_slot_valid <= 1'b0;
      if (symbol_fire) symbol_slot_valid <= 1'b0;

      // A kill change whose own slot is still taken goes to the write slot
      if (global_write) begin
        if (global_hold) write_slot_valid <= 1'b1;
        else global_slot_valid <= 1'b1;
      end
      if (session_write) begin
        if (session_hold) write_slot_valid <= 1'b1;
        else session_slot_valid <= 1'b1;
      end
      if (write.commit_cycle) write_slot_valid <= !write.class_commit;
      if (class_record) write_slot_valid <= 1'b1;

      if (symbol_record.valid && symbol_record.ready) symbol_slot_valid <= 1'b1;
    end
  end

  assign symbol_record.ready    = !symbol_slot_valid;

  assign events.kill_bit        = kill_reg;
  assign events.session_kill    = session_kill_reg;
  assign events.kill_pin        = kill_pin;
  assign events.cancel_enable   = cancel_on_kill;
  assign events.global_change   = kill_next != kill_reg;
  assign events.global_hold     = global_hold;
  assign events.session_change  = session_kill_next != session_kill_reg;
  assign events.session_hold    = session_hold;
  assign events.write_slot_busy = write_slot_valid;

  // ---------------------------------------------------------------------------
  // Record contents
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] kill_seq;
  logic [SEQ_W-1:0] commit_seq;
  logic [SEQ_W-1:0] class_seq;
  logic [SEQ_W-1:0] pin_seq;
  logic             kill_commit;
  logic [     31:0] kill_scope;

  assign kill_seq = seq_history[history_index_t'(SAMPLE_KILL-2)];

  always_comb begin
    commit_seq = seq_history[0];
    for (int k = 1; k < SEQ_HISTORY; k++) begin
      if (sample_index(write.table_id) == history_index_t'(k)) commit_seq = seq_history[k];
    end
  end

  assign class_seq = seq_history[history_index_t'(SAMPLE_CLASS-1)];

  // Kills that go out on the table commit bus
  always_comb begin
    kill_commit = 1'b1;
    case (write.table_id)
      CFG_ACCOUNT_KILL: kill_scope = SCOPE_ACCOUNT;
      CFG_FIRM_KILL:    kill_scope = SCOPE_FIRM;
      CFG_TRADER_KILL:  kill_scope = SCOPE_TRADER;
      default: begin
        kill_commit = 1'b0;
        kill_scope  = SCOPE_ACCOUNT;
      end
    endcase
  end

  // The pin reaches kill_global in the cycle of its edge, a cycle ahead of a
  // KILL write, so its stamp is taken one cycle further back
  assign pin_seq = seq_history[history_index_t'(SAMPLE_KILL-1)];

  always_ff @(posedge clk) begin
    if (global_write) begin
      if (global_hold) begin
        write_slot <=
            audit_record(AUD_KILL, CFG_NONE, SCOPE_GLOBAL, kill_seq, tod, 256'(kill_next));
      end else begin
        global_slot <=
            audit_record(AUD_KILL, CFG_NONE, SCOPE_GLOBAL, kill_seq, tod, 256'(kill_next));
      end
    end
    if (session_write) begin
      if (session_hold) begin
        write_slot <=
            audit_record(AUD_KILL, CFG_NONE, SCOPE_SESSION, kill_seq, tod, 256'(session_kill_next));
      end else begin
        session_slot <=
            audit_record(AUD_KILL, CFG_NONE, SCOPE_SESSION, kill_seq, tod, 256'(session_kill_next));
      end
    end

    // A class entry changes in the last cycle of cfg_busy, so its record is
    // stamped in the cycle after that
    if (class_record) begin
      write_slot <= audit_record(AUD_LIMIT_WRITE, write.table_id, write.index, class_seq, tod,
                                 write.shadow[255:0]);
    end

    // An account, firm or trader kill is logged with the word as written
    if (commit_record) begin
      if (kill_commit) begin
        write_slot <= audit_record(AUD_KILL, CFG_NONE, kill_scope, commit_seq, tod,
                                   256'({write.value, write.index[30:0]}));
      end else begin
        write_slot <= audit_record(AUD_LIMIT_WRITE, write.table_id, write.index, commit_seq, tod,
                                   write.shadow[255:0]);
      end
    end

    if (symbol_record.valid && symbol_record.ready) symbol_slot <= symbol_record.data;
  end

  // ---------------------------------------------------------------------------
  // Kill pin records
  // ---------------------------------------------------------------------------
  // One record waits on the channel while further edges are counted into one
  // held record. The held record takes the waiting place at the end of the
  // cycle in which the waiting record is taken, and an edge in that cycle is
  // counted into it, so no edge is lost or counted twice.
  pin_count_t              counted_count;
  logic                    counted_value;
  logic       [ SEQ_W-1:0] counted_seq;
  logic       [TIME_W-1:0] counted_now;
  logic                    pin_place_free;

  always_comb begin
    counted_count = held_count;
    counted_value = held_value;
    counted_seq   = held_seq;
    counted_now   = held_now;
    if (pin_change) begin
      if (held_count == '0) begin
        counted_seq = pin_seq;
        counted_now = tod;
      end
      if (held_count != '1) counted_count = held_count + 1'b1;
      counted_value = kill_pin;
    end
  end

  assign pin_place_free = !pin_waiting_valid || pin_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_waiting_valid <= 1'b0;
      held_count        <= '0;
    end else if (pin_place_free) begin
      pin_waiting_valid <= held_count != '0 || pin_change;
      held_count        <= '0;
    end else begin
      held_count <= counted_count;
    end
  end

  always_ff @(posedge clk) begin
    if (pin_place_free) begin
      pin_waiting <= audit_record(
          AUD_KILL,
          CFG_NONE,
          SCOPE_PIN,
          counted_seq,
          counted_now,
          256'({
            counted_count, 31'd0, counted_value
          })
      );
    end else begin
      held_value <= counted_value;
      held_seq   <= counted_seq;
      held_now   <= counted_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Audit channel
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_PIN,
    SOURCE_GLOBAL,
    SOURCE_SESSION,
    SOURCE_WRITE,
    SOURCE_SYMBOL
  } event_source_e;

  event_source_e grant_q;
  event_source_e grant;
  logic          event_fire;

  // Hold the grant while a record waits so that its data stays stable
  always_comb begin
    if (grant_q != SOURCE_NONE) grant = grant_q;
    else if (pin_waiting_valid) grant = SOURCE_PIN;
    else if (global_slot_valid) grant = SOURCE_GLOBAL;
    else if (session_slot_valid) grant = SOURCE_SESSION;
    else if (write_slot_valid) grant = SOURCE_WRITE;
    else if (symbol_slot_valid) grant = SOURCE_SYMBOL;
    else grant = SOURCE_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= SOURCE_NONE;
    end else if (event_fire) begin
      grant_q <= SOURCE_NONE;
    end else begin
      grant_q <= grant;
    end
  end

  assign evt.valid  = grant != SOURCE_NONE;
  assign event_fire = evt.valid & evt.ready;

  always_comb begin
    case (grant)
      SOURCE_PIN:     evt.data = pin_waiting;
      SOURCE_GLOBAL:  evt.data = global_slot;
      SOURCE_SESSION: evt.data = session_slot;
      SOURCE_WRITE:   evt.data = write_slot;
      SOURCE_SYMBOL:  evt.data = symbol_slot;
      default:        evt.data = '0;
    endcase
  end

  assign pin_fire     = event_fire && grant == SOURCE_PIN;
  assign global_fire  = event_fire && grant == SOURCE_GLOBAL;
  assign session_fire = event_fire && grant == SOURCE_SESSION;
  assign write_fire   = event_fire && grant == SOURCE_WRITE;
  assign symbol_fire  = event_fire && grant == SOURCE_SYMBOL;

endmodule
