// =============================================================================
// pbr_egress_checker.sv : egress switch assertions
// =============================================================================

module pbr_egress_checker
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS   = 64,
    parameter int unsigned LANES          = 2,
    // Session beats are packed as generated, tid, last and data from the top
    // bit down
    parameter int unsigned SESSION_BEAT_W = 1 + TID_W + 1 + AXIS_W,
    parameter int unsigned GEN_COUNT_W    = $clog2(GEN_FIFO_DEPTH + 1)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic     [       N_PORTS-1:0]                    payload_valid,
    input logic     [       N_PORTS-1:0]                    payload_ready,
    input beat_t    [       N_PORTS-1:0]                    payload_data,
    input logic                                             verdict_valid,
    input logic                                             verdict_ready,
    input op_kind_e                                         verdict_kind,
    input logic     [        PORT_W-1:0]                    verdict_port,
    input logic                                             verdict_approve,
    input verdict_t                                         verdict_data,
    input logic     [       N_PORTS-1:0]                    offer,
    input logic     [       N_PORTS-1:0][   N_SESSIONS-1:0] offer_session,
    input logic     [ N_PORTS*LANES-1:0]                    take,
    input logic     [    N_SESSIONS-1:0][N_PORTS*LANES-1:0] select,
    input logic     [    N_SESSIONS-1:0]                    write,
    input logic     [SESSION_BEAT_W-1:0]                    write_beat     [N_SESSIONS],
    input logic     [    N_SESSIONS-1:0]                    m_tvalid,
    input logic     [    N_SESSIONS-1:0]                    m_tready,
    input logic     [    N_SESSIONS-1:0][       AXIS_W-1:0] m_tdata,
    input logic     [    N_SESSIONS-1:0][  AXIS_KEEP_W-1:0] m_tkeep,
    input logic     [    N_SESSIONS-1:0]                    m_tlast,
    input logic     [    N_SESSIONS-1:0][        TID_W-1:0] m_tid,
    input logic     [    N_SESSIONS-1:0]                    out_generated,
    input logic     [    N_SESSIONS-1:0][  GEN_COUNT_W-1:0] gen_count,
    input logic     [    N_SESSIONS-1:0]                    gen_write,
    input logic     [    N_SESSIONS-1:0]                    gen_pop,
    input logic     [    N_SESSIONS-1:0]                    gen_credit
);

  localparam int unsigned BEAT_GENERATED = SESSION_BEAT_W - 1;
  localparam int unsigned BEAT_TID = SESSION_BEAT_W - 2;
  localparam int unsigned BEAT_LAST = AXIS_W;

  // Port of a one-hot port lane select
  function automatic logic [TID_W-1:0] port_of(input logic [N_PORTS*LANES-1:0] one_hot);
    logic [TID_W-1:0] index;
    index = '0;
    for (int source = 0; source < N_PORTS * LANES; source++) begin
      if (one_hot[source]) index = index | TID_W'(source / LANES);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Verdict tap
  // ---------------------------------------------------------------------------
  property p_verdict_taken;
    @(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_ready;
  endproperty
  a_verdict_taken :
  assert property (p_verdict_taken);

  // ---------------------------------------------------------------------------
  // Port side
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    property p_offer_session;
      @(posedge clk) disable iff (!rst_n) offer[p] |-> $onehot(
          offer_session[p]
      );
    endproperty
    a_offer_session :
    assert property (p_offer_session);
  end

  // ---------------------------------------------------------------------------
  // Session side
  // ---------------------------------------------------------------------------
  property p_closed_in_reset;
    @(posedge clk) !rst_n |-> m_tvalid == '0;
  endproperty
  a_closed_in_reset :
  assert property (p_closed_in_reset);

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    logic             in_message;
    logic [TID_W-1:0] message_tid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_message  <= 1'b0;
        message_tid <= '0;
      end else if (m_tvalid[s] && m_tready[s]) begin
        in_message  <= !m_tlast[s];
        message_tid <= m_tid[s];
      end
    end

    property p_select_one;
      @(posedge clk) disable iff (!rst_n) $onehot0(
          select[s]
      );
    endproperty
    a_select_one :
    assert property (p_select_one);

    property p_write_takes;
      @(posedge clk) disable iff (!rst_n) write[s] |-> (take & select[s]) == select[s];
    endproperty
    a_write_takes :
    assert property (p_write_takes);

    property p_write_tid;
      @(posedge clk) disable iff (!rst_n)
        write[s] && !write_beat[s][BEAT_GENERATED] |-> write_beat[s][BEAT_TID-:TID_W] == port_of(
          select[s]
      );
    endproperty
    a_write_tid :
    assert property (p_write_tid);

    property p_tid_within_message;
      @(posedge clk) disable iff (!rst_n) m_tvalid[s] && in_message |-> m_tid[s] == message_tid;
    endproperty
    a_tid_within_message :
    assert property (p_tid_within_message);

    if (N_PORTS < 2 ** TID_W) begin : g_tid_range
      property p_tid_in_range;
        @(posedge clk) disable iff (!rst_n) m_tvalid[s] |-> m_tid[s] < TID_W'(N_PORTS);
      endproperty
      a_tid_in_range :
      assert property (p_tid_in_range);
    end

    property p_out_held;
      @(posedge clk) disable iff (!rst_n) m_tvalid[s] && !m_tready[s] |=> m_tvalid[s];
    endproperty
    a_out_held :
    assert property (p_out_held);

    property p_out_stable;
      @(posedge clk) disable iff (!rst_n) m_tvalid[s] && !m_tready[s] |=> $stable(
          {m_tdata[s], m_tlast[s], m_tid[s]}
      );
    endproperty
    a_out_stable :
    assert property (p_out_stable);

    property p_keep_all;
      @(posedge clk) disable iff (!rst_n) m_tvalid[s] |-> m_tkeep[s] == '1;
    endproperty
    a_keep_all :
    assert property (p_keep_all);
  end

  // ---------------------------------------------------------------------------
  // Message order and loss
  // ---------------------------------------------------------------------------
  // These are the properties of the egress proof, here on the frames of
  // every run, and the progress bound, which is checked here only. Each port
  // follows one frame at a time, the next to arrive once the previous one is
  // done, and a frame is found on its session by counting the approved
  // messages of its port that are ahead of it.
  localparam int unsigned FRAME_SLOTS = BUFFER_BEATS / BEATS_SHORT;
  localparam int unsigned OUT_SLOTS = 2;
  localparam int unsigned COUNT_W = $clog2(FRAME_SLOTS + OUT_SLOTS + 1) + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_LONG);
  localparam int unsigned LENGTH_W = BEAT_W + 1;
  // Each frame ahead of the followed one and the frame itself start after at
  // most one message of every port on their session, and then it takes its
  // own beats
  localparam int unsigned WAIT_BOUND = FRAME_SLOTS * (N_PORTS * BEATS_LONG + BEATS_SHORT + 2)
                                    + BEATS_LONG;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  typedef struct packed {
    logic                 session_ok;
    logic [SESSION_W-1:0] session;
  } frame_t;

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_ARRIVING,
    TRACK_UNDECIDED,
    TRACK_QUEUED,
    TRACK_SENDING
  } track_e;

  logic                                               frame_verdict;
  logic [   N_PORTS-1:0]                              verdict_for;
  logic [   N_PORTS-1:0][N_SESSIONS-1:0]              approved_for;
  logic [   N_PORTS-1:0][N_SESSIONS-1:0][COUNT_W-1:0] outstanding;
  logic [N_SESSIONS-1:0]                              out_fire;
  logic [N_SESSIONS-1:0]                              in_message;
  logic [N_SESSIONS-1:0]                              message_start;
  logic [   N_PORTS-1:0][N_SESSIONS-1:0]              start_from;

  assign frame_verdict = verdict_valid && verdict_ready && !verdict_data.generated
                      && verdict_kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED};
  assign out_fire = m_tvalid & m_tready;
  assign message_start = out_fire & ~in_message;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_message <= '0;
    end else begin
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (out_fire[s]) in_message[s] <= !m_tlast[s];
      end
    end
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_order
    logic                   payload_fire;
    logic                   first_beat;
    logic   [   BEAT_W-1:0] beat_count;
    frame_t                 open_frame;
    frame_t                 arriving;
    frame_t [FRAME_SLOTS:0] waiting;
    logic   [  COUNT_W-1:0] waiting_count;
    logic                   push;
    logic                   pop;
    logic   [          7:0] session_byte;

    // Followed frame
    track_e                 track_state;
    logic   [SESSION_W-1:0] track_session;
    logic   [ LENGTH_W-1:0] track_length;
    logic   [   AXIS_W-1:0] track_beats    [BEATS_LONG];
    logic   [  COUNT_W-1:0] track_queued;
    logic   [  COUNT_W-1:0] track_ahead;
    logic   [   BEAT_W-1:0] track_sent;
    logic   [   WAIT_W-1:0] track_wait;
    logic                   track_ready;
    logic                   track_starts;
    logic                   track_beat;
    logic   [   BEAT_W-1:0] track_position;

    // Frames in
    assign payload_fire = payload_valid[p] && payload_ready[p];
    assign first_beat   = payload_fire && beat_count == '0;
    assign session_byte = payload_data[p].data[B0_SESSION_LSB+:8];
    always_comb begin
      arriving = open_frame;
      if (first_beat) begin
        arriving.session_ok = session_byte < 8'(N_SESSIONS);
        arriving.session    = session_byte[SESSION_W-1:0];
      end
    end

    assign push = payload_fire && payload_data[p].last;
    assign verdict_for[p] = frame_verdict && verdict_port == PORT_W'(p);
    assign pop = verdict_for[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beat_count <= '0;
        open_frame <= '0;
      end else if (payload_fire) begin
        beat_count <= payload_data[p].last ? '0 : beat_count + 1'b1;
        open_frame <= arriving;
      end
    end

    // Closed frames waiting for their verdicts, oldest first
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting       <= '0;
        waiting_count <= '0;
      end else begin
        if (pop) begin
          for (int slot = 0; slot < FRAME_SLOTS; slot++) waiting[slot] <= waiting[slot+1];
        end
        if (push) begin
          for (int slot = 0; slot <= FRAME_SLOTS; slot++) begin
            if (32'(waiting_count) - 32'(pop) == slot) waiting[slot] <= arriving;
          end
        end
        waiting_count <= waiting_count + COUNT_W'(push) - COUNT_W'(pop);
      end
    end

    // Approved messages per session not yet started
    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
      assign approved_for[p][s] = pop && verdict_approve && waiting[0].session == SESSION_W'(s);
      assign start_from[p][s]   = message_start[s] && !out_generated[s] && m_tid[s] == TID_W'(p);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          outstanding[p][s] <= '0;
        end else begin
          outstanding[p][s] <= outstanding[p][s] + COUNT_W'(approved_for[p][s])
                             - COUNT_W'(start_from[p][s]);
        end
      end
    end

    // Followed frame: arrival, verdict, start behind the messages ahead of
    // it, then its beats one by one on its session
    assign track_starts = track_state == TRACK_QUEUED && track_ahead == '0
                       && start_from[p][track_session];
    assign track_beat = track_starts || (track_state == TRACK_SENDING && out_fire[track_session]);
    assign track_position = track_starts ? '0 : track_sent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        track_state   <= TRACK_IDLE;
        track_session <= '0;
        track_length  <= '0;
        track_queued  <= '0;
        track_ahead   <= '0;
        track_sent    <= '0;
        track_wait    <= '0;
        track_ready   <= 1'b0;
      end else begin
        case (track_state)
          TRACK_IDLE: begin
            if (first_beat) begin
              track_state    <= payload_data[p].last ? TRACK_UNDECIDED : TRACK_ARRIVING;
              track_session  <= arriving.session;
              track_length   <= LENGTH_W'(1);
              track_beats[0] <= payload_data[p].data;
              track_queued   <= waiting_count - COUNT_W'(pop);
            end
          end
          TRACK_ARRIVING: begin
            if (payload_fire) begin
              track_beats[BEAT_W'(track_length)] <= payload_data[p].data;
              track_length <= track_length + 1'b1;
              if (payload_data[p].last) track_state <= TRACK_UNDECIDED;
            end
            if (pop) track_queued <= track_queued - 1'b1;
          end
          TRACK_UNDECIDED: begin
            if (pop && track_queued != '0) begin
              track_queued <= track_queued - 1'b1;
            end else if (pop) begin
              track_state <= verdict_approve ? TRACK_QUEUED : TRACK_IDLE;
              track_ahead <= outstanding[p][track_session] - COUNT_W'(start_from[p][track_session]);
              track_wait <= '0;
              track_ready <= 1'b1;
            end
          end
          default: begin
            if (track_state == TRACK_QUEUED && track_ahead != '0
                && start_from[p][track_session]) begin
              track_ahead <= track_ahead - 1'b1;
            end
            if (track_beat) begin
              track_sent <= track_position + 1'b1;
              track_state <= (LENGTH_W'(track_position) == track_length - 1'b1) ? TRACK_IDLE :
                                                                                TRACK_SENDING;
            end
            if (track_wait <= WAIT_W'(WAIT_BOUND)) track_wait <= track_wait + 1'b1;
            track_ready <= track_ready && m_tready == '1;
          end
        endcase
      end
    end

    // Upstream contract, assumed by the proof
    property p_verdict_has_frame;
      @(posedge clk) disable iff (!rst_n) verdict_for[p] |-> waiting_count != '0;
    endproperty
    a_verdict_has_frame :
    assert property (p_verdict_has_frame);

    property p_approved_session;
      @(posedge clk) disable iff (!rst_n) verdict_for[p] && verdict_approve |-> waiting[0].session_ok;
    endproperty
    a_approved_session :
    assert property (p_approved_session);

    property p_waiting_bound;
      @(posedge clk) disable iff (!rst_n) waiting_count <= COUNT_W'(FRAME_SLOTS);
    endproperty
    a_waiting_bound :
    assert property (p_waiting_bound);

    // A message was approved for its session and not yet sent, so none is
    // rejected, duplicated or moved
    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_start
      property p_start_approved;
        @(posedge clk) disable iff (!rst_n) start_from[p][s] |-> outstanding[p][s] != '0;
      endproperty
      a_start_approved :
      assert property (p_start_approved);

      property p_outstanding_bound;
        @(posedge clk) disable iff (!rst_n) outstanding[p][s] <= COUNT_W'(FRAME_SLOTS + OUT_SLOTS);
      endproperty
      a_outstanding_bound :
      assert property (p_outstanding_bound);
    end

    // The followed message is the next of its port on its session, and its
    // beats follow each other there, whole and ending on its last beat
    property p_track_tid;
      @(posedge clk) disable iff (!rst_n) track_beat |-> m_tid[track_session] == TID_W'(p);
    endproperty
    a_track_tid :
    assert property (p_track_tid);

    property p_track_last;
      @(posedge clk) disable iff (!rst_n)
        track_beat |-> m_tlast[track_session] == (LENGTH_W'(track_position) == track_length - 1'b1);
    endproperty
    a_track_last :
    assert property (p_track_last);

    property p_track_data;
      @(posedge clk) disable iff (!rst_n)
        track_beat |-> m_tdata[track_session] == track_beats[track_position];
    endproperty
    a_track_data :
    assert property (p_track_data);

    // With every session ready since its verdict, it leaves within the bound
    property p_track_progress;
      @(posedge clk) disable iff (!rst_n)
        track_state inside {TRACK_QUEUED, TRACK_SENDING} && track_ready |->
          track_wait <= WAIT_W'(WAIT_BOUND);
    endproperty
    a_track_progress :
    assert property (p_track_progress);
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_start_port
    property p_start_known_port;
      @(posedge clk) disable iff (!rst_n) message_start[s] |-> 32'(m_tid[s]) < N_PORTS;
    endproperty
    a_start_known_port :
    assert property (p_start_known_port);
  end

  // ---------------------------------------------------------------------------
  // Generated cancels
  // ---------------------------------------------------------------------------
  // Each session keeps its own copy of the approved generated cancels in
  // verdict order. The cancel at its head must be the next generated message
  // written on the session, built from the verdict's fields, and it may start
  // only when no older approved message of its order's port waits for a
  // grant. Port messages are followed by sequence number for that test.
  localparam int unsigned SHADOW_DEPTH = GEN_FIFO_DEPTH + 1;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(FRAME_SLOTS + OUT_SLOTS + 1);

  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic [PORT_W-1:0]    port;
    side_e                side;
    logic [ACCOUNT_W-1:0] account;
    logic [TRADER_W-1:0]  trader;
    logic [KEY_W-1:0]     sym_key;
    logic [COID_W-1:0]    coid;
  } shadow_t;

  function automatic logic [AXIS_W-1:0] expected_beat(input shadow_t entry, input int session,
                                                      input int index);
    logic [AXIS_W-1:0] beat;
    beat = '0;
    if (index == 0) begin
      beat[7:0]   = MSG_CANCEL;
      beat[15:8]  = 8'(session);
      beat[23:16] = 8'(entry.side);
      beat[31]    = 1'b1;
      beat[47:32] = 16'(entry.account);
      beat[63:48] = 16'(entry.trader);
    end else if (index == 1) begin
      beat = entry.sym_key;
    end else if (index == 2) begin
      beat[31:0] = entry.coid;
    end
    return beat;
  endfunction

  logic                                approved_generated;
  shadow_t                             verdict_shadow;
  logic    [N_SESSIONS-1:0]            write_open;
  logic    [N_SESSIONS-1:0]            write_start;
  logic    [N_SESSIONS-1:0]            gen_start;
  logic    [N_SESSIONS-1:0]            port_start;
  logic    [N_SESSIONS-1:0]            gen_last;
  logic    [N_SESSIONS-1:0]            gen_sent;
  logic    [   N_PORTS-1:0]            port_started;
  logic    [   N_PORTS-1:0]            port_approved;
  logic    [   N_PORTS-1:0]            pending_any;
  logic    [   N_PORTS-1:0][SEQ_W-1:0] pending_oldest;

  assign approved_generated = verdict_valid && verdict_ready && verdict_data.generated
                           && verdict_kind == OP_CANCEL && verdict_approve;
  assign verdict_shadow = '{
          seq: verdict_data.seq,
          port: verdict_data.port,
          side: verdict_data.side,
          account: verdict_data.account,
          trader: verdict_data.trader,
          sym_key: verdict_data.sym_key,
          coid: verdict_data.coid
      };

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_write_side
    assign write_start[s] = write[s] && !write_open[s];
    assign gen_start[s]   = write_start[s] && write_beat[s][BEAT_GENERATED];
    assign port_start[s]  = write_start[s] && !write_beat[s][BEAT_GENERATED];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_open[s] <= 1'b0;
      end else if (write[s]) begin
        write_open[s] <= !write_beat[s][BEAT_LAST];
      end
    end
  end

  // Older approved port messages not yet granted, oldest first
  for (genvar p = 0; p < N_PORTS; p++) begin : g_pending
    logic [SEQ_W-1:0] pending_seq[FRAME_SLOTS + OUT_SLOTS];
    logic [PENDING_W-1:0] pending_count;

    assign pending_any[p] = pending_count != '0;
    assign pending_oldest[p] = pending_seq[0];
    assign port_approved[p] = frame_verdict && verdict_approve && verdict_port == PORT_W'(p);

    always_comb begin
      port_started[p] = 1'b0;
      for (int s = 0; s < N_SESSIONS; s++) begin
        if (port_start[s] && write_beat[s][BEAT_TID-:TID_W] == TID_W'(p)) port_started[p] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_count <= '0;
      end else begin
        if (port_started[p]) begin
          for (int i = 0; i + 1 < FRAME_SLOTS + OUT_SLOTS; i++) pending_seq[i] <= pending_seq[i+1];
        end
        if (port_approved[p]) begin
          for (int i = 0; i < FRAME_SLOTS + OUT_SLOTS; i++) begin
            if (32'(pending_count) - 32'(port_started[p]) == i) pending_seq[i] <= verdict_data.seq;
          end
        end
        pending_count <= pending_count + PENDING_W'(port_approved[p]) - PENDING_W'(port_started[p]);
      end
    end

    property p_port_start_pending;
      @(posedge clk) disable iff (!rst_n) port_started[p] |-> pending_count != '0 || port_approved[p];
    endproperty
    a_port_start_pending :
    assert property (p_port_start_pending);
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_generated
    shadow_t                shadow           [SHADOW_DEPTH];
    logic    [SHADOW_W-1:0] shadow_count;
    logic                   shadow_push;
    logic    [  BEAT_W-1:0] gen_index;
    logic                   in_generated;
    logic    [  PORT_W-1:0] head_port;
    logic    [   SEQ_W-1:0] head_seq;
    logic                   head_older;
    logic                   stream_generated;

    assign shadow_push = approved_generated && verdict_data.session == SESSION_W'(s);
    assign gen_last[s] = write[s] && (gen_start[s] || in_generated) && write_beat[s][BEAT_LAST];
    assign head_port = shadow[0].port;
    assign head_seq = shadow[0].seq;

    // Oldest waiting message of the head's port, against the head's number
    always_comb begin
      head_older = 1'b0;
      for (int p = 0; p < N_PORTS; p++) begin
        if (PORT_W'(p) == head_port && pending_any[p] && $signed(
                pending_oldest[p] - head_seq
            ) < 0) begin
          head_older = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_count <= '0;
        in_generated <= 1'b0;
        gen_index <= '0;
        stream_generated <= 1'b0;
      end else begin
        if (out_fire[s]) stream_generated <= out_generated[s];
        if (gen_last[s]) begin
          for (int i = 0; i + 1 < SHADOW_DEPTH; i++) shadow[i] <= shadow[i+1];
        end
        if (shadow_push) begin
          for (int i = 0; i < SHADOW_DEPTH; i++) begin
            if (32'(shadow_count) - 32'(gen_last[s]) == i) shadow[i] <= verdict_shadow;
          end
        end
        shadow_count <= shadow_count + SHADOW_W'(shadow_push) - SHADOW_W'(gen_last[s]);
        if (write[s]) begin
          if (write_start[s]) begin
            in_generated <= write_beat[s][BEAT_GENERATED] && !write_beat[s][BEAT_LAST];
            gen_index    <= BEAT_W'(1);
          end else begin
            in_generated <= in_generated && !write_beat[s][BEAT_LAST];
            gen_index    <= gen_index + 1'b1;
          end
        end
      end
    end

    // FIFO bounds
    property p_gen_not_full;
      @(posedge clk) disable iff (!rst_n) gen_write[s] |-> gen_count[s] < GEN_COUNT_W'(GEN_FIFO_DEPTH);
    endproperty
    a_gen_not_full :
    assert property (p_gen_not_full);

    property p_gen_not_empty;
      @(posedge clk) disable iff (!rst_n) gen_pop[s] |-> gen_count[s] != '0;
    endproperty
    a_gen_not_empty :
    assert property (p_gen_not_empty);

    property p_gen_count_bound;
      @(posedge clk) disable iff (!rst_n) gen_count[s] <= GEN_COUNT_W'(GEN_FIFO_DEPTH);
    endproperty
    a_gen_count_bound :
    assert property (p_gen_count_bound);

    property p_gen_write_approved;
      @(posedge clk) disable iff (!rst_n) gen_write[s] == shadow_push;
    endproperty
    a_gen_write_approved :
    assert property (p_gen_write_approved);

    // Nothing lost or made up, in verdict order
    property p_gen_start_known;
      @(posedge clk) disable iff (!rst_n) gen_start[s] |-> shadow_count != '0;
    endproperty
    a_gen_start_known :
    assert property (p_gen_start_known);

    property p_gen_pop_last;
      @(posedge clk) disable iff (!rst_n) gen_pop[s] == gen_last[s];
    endproperty
    a_gen_pop_last :
    assert property (p_gen_pop_last);

    // Head hold
    property p_gen_head_hold;
      @(posedge clk) disable iff (!rst_n) gen_start[s] |-> !head_older;
    endproperty
    a_gen_head_hold :
    assert property (p_gen_head_hold);

    // Framing: four beats from the head's fields, TID its order's port
    property p_gen_tid;
      @(posedge clk) disable iff (!rst_n)
        write[s] && (gen_start[s] || in_generated) |-> write_beat[s][BEAT_TID-:TID_W] == TID_W'(
          head_port
      );
    endproperty
    a_gen_tid :
    assert property (p_gen_tid);

    property p_gen_marked;
      @(posedge clk) disable iff (!rst_n)
        write[s] && write_open[s] |-> write_beat[s][BEAT_GENERATED] == in_generated;
    endproperty
    a_gen_marked :
    assert property (p_gen_marked);

    property p_gen_data;
      @(posedge clk) disable iff (!rst_n)
        write[s] && (gen_start[s] || in_generated) |->
          write_beat[s][AXIS_W-1:0] == expected_beat(
          shadow[0], s, gen_start[s] ? 0 : int'(gen_index)
      );
    endproperty
    a_gen_data :
    assert property (p_gen_data);

    property p_gen_last;
      @(posedge clk) disable iff (!rst_n)
        write[s] && (gen_start[s] || in_generated) |->
          write_beat[s][BEAT_LAST] == (!gen_start[s] && gen_index == BEAT_W'(BEATS_SHORT - 1));
    endproperty
    a_gen_last :
    assert property (p_gen_last);

    // One credit pulse per cancel, in the cycle after its last beat is sent.
    // The sent flag is a bit of a checker-wide vector, because Verilator
    // 5.052 gives every copy of this block one shared $past register when
    // its operand is declared inside the block.
    assign gen_sent[s] = out_fire[s] && out_generated[s] && m_tlast[s];

    property p_credit_after_sent;
      @(posedge clk) disable iff (!rst_n) gen_sent[s] |=> gen_credit[s];
    endproperty
    a_credit_after_sent :
    assert property (p_credit_after_sent);

    property p_credit_only_after_sent;
      @(posedge clk) disable iff (!rst_n) gen_credit[s] |-> $past(
          gen_sent[s]
      );
    endproperty
    a_credit_only_after_sent :
    assert property (p_credit_only_after_sent);

    // A message is marked generated on all of its beats or on none
    property p_out_marked;
      @(posedge clk) disable iff (!rst_n)
        m_tvalid[s] && in_message[s] |-> out_generated[s] == stream_generated;
    endproperty
    a_out_marked :
    assert property (p_out_marked);

    // Cancels approved and not yet credited fit in the FIFO, as the
    // hierarchy engine's credits guarantee
    logic [SHADOW_W:0] uncredited;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        uncredited <= '0;
      end else begin
        uncredited <= uncredited + (SHADOW_W + 1)'(shadow_push) - (SHADOW_W + 1)'(gen_credit[s]);
      end
    end

    property p_gen_room;
      @(posedge clk) disable iff (!rst_n) uncredited <= (SHADOW_W + 1)'(GEN_FIFO_DEPTH);
    endproperty
    a_gen_room :
    assert property (p_gen_room);
  end

endmodule

bind pbr_egress pbr_egress_checker #(
    .BUFFER_BEATS(BUFFER_BEATS),
    .LANES(LANES)
) u_pbr_egress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .payload_valid  (payload_valid),
    .payload_ready  (payload_ready),
    .payload_data   (payload_data),
    .verdict_valid  (verdict.valid),
    .verdict_ready  (verdict.ready),
    .verdict_kind   (verdict.data.kind),
    .verdict_port   (verdict.data.port),
    .verdict_approve(verdict.data.approve),
    .verdict_data   (verdict.data),
    .offer          (offer),
    .offer_session  (offer_session),
    .take           (take),
    .select         (select),
    .write          (write),
    .write_beat     (write_beat),
    .m_tvalid       (m_tvalid),
    .m_tready       (m_tready),
    .m_tdata        (m_tdata),
    .m_tkeep        (m_tkeep),
    .m_tlast        (m_tlast),
    .m_tid          (m_tid),
    .out_generated  (out_generated),
    .gen_count      (gen_count),
    .gen_write      (gen_write),
    .gen_pop        (gen_pop),
    .gen_credit     (gen_credit)
);
