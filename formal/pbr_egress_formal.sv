// =============================================================================
// pbr_egress_formal.sv : egress order and loss proof harness
// =============================================================================

module pbr_egress_formal
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 8,
    // Order (0) or data (1). The order job keeps the free data bits out of
    // its cone, and the data job takes the invariants that the order job
    // proves as assumptions.
    parameter int unsigned JOB          = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic  [   N_PORTS-1:0] payload_valid,
    input beat_t [   N_PORTS-1:0] payload_data,
    input logic                   verdict_valid,
    input logic  [           2:0] verdict_kind,
    input logic  [    PORT_W-1:0] verdict_port,
    input logic                   verdict_approve,
    input logic  [N_SESSIONS-1:0] m_tready,
    // Choice of the recorded beat of the tracked frame
    input logic                   pick_beat
);

  localparam int unsigned JOB_ORDER = 0;
  localparam int unsigned JOB_DATA = 1;

  localparam int unsigned FRAME_SLOTS = BUFFER_BEATS / BEATS_SHORT;
  localparam int unsigned SLOT_INDEX_W = $clog2(FRAME_SLOTS);
  localparam int unsigned SLOT_PTR_W = SLOT_INDEX_W + 1;
  localparam int unsigned BEAT_INDEX_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BEAT_PTR_W = BEAT_INDEX_W + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_LONG);
  localparam int unsigned LENGTH_W = BEAT_W + 1;
  localparam int unsigned COUNT_W = $clog2(FRAME_SLOTS + 1) + 1;

  // Marker bits carried in the data, clear of the type and session bytes
  localparam int unsigned MARK_FIRST = AXIS_W - 1;
  localparam int unsigned MARK_SECOND = AXIS_W - 2;
  localparam int unsigned POSITION_LSB = AXIS_W - 8;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(beat_t)) payload_c[N_PORTS] ();
  pbr_chan_if #(.T(verdict_t)) verdict_c ();

  logic     [   N_PORTS-1:0]                  payload_ready;
  verdict_t                                   verdict_data;
  logic     [N_SESSIONS-1:0]                  m_tvalid;
  logic     [N_SESSIONS-1:0][     AXIS_W-1:0] m_tdata;
  logic     [N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_tkeep;
  logic     [N_SESSIONS-1:0]                  m_tlast;
  logic     [N_SESSIONS-1:0][      TID_W-1:0] m_tid;
  logic     [N_SESSIONS-1:0]                  gen_credit;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_payload
    assign payload_c[p].valid = payload_valid[p];
    assign payload_c[p].data  = payload_data[p];
    assign payload_ready[p]   = payload_c[p].ready;
  end

  // Only the kind, port and verdict of a record reach the egress
  always_comb begin
    verdict_data         = '0;
    verdict_data.kind    = op_kind_e'(verdict_kind);
    verdict_data.port    = verdict_port;
    verdict_data.approve = verdict_approve;
  end

  // The commit group never refuses a verdict
  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;
  assign verdict_c.ready = 1'b1;

  pbr_egress #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .payload   (payload_c),
      .verdict   (verdict_c),
      .m_tvalid  (m_tvalid),
      .m_tready  (m_tready),
      .m_tdata   (m_tdata),
      .m_tkeep   (m_tkeep),
      .m_tlast   (m_tlast),
      .m_tid     (m_tid),
      .gen_credit(gen_credit)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Reset is asserted in the first cycle and may come again at any time. The
  // harness is reset with the unit and the buffer contents stay free, so
  // nothing written before a reset may leave after it.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // ---------------------------------------------------------------------------
  // Frames in
  // ---------------------------------------------------------------------------
  // The egress reads no payload bit except the session field of the first
  // beat, so marking beats in spare data bits leaves its behaviour as it is
  // for every other payload. The first marked frame is tracked. Its beats
  // carry the first marker and their position in the frame, and no other
  // beat carries the first marker. A later frame of the same port may carry
  // the second marker, to check the order of the two.
  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_ARRIVING,
    TRACK_UNDECIDED,
    TRACK_QUEUED,
    TRACK_SENDING,
    TRACK_DONE
  } track_e;

  track_e                                  track_state;
  logic   [    PORT_W-1:0]                 track_port;
  logic   [ SESSION_W-1:0]                 track_session;
  logic                                    track_session_ok;
  logic   [  LENGTH_W-1:0]                 track_length;
  logic   [   COUNT_W-1:0]                 track_ahead;
  logic   [  LENGTH_W-1:0]                 track_sent;
  logic                                    track_recorded;
  logic   [    BEAT_W-1:0]                 track_index;
  logic   [    AXIS_W-1:0]                 track_data;
  logic                                    second_state;
  logic                                    second_open;
  logic                                    track_approved;

  // Where the tracked and the second frame sit in their port buffer, read
  // from the unit for the inductive strengthening only
  logic   [SLOT_PTR_W-1:0]                 track_slot;
  logic   [BEAT_PTR_W-1:0]                 track_addr;
  logic                                    track_resident;
  logic   [SLOT_PTR_W-1:0]                 second_slot;
  logic   [BEAT_PTR_W-1:0]                 second_addr;
  logic   [  LENGTH_W-1:0]                 second_length;
  logic   [ SESSION_W-1:0]                 second_session;
  logic                                    second_resident;

  logic   [   N_PORTS-1:0][SLOT_PTR_W-1:0] view_tail;
  logic   [   N_PORTS-1:0][SLOT_PTR_W-1:0] view_head;
  logic   [   N_PORTS-1:0][BEAT_PTR_W-1:0] view_write;
  logic   [   N_PORTS-1:0]                 view_head_retire;

  logic   [   N_PORTS-1:0]                 payload_fire;
  logic   [   N_PORTS-1:0]                 first_beat;
  logic   [   N_PORTS-1:0][    BEAT_W-1:0] beat_count;
  logic   [   N_PORTS-1:0][   COUNT_W-1:0] waiting_count;
  logic   [   N_PORTS-1:0]                 verdict_for;
  logic   [   N_PORTS-1:0]                 track_begins;
  logic                                    frame_verdict;
  logic                                    track_fire;
  logic                                    track_verdict;

  assign payload_fire = payload_valid & payload_ready;
  assign track_fire   = payload_fire[track_port];

  // One frame at a time is marked as the tracked one
  always_comb assume ((track_begins & (track_begins - 1'b1)) == '0);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_in
    logic mark_first;
    logic mark_second;
    logic in_track;

    assign first_beat[p] = payload_fire[p] && beat_count[p] == '0;
    assign view_tail[p] = dut.g_port[p].u_port.tail_ptr;
    assign view_head[p] = dut.g_port[p].u_port.head_ptr;
    assign view_write[p] = dut.g_port[p].u_port.write_ptr;
    assign view_head_retire[p] = dut.g_port[p].u_port.head_retire;
    assign mark_first = payload_data[p].data[MARK_FIRST];
    assign mark_second = payload_data[p].data[MARK_SECOND];
    assign track_begins[p] = first_beat[p] && mark_first && track_state == TRACK_IDLE;
    assign in_track = track_state == TRACK_ARRIVING && track_port == PORT_W'(p);

    // The ingress marks the eighth beat last whatever the frame carries
    always_comb
      assume (!(payload_fire[p] && beat_count[p] == BEAT_W'(BEATS_LONG - 1)
                          && !payload_data[p].last));

    // Markers
    always_comb assume (!payload_fire[p] || mark_first == (track_begins[p] || in_track));
    always_comb
      assume (!payload_fire[p] || !mark_first
              || payload_data[p].data[POSITION_LSB+:BEAT_W] == beat_count[p]);
    always_comb
      assume (!payload_fire[p] || !mark_second
              || (track_state != TRACK_IDLE && !in_track && !track_begins[p]
                  && track_port == PORT_W'(p) && (!first_beat[p] ? second_open : !second_state)));
    always_comb
      assume (!payload_fire[p] || first_beat[p] || !second_open || track_port != PORT_W'(p)
              || mark_second);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beat_count[p] <= '0;
      end else if (payload_fire[p]) begin
        beat_count[p] <= payload_data[p].last ? '0 : beat_count[p] + 1'b1;
      end
    end
  end

  // Second frame, which opens with its first marked beat
  logic second_fire;

  assign second_fire = payload_fire[track_port] && payload_data[track_port].data[MARK_SECOND];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_state    <= 1'b0;
      second_open     <= 1'b0;
      second_slot     <= '0;
      second_addr     <= '0;
      second_length   <= '0;
      second_session  <= '0;
      second_resident <= 1'b0;
    end else begin
      if (second_fire) begin
        second_state  <= 1'b1;
        second_open   <= !payload_data[track_port].last;
        second_length <= second_open ? second_length + 1'b1 : LENGTH_W'(1);
        if (!second_open) begin
          second_slot     <= view_tail[track_port];
          second_addr     <= view_write[track_port];
          second_resident <= 1'b1;
          second_session  <= payload_data[track_port].data[B0_SESSION_LSB+:SESSION_W];
        end
      end
      if (second_resident && view_head_retire[track_port]
          && view_head[track_port] == second_slot) begin
        second_resident <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict contract
  // ---------------------------------------------------------------------------
  // Verdicts of frames come in issue order, which is each port's arrival
  // order, one per cycle. A frame is issued at the earliest in the cycle after
  // its last beat is written (the pipeline takes nine), and at any later cycle
  // when its port waits for credits or its turn. Reports and control ops also
  // pass, with any port and verdict, and carry no frame. A frame with a
  // session of N_SESSIONS or more fails BAD_SESSION, so the tracked frame is
  // approved only with a valid session. Other frames are left free, because
  // the egress reads only the low session bits of any frame.
  assign frame_verdict = verdict_valid && verdict_kind inside {OP_NEW, OP_CANCEL, OP_REPLACE,
                                                               OP_MALFORMED};

  always_comb assume (!frame_verdict || 32'(verdict_port) < N_PORTS);
  always_comb assume (!frame_verdict || waiting_count[verdict_port] != '0);
  always_comb assume (!track_verdict || !verdict_approve || track_session_ok);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_waiting
    assign verdict_for[p] = frame_verdict && verdict_port == PORT_W'(p);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_count[p] <= '0;
      end else begin
        waiting_count[p] <= waiting_count[p] + COUNT_W'(payload_fire[p] && payload_data[p].last)
                          - COUNT_W'(verdict_for[p]);
      end
    end
  end

  assign track_verdict = track_state == TRACK_UNDECIDED && verdict_for[track_port]
                      && track_ahead == '0;

  // ---------------------------------------------------------------------------
  // Session streams
  // ---------------------------------------------------------------------------
  logic [N_SESSIONS-1:0] out_fire;
  logic [N_SESSIONS-1:0] out_first;
  logic [N_SESSIONS-1:0] out_second;
  logic                  track_out;
  logic [    BEAT_W-1:0] out_position;
  logic                  out_last;
  logic [    AXIS_W-1:0] out_data;
  logic [     TID_W-1:0] out_tid;

  assign out_fire = m_tvalid & m_tready;

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_out
    assign out_first[s]  = out_fire[s] && m_tdata[s][MARK_FIRST];
    assign out_second[s] = out_fire[s] && m_tdata[s][MARK_SECOND];
  end

  assign track_out    = out_first[track_session];
  assign out_position = m_tdata[track_session][POSITION_LSB+:BEAT_W];
  assign out_last     = m_tlast[track_session];
  assign out_data     = m_tdata[track_session];
  assign out_tid      = m_tid[track_session];

  // ---------------------------------------------------------------------------
  // Tracked frame
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_state      <= TRACK_IDLE;
      track_port       <= '0;
      track_session    <= '0;
      track_session_ok <= 1'b0;
      track_length     <= '0;
      track_ahead      <= '0;
      track_sent       <= '0;
      track_recorded   <= 1'b0;
      track_index      <= '0;
      track_data       <= '0;
      track_approved   <= 1'b0;
      track_slot       <= '0;
      track_addr       <= '0;
      track_resident   <= 1'b0;
    end else begin
      if (track_resident && view_head_retire[track_port] && view_head[track_port] == track_slot) begin
        track_resident <= 1'b0;
      end
      case (track_state)
        TRACK_IDLE: begin
          for (int p = 0; p < N_PORTS; p++) begin
            if (track_begins[p]) begin
              logic [7:0] session_byte;
              session_byte = payload_data[p].data[B0_SESSION_LSB+:8];
              track_state      <= payload_data[p].last ? TRACK_UNDECIDED : TRACK_ARRIVING;
              track_port       <= PORT_W'(p);
              track_session    <= session_byte[SESSION_W-1:0];
              track_session_ok <= session_byte < 8'(N_SESSIONS);
              track_length     <= LENGTH_W'(1);
              track_ahead      <= waiting_count[p] - COUNT_W'(verdict_for[p]);
              track_recorded   <= pick_beat;
              track_index      <= '0;
              track_data       <= payload_data[p].data;
              track_slot       <= view_tail[p];
              track_addr       <= view_write[p];
              track_resident   <= 1'b1;
            end
          end
        end
        TRACK_ARRIVING: begin
          if (verdict_for[track_port]) track_ahead <= track_ahead - 1'b1;
          if (track_fire) begin
            track_length <= track_length + 1'b1;
            if (payload_data[track_port].last) track_state <= TRACK_UNDECIDED;
            if (!track_recorded && pick_beat) begin
              track_recorded <= 1'b1;
              track_index    <= BEAT_W'(track_length);
              track_data     <= payload_data[track_port].data;
            end
          end
        end
        TRACK_UNDECIDED: begin
          if (track_verdict) begin
            track_state    <= verdict_approve ? TRACK_QUEUED : TRACK_DONE;
            track_approved <= verdict_approve;
          end else if (verdict_for[track_port]) begin
            track_ahead <= track_ahead - 1'b1;
          end
        end
        TRACK_QUEUED, TRACK_SENDING: begin
          if (track_out) begin
            track_sent  <= track_sent + 1'b1;
            track_state <= (track_sent == track_length - 1'b1) ? TRACK_DONE : TRACK_SENDING;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Buffer layout, lane and owner state, output buffer contents and markers
  // as the unit holds them in every reachable state, proved with the
  // properties
  localparam int unsigned LANES = 2;
  localparam int unsigned SOURCES = N_PORTS * LANES;

  typedef struct packed {
    logic              generated;
    logic [TID_W-1:0]  tid;
    logic              last;
    logic [AXIS_W-1:0] data;
  } session_beat_t;

  logic          [   N_PORTS-1:0][   LANES-1:0]                lane_busy_view;
  logic          [   N_PORTS-1:0][   LANES-1:0][SESSION_W-1:0] lane_session_view;
  logic          [   N_PORTS-1:0][LENGTH_W-1:0]                taken_view;
  logic          [   N_PORTS-1:0]                              second_in_lane;
  logic          [N_SESSIONS-1:0]                              main_valid;
  logic          [N_SESSIONS-1:0]                              skid_valid;
  session_beat_t [N_SESSIONS-1:0]                              main_beat;
  session_beat_t [N_SESSIONS-1:0]                              skid_beat;
  logic          [N_SESSIONS-1:0]                              busy_view;
  logic          [N_SESSIONS-1:0][ SOURCES-1:0]                owner_view;
  logic                                                        track_pending;
  logic          [N_SESSIONS-1:0]                              held_first;
  logic                                                        track_taken_all;
  logic          [  LENGTH_W-1:0]                              track_taken;

  assign track_pending = track_state inside {TRACK_ARRIVING, TRACK_UNDECIDED, TRACK_QUEUED,
                                             TRACK_SENDING};
  assign track_taken = taken_view[track_port];
  assign track_taken_all = track_taken == track_length;

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session_view
    logic [LENGTH_W-1:0] marked;
    logic                main_first;
    logic                skid_first;
    logic [LENGTH_W-1:0] skid_expected;

    assign main_valid[s] = dut.g_session[s].u_out_buffer.main_valid;
    assign skid_valid[s] = dut.g_session[s].u_out_buffer.skid_valid;
    assign main_beat[s] = dut.g_session[s].u_out_buffer.main_data;
    assign skid_beat[s] = dut.g_session[s].u_out_buffer.skid_data;
    assign busy_view[s] = dut.g_session[s].busy_q;
    assign owner_view[s] = dut.g_session[s].owner_q;
    assign main_first = main_valid[s] && main_beat[s].data[MARK_FIRST];
    assign skid_first = skid_valid[s] && skid_beat[s].data[MARK_FIRST];
    assign marked = LENGTH_W'(main_first) + LENGTH_W'(skid_first);
    assign held_first[s] = marked != '0;
    assign skid_expected = track_sent + LENGTH_W'(main_first);

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        // Verdicts here are never generated, so the generator source stays
        // idle
        h_gen_idle :
        assert (dut.gen_count[s] == '0 && !dut.gen_busy_q[s] && !gen_credit[s]
                && !(main_valid[s] && main_beat[s].generated)
                && !(skid_valid[s] && skid_beat[s].generated));
        h_skid : assert (!skid_valid[s] || main_valid[s]);
        h_owner_one :
        assert (!busy_view[s] || (owner_view[s] != '0
                                  && (owner_view[s] & (owner_view[s] - 1'b1)) == '0));

        // Beats of the tracked frame in flight, in order behind the beats
        // already out
        h_marked_session :
        assert (marked == '0 || (SESSION_W'(s) == track_session
                                 && track_state inside {TRACK_QUEUED, TRACK_SENDING}));
        h_marked_count :
        assert (SESSION_W'(s) != track_session
                || !(track_state inside {TRACK_QUEUED, TRACK_SENDING})
                || (track_taken >= track_sent && track_taken - track_sent == marked));
        h_main_position :
        assert (!main_first || (main_beat[s].data[POSITION_LSB+:BEAT_W] == BEAT_W'(track_sent)
                                && main_beat[s].tid == TID_W'(track_port)
                                && main_beat[s].last == (track_sent == track_length - 1'b1)));
        h_skid_position :
        assert (!skid_first || (skid_beat[s].data[POSITION_LSB+:BEAT_W] == BEAT_W'(skid_expected)
                                && skid_beat[s].tid == TID_W'(track_port)
                                && skid_beat[s].last == (skid_expected == track_length - 1'b1)));
        h_sending_main :
        assert (!(track_state == TRACK_SENDING && SESSION_W'(s) == track_session && main_valid[s])
                || main_first);
        h_after_last :
        assert (!(main_first && skid_valid[s] && !skid_first) || track_sent == track_length - 1'b1);
        h_before_first :
        assert (!(main_valid[s] && !main_first && skid_first)
                || (track_sent == '0 && track_state == TRACK_QUEUED));

        // The second frame of the port waits behind the tracked one
        h_second_main :
        assert (!(main_valid[s] && main_beat[s].data[MARK_SECOND] && track_pending
                  && SESSION_W'(s) == track_session));
        h_second_skid :
        assert (!(skid_valid[s] && skid_beat[s].data[MARK_SECOND] && track_pending
                  && SESSION_W'(s) == track_session)
                || (main_first && track_sent == track_length - 1'b1));
        h_second_known :
        assert (!((main_valid[s] && main_beat[s].data[MARK_SECOND])
                  || (skid_valid[s] && skid_beat[s].data[MARK_SECOND]))
                || (second_state && SESSION_W'(s) == second_session));
        h_second_skid_marks :
        assert (!(skid_valid[s] && skid_beat[s].data[MARK_SECOND] && skid_beat[s].data[MARK_FIRST]));
        h_second_main_marks :
        assert (!(main_valid[s] && main_beat[s].data[MARK_SECOND] && main_beat[s].data[MARK_FIRST]));
      end
    end

    if (JOB == JOB_DATA) begin : g_data_flight
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_main_data :
          assert (!main_first || !track_recorded || BEAT_W'(track_sent) != track_index
                  || main_beat[s].data == track_data);
          h_skid_data :
          assert (!skid_first || !track_recorded || BEAT_W'(skid_expected) != track_index
                  || skid_beat[s].data == track_data);
        end
      end
    end

    for (genvar p = 0; p < N_PORTS; p++) begin : g_source
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        always_ff @(posedge clk) begin
          if (started && rst_n) begin
            // A session owns exactly the busy lanes of its frames
            h_owner_lane :
            assert ((busy_view[s] && owner_view[s][p*LANES+l])
                    == (lane_busy_view[p][l] && lane_session_view[p][l] == SESSION_W'(s)));
          end
        end
      end
    end
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_view
    logic [  SLOT_PTR_W-1:0]                   head;
    logic [  SLOT_PTR_W-1:0]                   dispatch;
    logic [  SLOT_PTR_W-1:0]                   decide;
    logic [  SLOT_PTR_W-1:0]                   tail;
    logic [  BEAT_PTR_W-1:0]                   free;
    logic [  BEAT_PTR_W-1:0]                   write;
    logic [  BEAT_PTR_W-1:0]                   dispatch_addr;
    logic                                      open;
    logic [      BEAT_W-1:0]                   open_position;
    logic [ FRAME_SLOTS-1:0]                   retired;
    logic [  SLOT_PTR_W-1:0]                   held;
    logic [  SLOT_PTR_W-1:0]                   decided;
    logic [  SLOT_PTR_W-1:0]                   dispatched;
    logic [  BEAT_PTR_W-1:0]                   used;
    logic [ FRAME_SLOTS-1:0][      BEAT_W-1:0] last;
    logic [ FRAME_SLOTS-1:0][   SESSION_W-1:0] session;
    logic [ FRAME_SLOTS-1:0]                   approve;
    logic [   FRAME_SLOTS:0][  BEAT_PTR_W-1:0] frame_addr;
    logic [BUFFER_BEATS-1:0][      AXIS_W-1:0] beats;
    logic [       LANES-1:0]                   busy;
    logic [       LANES-1:0][SLOT_INDEX_W-1:0] lane_slot;
    logic [       LANES-1:0][  BEAT_PTR_W-1:0] lane_addr;
    logic [       LANES-1:0][      BEAT_W-1:0] lane_position;
    logic [       LANES-1:0][      BEAT_W-1:0] lane_end;
    logic [       LANES-1:0][  SLOT_PTR_W-1:0] lane_offset;
    logic                                      tracked_port;
    logic [  SLOT_PTR_W-1:0]                   track_offset;
    logic [SLOT_INDEX_W-1:0]                   track_index_slot;
    logic [  SLOT_PTR_W-1:0]                   second_offset;
    logic [SLOT_INDEX_W-1:0]                   second_index_slot;
    logic [       LANES-1:0]                   track_lane;
    logic [       LANES-1:0]                   second_lane;

    assign head          = dut.g_port[p].u_port.head_ptr;
    assign dispatch      = dut.g_port[p].u_port.dispatch_ptr;
    assign decide        = dut.g_port[p].u_port.decide_ptr;
    assign tail          = dut.g_port[p].u_port.tail_ptr;
    assign free          = dut.g_port[p].u_port.free_ptr;
    assign write         = dut.g_port[p].u_port.write_ptr;
    assign dispatch_addr = dut.g_port[p].u_port.dispatch_addr;
    assign open          = dut.g_port[p].u_port.open;
    assign open_position = dut.g_port[p].u_port.open_position;
    assign retired       = dut.g_port[p].u_port.slot_retired;
    assign busy          = dut.g_port[p].u_port.lane_busy;
    assign lane_slot     = dut.g_port[p].u_port.lane_slot;
    assign lane_addr     = dut.g_port[p].u_port.lane_addr;
    assign lane_position = dut.g_port[p].u_port.lane_position;
    assign lane_end      = dut.g_port[p].u_port.lane_end;

    assign held          = tail - head;
    assign decided       = decide - head;
    assign dispatched    = dispatch - head;
    assign used          = write - free;

    logic [SLOT_PTR_W-1:0] undecided;
    logic [SLOT_PTR_W-1:0] track_undecided_offset;

    assign undecided = tail - decide;
    assign track_undecided_offset = track_slot - decide;

    for (genvar i = 0; i < FRAME_SLOTS; i++) begin : g_slot
      assign last[i]    = dut.g_port[p].u_port.u_slot_last.mem[i];
      assign session[i] = dut.g_port[p].u_port.u_slot_session.mem[i];
      assign approve[i] = dut.g_port[p].u_port.u_slot_approve.mem[i];
    end

    for (genvar a = 0; a < BUFFER_BEATS; a++) begin : g_beat
      assign beats[a] = dut.g_port[p].u_port.u_beats.mem[a];
    end

    // Start address of each held frame, counted from the head, and the
    // beats held without wrapping
    logic [7:0] held_beats;

    always_comb begin
      held_beats = open ? 8'(open_position) : '0;
      for (int k = 0; k < FRAME_SLOTS; k++) begin
        if (SLOT_PTR_W'(k) < held)
          held_beats = held_beats + 8'(last[SLOT_INDEX_W'(head)+SLOT_INDEX_W'(k)]) + 1'b1;
      end
    end

    always_comb begin
      frame_addr[0] = free;
      for (int k = 0; k < FRAME_SLOTS; k++) begin
        frame_addr[k+1] = frame_addr[k]
                        + BEAT_PTR_W'(last[SLOT_INDEX_W'(head)+SLOT_INDEX_W'(k)]) + 1'b1;
      end
    end

    function automatic logic [BEAT_PTR_W-1:0] addr_at(input logic [SLOT_PTR_W-1:0] offset);
      logic [BEAT_PTR_W-1:0] addr;
      addr = frame_addr[0];
      for (int k = 0; k <= FRAME_SLOTS; k++) begin
        if (32'(offset) == k) addr = frame_addr[k];
      end
      return addr;
    endfunction

    assign tracked_port      = track_port == PORT_W'(p);
    assign track_offset      = track_slot - head;
    assign track_index_slot  = SLOT_INDEX_W'(track_slot);
    assign second_offset     = second_slot - head;
    assign second_index_slot = SLOT_INDEX_W'(second_slot);

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign lane_offset[l] = SLOT_PTR_W'(SLOT_INDEX_W'(lane_slot[l] - SLOT_INDEX_W'(head)));
      assign lane_busy_view[p][l] = busy[l];
      assign lane_session_view[p][l] = session[lane_slot[l]];
      assign track_lane[l] = busy[l] && tracked_port && track_resident
                          && lane_slot[l] == track_index_slot;
      assign second_lane[l] = busy[l] && tracked_port && second_resident
                           && lane_slot[l] == second_index_slot;

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_lane_dispatched : assert (!busy[l] || lane_offset[l] < dispatched);
          h_lane_retired : assert (!busy[l] || !retired[lane_slot[l]]);
          h_lane_approved : assert (!busy[l] || approve[lane_slot[l]]);
          h_lane_end : assert (!busy[l] || lane_end[l] == last[lane_slot[l]]);
          h_lane_position :
          assert (!busy[l] || (lane_position[l] != '0 && lane_position[l] <= lane_end[l]));
          h_lane_addr :
          assert (!busy[l] || lane_addr[l] == addr_at(
              lane_offset[l]
          ) + BEAT_PTR_W'(lane_position[l]));
        end
      end
    end

    // Beats of the tracked frame written to its session
    always_comb begin
      if (!tracked_port || !track_approved) taken_view[p] = '0;
      else if (!track_resident) taken_view[p] = track_length;
      else if (track_offset >= dispatched) taken_view[p] = '0;
      else if (track_lane[0]) taken_view[p] = LENGTH_W'(lane_position[0]);
      else if (track_lane[1]) taken_view[p] = LENGTH_W'(lane_position[1]);
      else taken_view[p] = track_length;
    end

    assign second_in_lane[p] = second_lane != '0;

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        // Pointers and the frame layout
        h_held : assert (held <= SLOT_PTR_W'(FRAME_SLOTS));
        h_decided : assert (decided <= held);
        h_dispatched : assert (dispatched <= decided);
        h_open_position : assert (!open || open_position != '0);
        h_open_room : assert (!open || held < SLOT_PTR_W'(FRAME_SLOTS));
        h_used : assert (used <= BEAT_PTR_W'(BUFFER_BEATS) && held_beats == 8'(used));
        h_write : assert (write == addr_at(held) + (open ? BEAT_PTR_W'(open_position) : '0));
        h_dispatch_addr : assert (dispatch_addr == addr_at(dispatched));
        h_closed_flag : assert (dut.g_port[p].u_port.dispatch_closed == (dispatch != tail));
        h_undecided_flag : assert (dut.g_port[p].u_port.dispatch_undecided == (dispatch == decide));
        h_session_q :
        assert (!(dispatch != tail || open) || dut.g_port[p].u_port.dispatch_session_q
                                               == (N_SESSIONS'(1) << session[SLOT_INDEX_W'(dispatch)]));
        h_approve_q :
        assert (dispatch == decide
                || dut.g_port[p].u_port.dispatch_approve_q == approve[SLOT_INDEX_W'(dispatch)]);
        h_lanes_differ : assert (!(busy[0] && busy[1] && lane_slot[0] == lane_slot[1]));

        // Harness counts
        h_waiting : assert (waiting_count[p] == COUNT_W'(undecided));
        h_beat_count : assert (beat_count[p] == (open ? open_position : '0));
      end
    end

    for (genvar i = 0; i < FRAME_SLOTS; i++) begin : g_retired
      logic [SLOT_PTR_W-1:0] offset;
      logic                  in_lane;

      assign offset = SLOT_PTR_W'(SLOT_INDEX_W'(SLOT_INDEX_W'(i) - SLOT_INDEX_W'(head)));
      assign in_lane = (busy[0] && lane_slot[0] == SLOT_INDEX_W'(i))
                    || (busy[1] && lane_slot[1] == SLOT_INDEX_W'(i));

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_retired_done : assert (offset >= dispatched || retired[i] == !in_lane);
          h_retired_held :
          assert (offset < dispatched || !(offset < held || (open && offset == held)) || !retired[i]);
        end
      end
    end

    // Markers in the live part of the buffer
    for (genvar a = 0; a < BUFFER_BEATS; a++) begin : g_mark
      logic [BEAT_INDEX_W-1:0] offset;
      logic [BEAT_INDEX_W-1:0] track_position;
      logic [BEAT_INDEX_W-1:0] second_position;
      logic                    live;
      logic                    in_track;
      logic                    in_second;

      assign offset = BEAT_INDEX_W'(a) - BEAT_INDEX_W'(free);
      assign track_position = BEAT_INDEX_W'(a) - BEAT_INDEX_W'(track_addr);
      assign second_position = BEAT_INDEX_W'(a) - BEAT_INDEX_W'(second_addr);
      assign live = BEAT_PTR_W'(offset) < used;
      assign in_track = tracked_port && track_resident && LENGTH_W'(track_position) < track_length;
      assign in_second = tracked_port && second_resident
                      && LENGTH_W'(second_position) < second_length;

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_mark_first : assert (!live || beats[a][MARK_FIRST] == in_track);
          h_mark_position :
          assert (!live || !in_track || beats[a][POSITION_LSB+:BEAT_W] == BEAT_W'(track_position));
          h_mark_second : assert (!live || beats[a][MARK_SECOND] == in_second);
        end
      end

      if (JOB == JOB_DATA) begin : g_data_mark
        always_ff @(posedge clk) begin
          if (started && rst_n) begin
            h_mark_data :
            assert (!live || !in_track || !track_recorded || BEAT_W'(track_position) != track_index
                    || beats[a] == track_data);
          end
        end
      end
    end

    // Tracked and second frames in the buffer
    always_ff @(posedge clk) begin
      if (started && rst_n && tracked_port) begin
        h_track_state : assert (track_state <= TRACK_DONE);
        h_track_recorded : assert (!track_recorded || LENGTH_W'(track_index) < track_length);
        h_track_idle : assert (track_state != TRACK_IDLE || (!track_resident && !second_state));
        h_track_arriving :
        assert (track_state != TRACK_ARRIVING
                || (track_resident && open && track_slot == tail
                    && LENGTH_W'(open_position) == track_length
                    && write == track_addr + BEAT_PTR_W'(track_length)
                    && track_ahead == COUNT_W'(undecided) && !second_state
                    && session[track_index_slot] == track_session));
        h_track_closed :
        assert (!track_resident || track_state == TRACK_ARRIVING
                || (track_offset < held && track_addr == addr_at(
            track_offset
        ) && last[track_index_slot] == BEAT_W'(track_length - 1'b1) &&
            session[track_index_slot] == track_session));
        h_track_length :
        assert (track_state == TRACK_IDLE
                || (track_length != '0 && track_length <= LENGTH_W'(BEATS_LONG)));
        h_track_undecided :
        assert (track_state != TRACK_UNDECIDED
                || (track_resident && track_offset >= decided
                    && COUNT_W'(track_undecided_offset) == track_ahead));
        h_track_decided :
        assert (!track_resident || !(track_state inside {TRACK_QUEUED, TRACK_SENDING, TRACK_DONE})
                || (track_offset < decided && approve[track_index_slot] == track_approved));
        h_track_live_approved :
        assert (!(track_state inside {TRACK_QUEUED, TRACK_SENDING}) || track_approved);
        h_track_sent :
        assert (!(track_state inside {TRACK_QUEUED, TRACK_SENDING})
                || (track_sent < track_length
                    && (track_state == TRACK_SENDING) == (track_sent != '0)));
        h_track_fresh :
        assert (!(track_state inside {TRACK_IDLE, TRACK_ARRIVING, TRACK_UNDECIDED})
                || (!track_approved && track_sent == '0));
        h_track_done :
        assert (track_state != TRACK_DONE
                || track_sent == (track_approved ? track_length : LENGTH_W'(0)));
        h_track_done_taken :
        assert (track_state != TRACK_DONE || !track_approved || track_taken_all);
        h_track_rejected : assert (track_approved || track_lane == '0);
        h_track_lane_dispatched : assert (track_lane == '0 || track_offset < dispatched);

        // The second frame follows the tracked one
        h_second_after :
        assert (!second_resident || !track_resident || (second_offset > track_offset
                                                         && second_offset < held + SLOT_PTR_W'(open)));
        h_second_resident :
        assert (!second_resident || (second_offset < held + SLOT_PTR_W'(open)
                                     && second_addr == addr_at(
            second_offset
        ) && session[second_index_slot] == second_session));
        h_second_open_tail :
        assert (!second_open || (second_resident && open && second_slot == tail
                                 && LENGTH_W'(open_position) == second_length
                                 && write == second_addr + BEAT_PTR_W'(second_length)));
        h_second_closed :
        assert (!second_resident || second_open
                || last[second_index_slot] == BEAT_W'(second_length - 1'b1));
        h_second_where :
        assert (!second_resident
                || (second_open ? (open && second_slot == tail) : second_offset < held));
        h_second_state : assert (second_state || (!second_resident && !second_open));
        h_second_length :
        assert (!second_state || (second_length != '0 && second_length <= LENGTH_W'(BEATS_LONG)));
        h_second_waits :
        assert (!(second_in_lane[p] && track_pending && second_session == track_session)
                || (track_approved && track_taken_all));
        h_second_undispatched :
        assert (!second_resident || !track_resident || track_offset < dispatched
                || second_offset >= dispatched);
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic track_live;

  assign track_live = track_state inside {TRACK_QUEUED, TRACK_SENDING};

  a_closed_in_reset :
  assert property (@(posedge clk) rst_n || m_tvalid == '0);

  if (JOB != JOB_DATA) begin : g_order
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_waiting_bound : assert (waiting_count[p] <= COUNT_W'(FRAME_SLOTS));
        end
      end
    end

    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          // A beat of the tracked frame leaves only on its session, after
          // its approval and before its last beat has left, so a rejected
          // frame never leaves and an approved one leaves at most once
          a_track_session : assert (!out_first[s] || SESSION_W'(s) == track_session);
          a_track_approved : assert (!out_first[s] || track_live);

          // The later frame of the port does not pass the tracked frame on
          // its session
          a_port_order :
          assert (!out_second[s] || !(track_session == SESSION_W'(s) && track_pending));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        // Its beats leave in order with its port, and its last beat ends
        // the message
        a_track_tid : assert (!track_out || out_tid == TID_W'(track_port));
        a_track_position : assert (!track_out || out_position == BEAT_W'(track_sent));
        a_track_last : assert (!track_out || out_last == (track_sent == track_length - 1'b1));

        // Once started, its session carries nothing else until its end
        a_track_whole :
        assert (!(track_state == TRACK_SENDING && out_fire[track_session]) || track_out);

        // Until its last beat has left, it is held in its port buffer or
        // in the output buffer of its session
        a_track_held : assert (!track_live || track_resident || held_first[track_session]);
      end
    end
  end

  // Reachability, checked in cover mode
  if (JOB == JOB_ORDER) begin : g_reach
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        c_track_left : cover (track_state == TRACK_DONE && track_approved && track_length == 4'd8);
        c_track_dropped : cover (track_state == TRACK_DONE && !track_approved && second_state);
        c_second_after :
        cover (out_second[track_session] && track_state == TRACK_DONE && track_approved);
        c_both_lanes : cover (dut.g_port[0].u_port.lane_busy == '1 && track_live);
      end
    end
  end

  if (JOB == JOB_DATA) begin : g_data
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        // Every beat of the tracked frame leaves as it came in
        a_track_data :
        assert (!track_out || !track_recorded || track_sent != LENGTH_W'(track_index)
                || out_data == track_data);
      end
    end
  end

endmodule
