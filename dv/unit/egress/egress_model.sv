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
      end
      frame.beats.push_back(beat);
    end
    return frame;
  endfunction
endclass

// Holds every frame from its first beat to its last session beat
class egress_model;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  egress_frame queued          [   N_PORTS] [$];
  egress_frame undecided       [   N_PORTS] [$];
  egress_frame decided         [   N_PORTS] [$];
  int unsigned sent_beats      [   N_PORTS];

  // Timing of the frames already removed from the front of decided
  longint      base_dispatch   [   N_PORTS];
  longint      base_latest     [   N_PORTS];
  longint      base_older      [   N_PORTS];

  egress_frame current         [N_SESSIONS];
  int unsigned beat_index      [N_SESSIONS];

  int unsigned errors;
  int unsigned frames_in;
  int unsigned frames_approved;
  int unsigned frames_rejected;
  int unsigned messages_out;
  int unsigned beats_out;
  int unsigned prompt_out;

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
    end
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

  function egress_frame decide(int unsigned port, longint cycle);
    egress_frame frame;
    frame = undecided[port].pop_front();
    frame.verdict_cycle = cycle;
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
    if (messages_out != frames_approved) begin
      fail($sformatf("%0d messages left for %0d approved frames", messages_out, frames_approved));
    end
  endfunction
endclass
