// =============================================================================
// pbr_egress_gen_formal.sv : egress generated-cancel order and framing harness
// =============================================================================

module pbr_egress_gen_formal
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 8,
    // Order (0), beats (1) or generator alone (2). The order job fixes every
    // data bit that the switch does not read and marks the tracked cancel in
    // its client order ID. The beats job follows one cancel with free fields
    // through idle ports. The generator job is the order job with idle ports
    // and strengthening invariants, for an unbounded proof.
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
    input logic                   verdict_generated,
    input logic  [ SESSION_W-1:0] verdict_session,
    input side_e                  verdict_side,
    input logic  [ ACCOUNT_W-1:0] verdict_account,
    input logic  [  TRADER_W-1:0] verdict_trader,
    input logic  [     KEY_W-1:0] verdict_sym_key,
    input logic  [    COID_W-1:0] verdict_coid,
    input logic  [N_SESSIONS-1:0] m_tready,
    // Choice of the tracked generated cancel
    input logic                   pick
);

  localparam int unsigned JOB_ORDER = 0;
  localparam int unsigned JOB_BEATS = 1;
  localparam int unsigned JOB_ALONE = 2;
  localparam int unsigned MARK_BIT = B2_COID_LSB;

  localparam int unsigned FRAME_SLOTS = BUFFER_BEATS / BEATS_SHORT;
  localparam int unsigned COUNT_W = $clog2(FRAME_SLOTS + GEN_FIFO_DEPTH + 4) + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_LONG);
  localparam int unsigned GEN_BEAT_W = $clog2(BEATS_SHORT);
  localparam int unsigned GEN_COUNT_W = $clog2(GEN_FIFO_DEPTH + 1);
  localparam int unsigned GEN_INDEX_W = $clog2(GEN_FIFO_DEPTH);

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

  always_comb begin
    verdict_data           = '0;
    verdict_data.kind      = op_kind_e'(verdict_kind);
    verdict_data.port      = verdict_port;
    verdict_data.approve   = verdict_approve;
    verdict_data.generated = verdict_generated;
    verdict_data.session   = verdict_session;
    verdict_data.side      = verdict_side;
    verdict_data.account   = verdict_account;
    verdict_data.trader    = verdict_trader;
    verdict_data.sym_key   = verdict_sym_key;
    verdict_data.coid      = verdict_coid;
  end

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
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // ---------------------------------------------------------------------------
  // Frames in
  // ---------------------------------------------------------------------------
  // Strategy frames keep flags bit 7 clear, which is how a generated cancel
  // is told apart on the session stream
  logic [N_PORTS-1:0]                payload_fire;
  logic [N_PORTS-1:0][   BEAT_W-1:0] beat_count;
  logic [N_PORTS-1:0][  COUNT_W-1:0] waiting_count;
  logic                              frame_verdict;
  logic [N_PORTS-1:0]                verdict_for;
  logic [N_PORTS-1:0][SESSION_W-1:0] front_session;

  assign payload_fire = payload_valid & payload_ready;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_in
    always_comb
      assume (!(payload_fire[p] && beat_count[p] == BEAT_W'(BEATS_LONG - 1)
                          && !payload_data[p].last));
    always_comb
      assume (!(payload_fire[p] && beat_count[p] == '0
                          && payload_data[p].data[B0_FLAGS_LSB+FLAG_GENERATED]));

    assign verdict_for[p] = frame_verdict && verdict_port == PORT_W'(p);

    // Sessions of the closed frames waiting for their verdicts, oldest first.
    // The switch routes by the low bits of the session field.
    logic [SESSION_W-1:0] open_session;
    logic [SESSION_W-1:0] arriving_session;
    logic [SESSION_W-1:0] waiting_session  [FRAME_SLOTS+1];
    logic                 push;
    logic                 pop;

    assign arriving_session = beat_count[p] == '0 ?
        payload_data[p].data[B0_SESSION_LSB+:SESSION_W] : open_session;
    assign push = payload_fire[p] && payload_data[p].last;
    assign pop = verdict_for[p];
    assign front_session[p] = waiting_session[0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beat_count[p]    <= '0;
        waiting_count[p] <= '0;
        open_session     <= '0;
      end else begin
        if (payload_fire[p]) begin
          beat_count[p] <= payload_data[p].last ? '0 : beat_count[p] + 1'b1;
          open_session  <= arriving_session;
        end
        if (pop) begin
          for (int slot = 0; slot < FRAME_SLOTS; slot++) begin
            waiting_session[slot] <= waiting_session[slot+1];
          end
        end
        if (push) begin
          for (int slot = 0; slot <= FRAME_SLOTS; slot++) begin
            if (32'(waiting_count[p]) - 32'(pop) == slot) waiting_session[slot] <= arriving_session;
          end
        end
        waiting_count[p] <= waiting_count[p] + COUNT_W'(push) - COUNT_W'(pop);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict contract
  // ---------------------------------------------------------------------------
  // Frame verdicts come in each port's arrival order. A generated cancel is a
  // cancel of a valid port and session, and an approved one has room, which
  // the hierarchy engine's credits guarantee: approved cancels of a session
  // less its credit pulses stay within the FIFO depth.
  logic                                  approved_generated;
  logic [N_SESSIONS-1:0][   COUNT_W-1:0] uncredited;
  logic [N_SESSIONS-1:0][   COUNT_W-1:0] gen_unsent;
  logic [N_SESSIONS-1:0]                 out_fire;
  logic [N_SESSIONS-1:0]                 in_message;
  logic [N_SESSIONS-1:0]                 message_start;
  logic [N_SESSIONS-1:0]                 gen_start;
  logic [N_SESSIONS-1:0]                 in_generated;
  logic [N_SESSIONS-1:0][   COUNT_W-1:0] gen_ungranted;
  logic [N_SESSIONS-1:0]                 gen_ended;
  logic [N_SESSIONS-1:0][GEN_BEAT_W-1:0] out_count;

  assign frame_verdict = verdict_valid && !verdict_generated
                      && verdict_kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED};
  assign approved_generated = verdict_valid && verdict_generated && verdict_approve;

  always_comb assume (!frame_verdict || 32'(verdict_port) < N_PORTS);
  always_comb assume (!frame_verdict || waiting_count[verdict_port] != '0);
  always_comb
    assume (!(verdict_valid && verdict_generated)
            || (verdict_kind == OP_CANCEL && 32'(verdict_port) < N_PORTS
                && 32'(verdict_session) < N_SESSIONS));
  always_comb
    assume (!approved_generated || uncredited[verdict_session] < COUNT_W'(GEN_FIFO_DEPTH));

  // ---------------------------------------------------------------------------
  // Session streams
  // ---------------------------------------------------------------------------
  assign out_fire      = m_tvalid & m_tready;
  assign message_start = out_fire & ~in_message;

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_stream
    logic push;

    assign gen_start[s] = message_start[s] && m_tdata[s][B0_FLAGS_LSB+FLAG_GENERATED];
    assign push = approved_generated && verdict_session == SESSION_W'(s);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_message[s]   <= 1'b0;
        in_generated[s] <= 1'b0;
        uncredited[s]   <= '0;
        gen_unsent[s]   <= '0;
        gen_ungranted[s] <= '0;
        gen_ended[s]    <= 1'b0;
        out_count[s]    <= '0;
      end else begin
        if (out_fire[s]) out_count[s] <= m_tlast[s] ? '0 : out_count[s] + 1'b1;
        gen_ended[s] <= out_fire[s] && m_tlast[s] && (in_generated[s] || gen_start[s]);
        gen_ungranted[s] <= gen_ungranted[s] + COUNT_W'(push) - COUNT_W'(dut.gen_grant[s]);
        if (out_fire[s]) begin
          in_message[s] <= !m_tlast[s];
          in_generated[s] <= message_start[s] ? gen_start[s] && !m_tlast[s] :
                                                in_generated[s] && !m_tlast[s];
        end
        uncredited[s] <= uncredited[s] + COUNT_W'(push) - COUNT_W'(gen_credit[s]);
        gen_unsent[s] <= gen_unsent[s] + COUNT_W'(push) - COUNT_W'(gen_start[s]);
      end
    end
  end

  // Approved frames per port and session not yet started on the stream, and
  // per port not yet granted on any session
  logic [N_PORTS-1:0][N_SESSIONS-1:0][COUNT_W-1:0] frames_unsent;
  logic [N_PORTS-1:0][   COUNT_W-1:0]              frames_ungranted;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_frames
    logic [N_SESSIONS-1:0] start_here;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frames_ungranted[p] <= '0;
      end else begin
        frames_ungranted[p] <= frames_ungranted[p]
                             + COUNT_W'(verdict_for[p] && verdict_approve)
                             - COUNT_W'(dut.start[p]);
      end
    end

    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
      assign start_here[s] = message_start[s] && !gen_start[s] && m_tid[s] == TID_W'(p);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          frames_unsent[p][s] <= '0;
        end else begin
          frames_unsent[p][s] <= frames_unsent[p][s]
                               + COUNT_W'(verdict_for[p] && verdict_approve
                                          && front_session[p] == SESSION_W'(s))
                               - COUNT_W'(start_here[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked generated cancel
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_QUEUED,
    TRACK_SENDING,
    TRACK_DONE
  } track_e;

  track_e                    track_state;
  logic     [ SESSION_W-1:0] track_session;
  logic     [    PORT_W-1:0] track_port;
  verdict_t                  track_verdict;
  logic     [   COUNT_W-1:0] track_ahead;
  logic     [   COUNT_W-1:0] track_older;
  logic     [   COUNT_W-1:0] track_ungranted;
  logic     [   COUNT_W-1:0] track_grants_ahead;
  logic                      track_granted;
  logic                      track_had_older;
  logic                      track_had_ungranted;
  logic     [GEN_BEAT_W-1:0] track_sent;
  logic                      track_out;
  logic                      track_begins;

  function automatic logic [AXIS_W-1:0] expected_beat(input verdict_t v,
                                                      input logic [GEN_BEAT_W-1:0] index);
    logic [AXIS_W-1:0] beat;
    beat = '0;
    if (index == 0) begin
      beat[7:0]   = MSG_CANCEL;
      beat[15:8]  = 8'(v.session);
      beat[23:16] = 8'(v.side);
      beat[31:24] = 8'h80;
      beat[47:32] = 16'(v.account);
      beat[63:48] = 16'(v.trader);
    end else if (index == 1) begin
      beat = v.sym_key;
    end else if (index == 2) begin
      beat[31:0] = v.coid;
    end
    return beat;
  endfunction

  assign track_begins = track_state == TRACK_IDLE && approved_generated && pick;
  assign track_out = track_state == TRACK_SENDING ? out_fire[track_session] :
                     track_state == TRACK_QUEUED && gen_start[track_session] && track_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_state         <= TRACK_IDLE;
      track_session       <= '0;
      track_port          <= '0;
      track_verdict       <= '0;
      track_ahead         <= '0;
      track_older         <= '0;
      track_ungranted     <= '0;
      track_sent          <= '0;
      track_grants_ahead  <= '0;
      track_granted       <= 1'b0;
      track_had_older     <= 1'b0;
      track_had_ungranted <= 1'b0;
    end else begin
      case (track_state)
        TRACK_IDLE: begin
          if (track_begins) begin
            track_state <= TRACK_QUEUED;
            track_session <= verdict_session;
            track_port <= verdict_port;
            track_verdict <= verdict_data;
            track_ahead <= gen_unsent[verdict_session] - COUNT_W'(gen_start[verdict_session]);
            track_older     <= frames_unsent[verdict_port][verdict_session]
                             - COUNT_W'(message_start[verdict_session] && !gen_start[verdict_session]
                                        && m_tid[verdict_session] == TID_W'(verdict_port));
            track_ungranted <= frames_ungranted[verdict_port] - COUNT_W'(dut.start[verdict_port]);
            track_grants_ahead <= gen_ungranted[verdict_session]
                                - COUNT_W'(dut.gen_grant[verdict_session]);
            track_granted <= 1'b0;
            track_had_older <= frames_unsent[verdict_port][verdict_session] != '0;
            track_had_ungranted <= frames_ungranted[verdict_port] != '0;
          end
        end
        TRACK_QUEUED: begin
          if (gen_start[track_session] && track_ahead != '0) track_ahead <= track_ahead - 1'b1;
          if (message_start[track_session] && !gen_start[track_session]
              && m_tid[track_session] == TID_W'(track_port) && track_older != '0) begin
            track_older <= track_older - 1'b1;
          end
          if (dut.start[track_port] && track_ungranted != '0) begin
            track_ungranted <= track_ungranted - 1'b1;
          end
          if (dut.gen_grant[track_session]) begin
            if (track_grants_ahead != '0) track_grants_ahead <= track_grants_ahead - 1'b1;
            else track_granted <= 1'b1;
          end
          if (track_out) begin
            track_state <= TRACK_SENDING;
            track_sent  <= GEN_BEAT_W'(1);
          end
        end
        TRACK_SENDING: begin
          if (track_out) begin
            track_sent <= track_sent + 1'b1;
            if (track_sent == GEN_BEAT_W'(BEATS_SHORT - 1)) track_state <= TRACK_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Inputs of each job
  if (JOB != JOB_BEATS) begin : g_order_inputs
    // Only the session field and the flag of a first beat are free, and
    // only the tracked cancel carries the mark
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_comb
        assume (!payload_valid[p]
                || (payload_data[p].data & ~(AXIS_W'(8'hFF) << B0_SESSION_LSB)) == '0);
    end
    always_comb
      assume (verdict_side == SIDE_E_BUY && verdict_account == '0 && verdict_trader == '0
              && verdict_sym_key == '0 && (verdict_coid & ~(COID_W'(1) << MARK_BIT)) == '0);
    always_comb
      assume ((verdict_valid && verdict_generated && verdict_coid[MARK_BIT]) == track_begins);
  end else begin : g_beats_inputs
    always_comb assume (payload_valid == '0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [GEN_BEAT_W-1:0] out_position;

  assign out_position = track_state == TRACK_QUEUED ? '0 : track_sent;

  a_closed_in_reset :
  assert property (@(posedge clk) rst_n || m_tvalid == '0);

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session_props
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        // No generated cancel leaves that was not approved for its session,
        // so none is made up or sent twice
        a_gen_known : assert (!gen_start[s] || gen_unsent[s] != '0);

        // Port messages are not taken for generated cancels
        a_frame_known :
        assert (!(message_start[s] && !gen_start[s])
                || frames_unsent[m_tid[s][PORT_W-1:0]][s] != '0);

        // One credit per cancel, in the cycle after its last beat
        a_credit : assert (gen_credit[s] == gen_ended[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // The tracked cancel is the next generated message of its session once
      // every one ahead has left, and it holds the session for its four
      // beats, built from its verdict, with its order's port on TID
      a_track_whole :
      assert (track_state != TRACK_SENDING || !out_fire[track_session] || track_out);
      a_track_tid : assert (!track_out || m_tid[track_session] == TID_W'(track_port));
      a_track_data :
      assert (!track_out || m_tdata[track_session] == expected_beat(track_verdict, out_position));
      a_track_last :
      assert (!track_out || m_tlast[track_session]
              == (out_position == GEN_BEAT_W'(BEATS_SHORT - 1)));

      // Head hold: not before the older approved messages of its port on
      // its session have started, nor before every older approved message of
      // its port has been granted
      a_track_after_older :
      assert (!(track_out && track_state == TRACK_QUEUED) || track_older == '0);
      a_track_after_granted :
      assert (!(track_state == TRACK_QUEUED && !track_granted && dut.gen_grant[track_session]
                && track_grants_ahead == '0) || track_ungranted == '0);
    end
  end

  // Only the tracked cancel's third beat carries the mark, and it leaves
  // once, in its place
  if (JOB != JOB_BEATS) begin : g_mark
    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          a_mark_once :
          assert (!(out_fire[s] && m_tdata[s][MARK_BIT])
                  || (track_out && SESSION_W'(s) == track_session
                      && out_position == GEN_BEAT_W'(2)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Generator alone, unbounded
  // ---------------------------------------------------------------------------
  if (JOB == JOB_ALONE) begin : g_alone
    always_comb assume (payload_valid == '0 && !frame_verdict);

    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_port_idle :
          assert (dut.g_port[p].u_port.tail_ptr == dut.g_port[p].u_port.head_ptr
                  && dut.g_port[p].u_port.decide_ptr == dut.g_port[p].u_port.head_ptr
                  && dut.g_port[p].u_port.dispatch_ptr == dut.g_port[p].u_port.head_ptr
                  && dut.g_port[p].u_port.write_ptr == dut.g_port[p].u_port.free_ptr
                  && !dut.g_port[p].u_port.open && dut.g_port[p].u_port.lane_busy == '0
                  && !dut.g_port[p].u_port.dispatch_closed && dut.port_waiting[p] == '0
                  && waiting_count[p] == '0 && frames_ungranted[p] == '0
                  && frames_unsent[p] == '0 && beat_count[p] == '0);
        end
      end
    end

    for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
      localparam int unsigned ENTRY_W = PORT_W + $bits(
          side_e
      ) + ACCOUNT_W + TRADER_W + KEY_W + COID_W;

      logic [ GEN_COUNT_W-1:0] count;
      logic [  GEN_BEAT_W-1:0] written;
      logic [  GEN_BEAT_W-1:0] sent;
      logic                    busy;
      logic                    main_valid;
      logic                    skid_valid;
      logic [AXIS_W+1+TID_W:0] main_beat;
      logic [AXIS_W+1+TID_W:0] skid_beat;
      logic [             1:0] held;
      logic                    head_started;
      logic                    last_held;
      logic                    tracked_here;
      logic [     COUNT_W-1:0] track_position;
      logic [  GEN_BEAT_W-1:0] sent_next;
      logic                    mark_main;
      logic                    mark_skid;

      assign count = dut.gen_count[s];
      assign busy = dut.gen_busy_q[s];
      assign written = dut.gen_beat_q[s];
      assign sent = GEN_BEAT_W'(out_count[s]);
      assign sent_next = sent + 1'b1;
      assign main_valid = dut.g_session[s].u_out_buffer.main_valid;
      assign skid_valid = dut.g_session[s].u_out_buffer.skid_valid;
      assign main_beat = dut.g_session[s].u_out_buffer.main_data;
      assign skid_beat = dut.g_session[s].u_out_buffer.skid_data;
      assign held = 2'(main_valid) + 2'(skid_valid);
      assign head_started = busy && in_message[s] && sent <= written;
      assign last_held = (main_valid && main_beat[AXIS_W]) || (skid_valid && skid_beat[AXIS_W]);
      assign tracked_here = track_session == SESSION_W'(s);
      assign mark_main = tracked_here && track_state == TRACK_SENDING && sent == GEN_BEAT_W'(2);
      assign mark_skid = tracked_here && track_state == TRACK_SENDING
                      && sent_next == GEN_BEAT_W'(2);
      assign track_position = track_ahead + COUNT_W'(head_started);

      // Beat of a cancel by its place in the message, with the mark when it
      // is the tracked cancel's third beat
      function automatic logic [AXIS_W-1:0] plain_beat(input logic [GEN_BEAT_W-1:0] index);
        logic [AXIS_W-1:0] beat;
        beat = '0;
        if (index == 0) begin
          beat[7:0]   = MSG_CANCEL;
          beat[15:8]  = 8'(s);
          beat[31:24] = 8'h80;
        end
        return beat;
      endfunction

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_count : assert (count <= GEN_COUNT_W'(GEN_FIFO_DEPTH));
          h_pointers :
          assert (GEN_COUNT_W'(GEN_INDEX_W'(dut.g_generator[s].tail_q - dut.g_generator[s].head_q))
                  == (count & GEN_COUNT_W'(GEN_FIFO_DEPTH - 1)));
          h_busy : assert (busy ? (written != '0 && count != '0) : written == '0);
          h_no_port : assert (!dut.g_session[s].busy_q);
          h_skid : assert (!skid_valid || main_valid);
          h_marked :
          assert ((!main_valid || main_beat[AXIS_W+1+TID_W])
                  && (!skid_valid || skid_beat[AXIS_W+1+TID_W]));
          h_stream : assert (in_message[s] == in_generated[s]);
          h_sent : assert (in_message[s] == (sent != '0));
          h_held : assert (GEN_BEAT_W'(written - sent) == GEN_BEAT_W'(held));
          h_main_last : assert (!main_valid || main_beat[AXIS_W] == (sent == GEN_BEAT_W'(3)));
          h_skid_last : assert (!skid_valid || skid_beat[AXIS_W] == (sent_next == GEN_BEAT_W'(3)));
          h_main_data :
          assert (!main_valid || (main_beat[AXIS_W-1:0] == (plain_beat(
              sent
          ) | AXIS_W'(mark_main)) && main_beat[AXIS_W+1+:TID_W] == '0));
          h_skid_data :
          assert (!skid_valid || (skid_beat[AXIS_W-1:0] == (plain_beat(
              sent_next
          ) | AXIS_W'(mark_skid)) && skid_beat[AXIS_W+1+:TID_W] == '0));
          h_track_sending :
          assert (!(tracked_here && track_state == TRACK_SENDING)
                  || (in_message[s] && sent == track_sent));
          h_unsent : assert (gen_unsent[s] == COUNT_W'(count) - COUNT_W'(head_started));
          h_ungranted : assert (gen_ungranted[s] == COUNT_W'(count) - COUNT_W'(busy));
          h_uncredited :
          assert (uncredited[s] == COUNT_W'(count) + COUNT_W'(last_held) + COUNT_W'(gen_credit[s]));
          h_ended : assert (gen_credit[s] == gen_ended[s]);
          h_track_queued :
          assert (!(tracked_here && track_state == TRACK_QUEUED) || track_ahead < gen_unsent[s]);
          h_clear : assert (dut.g_generator[s].clear_q == '1 && dut.g_generator[s].ahead_q == '0);
        end
      end

      // Stored entries: fields 0, the mark on the tracked cancel alone
      for (genvar i = 0; i < GEN_FIFO_DEPTH; i++) begin : g_entry
        logic [ENTRY_W-1:0] entry;
        logic [COUNT_W-1:0] position;
        logic               valid;

        assign entry = dut.g_generator[s].u_entries.mem[i];
        assign position = COUNT_W'(GEN_INDEX_W'(GEN_INDEX_W'(i) - dut.g_generator[s].head_q));
        assign valid = position < COUNT_W'(count);

        always_ff @(posedge clk) begin
          if (started && rst_n) begin
            h_entry_fields : assert (!valid || entry[ENTRY_W-1:1] == '0);
            h_entry_mark :
            assert (!valid || entry[MARK_BIT] == (tracked_here
                                                  && ((track_state == TRACK_QUEUED
                                                       && position == track_position)
                                                      || (track_state == TRACK_SENDING
                                                          && position == '0 && head_started))));
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_track_frames : assert (track_older == '0 && track_ungranted == '0);
        h_track_verdict :
        assert (track_state == TRACK_IDLE
                || (track_verdict.session == track_session && track_verdict.port == track_port
                    && 32'(track_port) < N_PORTS
                    && track_verdict.side == SIDE_E_BUY && track_verdict.account == '0
                    && track_verdict.trader == '0 && track_verdict.sym_key == '0
                    && track_verdict.coid == (COID_W'(1) << MARK_BIT)));
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_track_sent : cover (track_state == TRACK_DONE);
      c_track_behind_frame : cover (track_state == TRACK_DONE && track_had_older);
      c_track_behind_other :
      cover (track_state == TRACK_DONE && track_had_ungranted && !track_had_older);
      c_fifo_full : cover (dut.gen_count[0] == GEN_COUNT_W'(GEN_FIFO_DEPTH));
    end
  end

endmodule
