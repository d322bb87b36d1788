// =============================================================================
// pbr_egress.sv : egress switch, sync module and session arbiters
// =============================================================================

module pbr_egress
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = PAYLOAD_BEATS
) (
    input logic clk,
    input logic rst_n,

    // Payload beats from every port
    pbr_chan_if.dst payload[N_PORTS],

    // Verdicts in issue order
    pbr_chan_if.tap verdict,

    // Session streams
    output logic [N_SESSIONS-1:0]                  m_tvalid,
    input  logic [N_SESSIONS-1:0]                  m_tready,
    output logic [N_SESSIONS-1:0][     AXIS_W-1:0] m_tdata,
    output logic [N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_tkeep,
    output logic [N_SESSIONS-1:0]                  m_tlast,
    output logic [N_SESSIONS-1:0][      TID_W-1:0] m_tid
);

  typedef struct packed {
    logic [TID_W-1:0]  tid;
    logic              last;
    logic [AXIS_W-1:0] data;
  } session_beat_t;

  // ---------------------------------------------------------------------------
  // Verdict decode
  // ---------------------------------------------------------------------------
  logic               verdict_fire;
  logic               verdict_frame;
  logic [N_PORTS-1:0] verdict_hit;

  assign verdict_fire = verdict.valid & verdict.ready;

  always_comb begin
    case (verdict.data.kind)
      OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED: verdict_frame = 1'b1;
      default:                                     verdict_frame = 1'b0;
    endcase
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_hit
    assign verdict_hit[p] = verdict_fire & verdict_frame & (verdict.data.port == PORT_W'(p));
  end

  // ---------------------------------------------------------------------------
  // Port buffers
  // ---------------------------------------------------------------------------
  // Each port reads two messages at once, so a short message is not held
  // behind a longer one of its port that is still leaving on another session
  localparam int unsigned LANES = 2;
  localparam int unsigned SOURCES = N_PORTS * LANES;

  logic  [N_PORTS-1:0]                             payload_valid;
  logic  [N_PORTS-1:0]                             payload_ready;
  beat_t [N_PORTS-1:0]                             payload_data;
  logic  [N_PORTS-1:0]                             offer;
  logic  [N_PORTS-1:0][N_SESSIONS-1:0]             offer_session;
  logic  [N_PORTS-1:0][     LANES-1:0]             offer_lane;
  logic  [N_PORTS-1:0][     LANES-1:0][AXIS_W-1:0] lane_data;
  logic  [N_PORTS-1:0][     LANES-1:0]             lane_last;
  logic  [N_PORTS-1:0][     LANES-1:0]             take;
  logic  [N_PORTS-1:0]                             start;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign payload_valid[p] = payload[p].valid;
    assign payload_data[p]  = payload[p].data;
    assign payload[p].ready = payload_ready[p];

    pbr_egress_port #(
        .BUFFER_BEATS(BUFFER_BEATS),
        .LANES       (LANES)
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .payload_valid  (payload_valid[p]),
        .payload_ready  (payload_ready[p]),
        .payload_data   (payload_data[p]),
        .verdict_hit    (verdict_hit[p]),
        .verdict_approve(verdict.data.approve),
        .offer          (offer[p]),
        .offer_session  (offer_session[p]),
        .offer_lane     (offer_lane[p]),
        .lane_data      (lane_data[p]),
        .lane_last      (lane_last[p]),
        .start          (start[p]),
        .take           (take[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Session switch
  // ---------------------------------------------------------------------------
  logic          [N_SESSIONS-1:0][SOURCES-1:0] select;
  logic          [N_SESSIONS-1:0]              write;
  logic          [N_SESSIONS-1:0][N_PORTS-1:0] session_grant;
  logic          [N_SESSIONS-1:0][SOURCES-1:0] session_take;
  session_beat_t                               write_beat    [N_SESSIONS];

  // The first beat of a message comes from the lane each port offers, so a
  // grant drives a multiplexer over the ports only. Later beats are selected
  // by the registered owner.
  logic          [   N_PORTS-1:0][ AXIS_W-1:0] offer_data;
  logic          [   N_PORTS-1:0]              offer_last;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_offer
    always_comb begin
      offer_data[p] = '0;
      offer_last[p] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (offer_lane[p][l]) begin
          offer_data[p] = offer_data[p] | lane_data[p][l];
          offer_last[p] = offer_last[p] | lane_last[p][l];
        end
      end
    end
  end

  // AND-OR multiplexers, each select is one-hot or zero
  function automatic session_beat_t pick_port(input logic [N_PORTS-1:0] one_hot,
                                              input logic [N_PORTS-1:0][AXIS_W-1:0] data,
                                              input logic [N_PORTS-1:0] last);
    session_beat_t beat;
    beat = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      if (one_hot[p]) begin
        beat.data = beat.data | data[p];
        beat.last = beat.last | last[p];
        beat.tid  = beat.tid | TID_W'(p);
      end
    end
    return beat;
  endfunction

  function automatic session_beat_t pick_lane(input logic [SOURCES-1:0] one_hot,
                                              input logic [N_PORTS-1:0][LANES-1:0][AXIS_W-1:0] data,
                                              input logic [N_PORTS-1:0][LANES-1:0] last);
    session_beat_t beat;
    beat = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        if (one_hot[p*LANES+l]) begin
          beat.data = beat.data | data[p][l];
          beat.last = beat.last | last[p][l];
          beat.tid  = beat.tid | TID_W'(p);
        end
      end
    end
    return beat;
  endfunction

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    logic          [N_PORTS-1:0] request;
    logic          [N_PORTS-1:0] grant;
    logic          [SOURCES-1:0] grant_lane;
    logic          [SOURCES-1:0] owner_q;
    logic                        busy_q;
    logic                        out_ready;
    session_beat_t               first_beat;
    session_beat_t               next_beat;
    session_beat_t               out_beat;

    for (genvar p = 0; p < N_PORTS; p++) begin : g_request
      assign request[p] = offer[p] & offer_session[p][s];
      assign grant_lane[p*LANES+:LANES] = grant[p] ? offer_lane[p] : '0;
    end

    // A message is granted only when its first beat can be written
    pbr_egress_arbiter #(
        .N(N_PORTS)
    ) u_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .enable (~busy_q & out_ready),
        .request(request),
        .grant  (grant)
    );

    assign select[s] = busy_q ? owner_q : grant_lane;
    assign session_grant[s] = grant;

    // A grant already implies a ready buffer, so takes skip the write term
    assign session_take[s] = busy_q ? (out_ready ? owner_q : '0) : grant_lane;
    assign write[s] = busy_q ? out_ready : (grant != '0);
    assign first_beat = pick_port(grant, offer_data, offer_last);
    assign next_beat = pick_lane(owner_q, lane_data, lane_last);
    assign write_beat[s] = busy_q ? next_beat : first_beat;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        owner_q <= '0;
      end else if (write[s]) begin
        busy_q  <= ~write_beat[s].last;
        owner_q <= select[s];
      end
    end

    pbr_eb2 #(
        .T(session_beat_t)
    ) u_out_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (write[s]),
        .in_ready (out_ready),
        .in_data  (write_beat[s]),
        .out_valid(m_tvalid[s]),
        .out_ready(m_tready[s]),
        .out_data (out_beat)
    );

    assign m_tdata[s] = out_beat.data;
    assign m_tkeep[s] = '1;
    assign m_tlast[s] = out_beat.last;
    assign m_tid[s]   = out_beat.tid;
  end

  // A lane is read by at most one session, the one that owns its message,
  // and a port offers to one session at a time
  always_comb begin
    take  = '0;
    start = '0;
    for (int s = 0; s < N_SESSIONS; s++) begin
      take  = take | session_take[s];
      start = start | session_grant[s];
    end
  end

endmodule
