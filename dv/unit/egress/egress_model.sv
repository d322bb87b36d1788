// =============================================================================
// egress_model.sv : egress frames, reference model and scoreboard
// =============================================================================

class egress_frame;
  int unsigned        serial;
  int unsigned        port;
  int unsigned        session;
  bit                 session_ok;
  bit                 approve;
  op_kind_e           kind;
  logic        [63:0] beats         [$];
  longint             done_cycle;
  longint             verdict_cycle;
  int unsigned        verdict_seq;
  int unsigned        verdict_delay;
  bit                 started;
  bit                 finished;
  longint             first_cycle;
  longint             last_cycle;
endclass

// Builds frames with a unique serial number in every beat
class egress_generator;
  int unsigned serial;
  int unsigned approve_percent;
  int unsigned bad_session_percent;

  function new();
    serial              = 1;
    approve_percent     = 70;
    bad_session_percent = 10;
  endfunction

  function egress_frame next(int unsigned port);
    egress_frame frame;
    int unsigned length;
    logic [7:0] session_byte;
    frame        = new();
    frame.serial = serial++;
    frame.port   = port;
    length       = $urandom_range(BEATS_LONG, 1);

    if ($urandom_range(99) < bad_session_percent) begin
      session_byte = 8'($urandom_range(255, N_SESSIONS));
    end else begin
      session_byte = 8'($urandom_range(N_SESSIONS - 1, 0));
    end
    frame.session    = 32'(session_byte);
    frame.session_ok = (session_byte < 8'(N_SESSIONS));

    unique case ($urandom_range(
        3
    ))
      0:       frame.kind = OP_NEW;
      1:       frame.kind = OP_CANCEL;
      2:       frame.kind = OP_REPLACE;
      default: frame.kind = OP_MALFORMED;
    endcase
    frame.approve = frame.session_ok && frame.kind != OP_MALFORMED &&
        ($urandom_range(99) < approve_percent);

    for (int b = 0; b < length; b++) begin
      logic [63:0] beat;
      beat = {frame.serial, 24'($urandom), 8'(b)};
      if (b == 0) begin
        beat[7:0]   = 8'($urandom);
        beat[15:8]  = session_byte;
        beat[31:16] = 16'($urandom);
        // Flag bit 7 marks the cancels that the gate generates
        beat[31]    = 1'b0;
      end
      frame.beats.push_back(beat);
    end
    return frame;
  endfunction

  // Frame of a given session, length and verdict
  function egress_frame directed(int unsigned port, int unsigned session, int unsigned length,
                                 bit approve);
    egress_frame frame;
    frame = null;
    while (frame == null || frame.beats.size() != length) frame = next(port);
    frame.session        = session;
    frame.session_ok     = 1'b1;
    frame.kind           = OP_NEW;
    frame.approve        = approve;
    frame.beats[0][15:8] = 8'(session);
    return frame;
  endfunction
endclass

// Generated cancel, written from its verdict
class egress_cancel;
  int unsigned        seq;
  int unsigned        port;
  int unsigned        session;
  side_e              side;
  logic        [15:0] account;
  logic        [15:0] trader;
  logic        [63:0] sym_key;
  logic        [31:0] coid;
  longint             verdict_cycle;

  function new(int unsigned port, int unsigned session);
    this.port    = port;
    this.session = session;
    side         = side_e'($urandom_range(2));
    account      = 16'($urandom_range(N_ACCOUNTS - 1));
    trader       = 16'($urandom_range(N_TRADERS - 1));
    sym_key      = {$urandom, $urandom};
    coid         = $urandom;
  endfunction

  function verdict_t verdict(int unsigned seq_number, bit approve);
    verdict_t v;
    v              = '0;
    seq            = seq_number;
    v.seq          = SEQ_W'(seq_number);
    v.kind         = OP_CANCEL;
    v.generated    = 1'b1;
    v.approve      = approve;
    v.port         = PORT_W'(port);
    v.session      = SESSION_W'(session);
    v.side         = side;
    v.account      = ACCOUNT_W'(account);
    v.trader       = TRADER_W'(trader);
    v.sym_key      = sym_key;
    v.coid         = coid;
    v.cancel_scope = kill_kind_map_t'($urandom_range(31, 1));
    v.gen_outcome  = approve ? GEN_SENT : gen_outcome_e'($urandom_range(4, 1));
    // Fields a cancel leaves out of its message
    v.qty          = QTY_W'($urandom);
    v.price        = PRICE_W'({$urandom, $urandom});
    v.firm         = FIRM_W'($urandom);
    return v;
  endfunction

  // The 32-byte cancel in the internal format
  function logic [63:0] beat(int unsigned index);
    logic [63:0] data;
    data = '0;
    case (index)
      0: data = {trader, account, 8'h80, 6'd0, side, 8'(session), MSG_CANCEL};
      1: data = sym_key;
      2: data = {32'd0, coid};
      default: data = '0;
    endcase
    return data;
  endfunction
endclass

// Holds every frame from its first beat to its last session beat
class egress_model;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  egress_frame  queued             [   N_PORTS] [$];
  egress_frame  undecided          [   N_PORTS] [$];
  egress_frame  decided            [   N_PORTS] [$];
  int unsigned  sent_beats         [   N_PORTS];

  // Timing of the frames already removed from the front of decided
  longint       base_dispatch      [   N_PORTS];
  longint       base_latest        [   N_PORTS];
  longint       base_older         [   N_PORTS];

  egress_frame  current            [N_SESSIONS];
  int unsigned  beat_index         [N_SESSIONS];

  // Generated cancels per session in verdict order
  egress_cancel cancels            [N_SESSIONS] [$];
  egress_cancel current_cancel     [N_SESSIONS];
  int unsigned  cancels_in;
  int unsigned  cancels_out;
  int unsigned  cancels_out_session[N_SESSIONS];
  int unsigned  credits            [N_SESSIONS];

  int unsigned  errors;
  int unsigned  frames_in;
  int unsigned  frames_approved;
  int unsigned  frames_rejected;
  int unsigned  messages_out;
  int unsigned  beats_out;
  int unsigned  prompt_out;

  function new();
    errors          = 0;
    frames_in       = 0;
    frames_approved = 0;
    frames_rejected = 0;
    messages_out    = 0;
    beats_out       = 0;
    prompt_out      = 0;
    for (int p = 0; p < N_PORTS; p++) begin
      sent_beats[p]    = 0;
      base_dispatch[p] = -1;
      base_latest[p]   = 0;
      base_older[p]    = 0;
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      current[s]    = null;
      beat_index[s] = 0;
      current_cancel[s] = null;
      cancels_out_session[s] = 0;
      credits[s] = GEN_FIFO_DEPTH;
    end
    cancels_in  = 0;
    cancels_out = 0;
  endfunction

  function void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Payload side
  // ---------------------------------------------------------------------------
  function void beat_accepted(int unsigned port, logic [63:0] data, bit last, longint cycle);
    egress_frame frame;
    frame = queued[port][0];
    if (data != frame.beats[sent_beats[port]]) begin
      fail($sformatf("port %0d driver sent the wrong beat", port));
    end
    sent_beats[port]++;
    if (last != (sent_beats[port] == frame.beats.size())) begin
      fail($sformatf("port %0d driver framing is wrong", port));
    end
    if (last) begin
      frame.done_cycle = cycle;
      undecided[port].push_back(frame);
      void'(queued[port].pop_front());
      sent_beats[port] = 0;
      frames_in++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Verdicts
  // ---------------------------------------------------------------------------
  function bit can_decide(int unsigned port, longint cycle);
    if (undecided[port].size() == 0) return 1'b0;
    return undecided[port][0].done_cycle + longint'(undecided[port][0].verdict_delay) <= cycle;
  endfunction

  function egress_frame decide(int unsigned port, longint cycle, int unsigned seq);
    egress_frame frame;
    frame = undecided[port].pop_front();
    frame.verdict_cycle = cycle;
    frame.verdict_seq = seq;
    decided[port].push_back(frame);
    if (frame.approve) frames_approved++;
    else frames_rejected++;
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Session side
  // ---------------------------------------------------------------------------
  function void session_beat(int unsigned session, logic [63:0] data, bit last,
                             logic [TID_W-1:0] tid, logic [AXIS_KEEP_W-1:0] keep, longint cycle);
    egress_frame frame;
    int unsigned port;
    beats_out++;
    if (keep != '1) fail($sformatf("session %0d tkeep %h", session, keep));

    if (current_cancel[session] != null || (current[session] == null && data[31])) begin
      cancel_beat(session, data, last, tid, cycle);
      return;
    end

    if (current[session] == null) begin
      port = 32'(tid);
      if (port >= N_PORTS) begin
        fail($sformatf("session %0d TID %0d out of range", session, tid));
        return;
      end

      // Per-port order holds within a session. A message of the port for
      // another session may still wait in that session's output buffer.
      frame = null;
      for (int i = 0; i < decided[port].size(); i++) begin
        egress_frame candidate;
        candidate = decided[port][i];
        if (candidate.approve && !candidate.started && candidate.session == session) begin
          frame = candidate;
          break;
        end
      end
      if (frame == null) begin
        fail($sformatf("session %0d got a message from port %0d with none approved", session, port
             ));
        return;
      end
      if (cycle <= frame.verdict_cycle) begin
        fail($sformatf("frame %0d left before its verdict", frame.serial));
      end
      if (cycle == frame.verdict_cycle + 1) prompt_out++;
      frame.started       = 1'b1;
      frame.first_cycle   = cycle;
      current[session]    = frame;
      beat_index[session] = 0;
    end

    frame = current[session];
    if (tid != TID_W'(frame.port)) begin
      fail($sformatf("session %0d TID %0d inside a message of port %0d", session, tid, frame.port));
    end
    if (data != frame.beats[beat_index[session]]) begin
      fail($sformatf(
           "session %0d frame %0d beat %0d: got %h expected %h",
           session,
           frame.serial,
           beat_index[session],
           data,
           frame.beats[beat_index[session]]
           ));
    end
    beat_index[session]++;
    if (last != (beat_index[session] == frame.beats.size())) begin
      fail($sformatf(
           "session %0d frame %0d tlast on beat %0d of %0d",
           session,
           frame.serial,
           beat_index[session] - 1,
           frame.beats.size()
           ));
    end
    if (last || beat_index[session] == frame.beats.size()) begin
      frame.finished   = 1'b1;
      frame.last_cycle = cycle;
      current[session] = null;
      messages_out++;
      retire(frame.port);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Generated cancels
  // ---------------------------------------------------------------------------
  function bit has_credit(int unsigned session);
    return credits[session] != 0;
  endfunction

  function void cancel_decided(egress_cancel cancel, longint cycle);
    cancel.verdict_cycle = cycle;
    if (credits[cancel.session] == 0)
      fail($sformatf("session %0d cancel without room", cancel.session));
    else credits[cancel.session]--;
    cancels[cancel.session].push_back(cancel);
    cancels_in++;
  endfunction

  // The credit comes back once the last beat has left the session
  function void credit_returned(int unsigned session);
    credits[session]++;
    if (credits[session] > GEN_FIFO_DEPTH) begin
      fail($sformatf("session %0d credit returned twice", session));
    end
    if (cancels[session].size() > GEN_FIFO_DEPTH - credits[session]) begin
      fail($sformatf("session %0d credit returned before its cancel was sent", session));
    end
  endfunction

  function void cancel_beat(int unsigned session, logic [63:0] data, bit last,
                            logic [TID_W-1:0] tid, longint cycle);
    egress_cancel cancel;
    if (current_cancel[session] == null) begin
      if (cancels[session].size() == 0) begin
        fail($sformatf("session %0d sent a generated cancel with none approved", session));
        return;
      end
      cancel = cancels[session][0];
      if (cycle <= cancel.verdict_cycle)
        fail($sformatf("cancel %0d left before its verdict", cancel.seq));

      // An older approved message of the order's port on this session
      // must have started before the cancel
      for (int i = 0; i < decided[cancel.port].size(); i++) begin
        egress_frame frame;
        frame = decided[cancel.port][i];
        if (frame.approve && !frame.started && frame.session == session
            && frame.verdict_seq < cancel.seq) begin
          fail($sformatf(
               "session %0d: cancel %0d of port %0d passed frame %0d approved before it",
               session,
               cancel.seq,
               cancel.port,
               frame.serial
               ));
        end
      end
      current_cancel[session] = cancel;
      beat_index[session] = 0;
    end

    cancel = current_cancel[session];
    if (tid != TID_W'(cancel.port)) begin
      fail($sformatf(
           "session %0d cancel %0d TID %0d, port %0d", session, cancel.seq, tid, cancel.port));
    end
    if (data != cancel.beat(beat_index[session])) begin
      fail($sformatf(
           "session %0d cancel %0d beat %0d: got %h expected %h",
           session,
           cancel.seq,
           beat_index[session],
           data,
           cancel.beat(
               beat_index[session]
           )
           ));
    end
    beat_index[session]++;
    if (last != (beat_index[session] == BEATS_SHORT)) begin
      fail($sformatf(
           "session %0d cancel %0d tlast on beat %0d", session, cancel.seq, beat_index[session] - 1
           ));
    end
    if (last || beat_index[session] == BEATS_SHORT) begin
      void'(cancels[session].pop_front());
      current_cancel[session] = null;
      cancels_out++;
      cancels_out_session[session]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Idle check
  // ---------------------------------------------------------------------------
  // The port dispatches its frames in order, one per cycle at most. A rejected
  // frame goes at its verdict or the cycle after the frame ahead, and a started
  // message was granted no later than the cycle before its first session beat.
  // A message needs one of the two read lanes, which is free once the latest
  // earlier message or every message before that has left the session.
  function void step(egress_frame frame, ref longint dispatch, ref longint latest,
                     ref longint older);
    if (!frame.approve) begin
      dispatch = (frame.verdict_cycle > dispatch + 1) ? frame.verdict_cycle : dispatch + 1;
    end else begin
      dispatch = frame.first_cycle - 1;
      if (latest > older) older = latest;
      latest = frame.finished ? frame.last_cycle : NEVER;
    end
  endfunction

  // Finished and rejected frames leave the front once nothing waits on them
  function void retire(int unsigned port);
    while (decided[port].size() != 0) begin
      egress_frame frame;
      frame = decided[port][0];
      if (frame.approve && !frame.finished) break;
      step(frame, base_dispatch[port], base_latest[port], base_older[port]);
      void'(decided[port].pop_front());
    end
  endfunction

  // Earliest cycle in which the port could have offered its next message for
  // this session, or -1 when that is not known
  function longint ready_cycle(int unsigned port, int unsigned session);
    longint dispatch;
    longint latest;
    longint older;
    longint lane;
    longint ready;
    dispatch = base_dispatch[port];
    latest   = base_latest[port];
    older    = base_older[port];
    for (int i = 0; i < decided[port].size(); i++) begin
      egress_frame frame;
      frame = decided[port][i];
      if (frame.approve && !frame.started) begin
        if (frame.session != session) return -1;
        lane  = (latest < older) ? latest : older;
        ready = frame.verdict_cycle;
        if (dispatch + 1 > ready) ready = dispatch + 1;
        if (lane > ready) ready = lane;
        return (ready == NEVER) ? -1 : ready;
      end
      step(frame, dispatch, latest, older);
    end
    return -1;
  endfunction

  // A session that shows no beat in cycle c must have had nothing to grant
  // in cycle c - 1
  function void check_idle(int unsigned session, longint cycle);
    for (int p = 0; p < N_PORTS; p++) begin
      longint ready;
      ready = ready_cycle(p, session);
      if (ready >= 0 && ready < cycle) begin
        fail($sformatf(
             "session %0d idle in cycle %0d with frame of port %0d ready since %0d",
             session,
             cycle,
             p,
             ready
             ));
      end
    end
  endfunction

  // Frames still held in the design are lost, and so are their approvals
  function void reset();
    for (int p = 0; p < N_PORTS; p++) begin
      frames_approved -= approved_left(p);
      queued[p].delete();
      undecided[p].delete();
      decided[p].delete();
      sent_beats[p]    = 0;
      base_dispatch[p] = -1;
      base_latest[p]   = 0;
      base_older[p]    = 0;
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      current[s]    = null;
      beat_index[s] = 0;
      cancels_in -= cancels[s].size();
      cancels[s].delete();
      current_cancel[s] = null;
      credits[s] = GEN_FIFO_DEPTH;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function int unsigned approved_left(int unsigned port);
    int unsigned count;
    count = 0;
    for (int i = 0; i < decided[port].size(); i++) begin
      if (decided[port][i].approve && !decided[port][i].finished) count++;
    end
    return count;
  endfunction

  function bit empty();
    for (int p = 0; p < N_PORTS; p++) begin
      if (queued[p].size() != 0 || undecided[p].size() != 0 || approved_left(p) != 0) begin
        return 1'b0;
      end
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (cancels[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void final_check();
    for (int p = 0; p < N_PORTS; p++) begin
      if (queued[p].size() != 0 || undecided[p].size() != 0) begin
        fail($sformatf(
             "port %0d: %0d frames never entered, %0d never decided",
             p,
             queued[p].size(),
             undecided[p].size()
             ));
      end
      if (approved_left(p) != 0) begin
        fail($sformatf("port %0d: %0d approved frames never left", p, approved_left(p)));
      end
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (current[s] != null) fail($sformatf("session %0d stopped inside a message", s));
    end
    for (int s = 0; s < N_SESSIONS; s++) begin
      if (current_cancel[s] != null) fail($sformatf("session %0d stopped inside a cancel", s));
      if (cancels[s].size() != 0) begin
        fail($sformatf("session %0d: %0d generated cancels never left", s, cancels[s].size()));
      end
      if (credits[s] != GEN_FIFO_DEPTH) begin
        fail($sformatf(
             "session %0d: %0d generator credits not returned", s, GEN_FIFO_DEPTH - credits[s]));
      end
    end
    if (cancels_out != cancels_in) begin
      fail($sformatf("%0d generated cancels left for %0d approved", cancels_out, cancels_in));
    end
    if (messages_out != frames_approved) begin
      fail($sformatf("%0d messages left for %0d approved frames", messages_out, frames_approved));
    end
  endfunction
endclass
