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
    output logic [N_SESSIONS-1:0][      TID_W-1:0] m_tid,

    // One pulse per generated cancel that has left its session FIFO
    output logic [N_SESSIONS-1:0] gen_credit
);

  // The generated bit marks the beats of generated cancels for the checkers
  typedef struct packed {
    logic              generated;
    logic [TID_W-1:0]  tid;
    logic              last;
    logic [AXIS_W-1:0] data;
  } session_beat_t;

  // ---------------------------------------------------------------------------
  // Verdict decode
  // ---------------------------------------------------------------------------
  logic                  verdict_fire;
  logic                  verdict_frame;
  logic                  verdict_generated;
  logic [   N_PORTS-1:0] verdict_hit;
  logic [N_SESSIONS-1:0] gen_write;

  assign verdict_fire = verdict.valid & verdict.ready;

  // A generated cancel has no payload and goes to its session FIFO only.
  // Probes, reports and control ops are ignored.
  always_comb begin
    case (verdict.data.kind)
      OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED: verdict_frame = ~verdict.data.generated;
      default:                                     verdict_frame = 1'b0;
    endcase
  end

  assign verdict_generated = verdict_fire & verdict.data.generated & verdict.data.approve
                           & (verdict.data.kind == OP_CANCEL);

  for (genvar p = 0; p < N_PORTS; p++) begin : g_hit
    assign verdict_hit[p] = verdict_fire & verdict_frame & (verdict.data.port == PORT_W'(p));
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_gen_hit
    assign gen_write[s] = verdict_generated & (verdict.data.session == SESSION_W'(s));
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
  // Approved messages waiting per port
  // ---------------------------------------------------------------------------
  // Counts the approved messages of each port that no session has granted
  // yet. A generated cancel copies the count of its order's port when it is
  // written, so it knows how many grants of that port it must wait for.
  localparam int unsigned FRAME_SLOTS = BUFFER_BEATS / BEATS_SHORT;
  localparam int unsigned WAITING_W = $clog2(FRAME_SLOTS + 1);

  logic [N_PORTS-1:0][WAITING_W-1:0] port_waiting;
  logic [N_PORTS-1:0][WAITING_W-1:0] waiting_after_start;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_waiting
    assign waiting_after_start[p] = port_waiting[p] - WAITING_W'(start[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_waiting[p] <= '0;
      end else begin
        port_waiting[p] <= waiting_after_start[p]
                         + WAITING_W'(verdict_hit[p] & verdict.data.approve);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Generator FIFOs
  // ---------------------------------------------------------------------------
  localparam int unsigned GEN_INDEX_W = $clog2(GEN_FIFO_DEPTH);
  localparam int unsigned GEN_COUNT_W = $clog2(GEN_FIFO_DEPTH + 1);
  localparam int unsigned GEN_BEAT_W = $clog2(BEATS_SHORT);

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    side_e                side;
    logic [ACCOUNT_W-1:0] account;
    logic [TRADER_W-1:0]  trader;
    logic [KEY_W-1:0]     sym_key;
    logic [COID_W-1:0]    coid;
  } gen_entry_t;

  gen_entry_t                                   verdict_entry;
  gen_entry_t [N_SESSIONS-1:0]                  gen_head;
  logic       [N_SESSIONS-1:0][GEN_COUNT_W-1:0] gen_count;
  logic       [N_SESSIONS-1:0]                  gen_request;
  logic       [N_SESSIONS-1:0]                  gen_grant;
  logic       [N_SESSIONS-1:0]                  gen_pop;
  logic       [N_SESSIONS-1:0]                  gen_busy_q;
  logic       [N_SESSIONS-1:0][ GEN_BEAT_W-1:0] gen_beat_q;
  logic       [N_SESSIONS-1:0]                  session_ready;

  assign verdict_entry = '{
          port: verdict.data.port,
          side: verdict.data.side,
          account: verdict.data.account,
          trader: verdict.data.trader,
          sym_key: verdict.data.sym_key,
          coid: verdict.data.coid
      };

  // Beats of the 32-byte cancel in the internal format. The port goes on
  // TID only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXIS_W-1:0] gen_beat(input gen_entry_t entry,
                                                 input logic [SESSION_W-1:0] session,
                                                 input logic [GEN_BEAT_W-1:0] index);
    logic [AXIS_W-1:0] beat;
    beat = '0;
    case (index)
      GEN_BEAT_W'(0): begin
        beat[B0_TYPE_LSB+:8]                = MSG_CANCEL;
        beat[B0_SESSION_LSB+:8]             = 8'(session);
        beat[B0_SIDE_LSB+:8]                = 8'(entry.side);
        beat[B0_FLAGS_LSB+FLAG_GENERATED]   = 1'b1;
        beat[B0_ACCOUNT_LSB+:RAW_ACCOUNT_W] = RAW_ACCOUNT_W'(entry.account);
        beat[B0_TRADER_LSB+:RAW_TRADER_W]   = RAW_TRADER_W'(entry.trader);
      end
      GEN_BEAT_W'(1): beat = entry.sym_key;
      GEN_BEAT_W'(2): beat[B2_COID_LSB+:COID_W] = entry.coid;
      default: ;
    endcase
    return beat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_generator
    logic [   GEN_INDEX_W-1:0]                         head_q;
    logic [   GEN_INDEX_W-1:0]                         tail_q;
    logic [GEN_FIFO_DEPTH-1:0][            PORT_W-1:0] hold_port_q;
    logic [GEN_FIFO_DEPTH-1:0][         WAITING_W-1:0] ahead_q;
    logic [GEN_FIFO_DEPTH-1:0][         WAITING_W-1:0] ahead_next;
    logic [GEN_FIFO_DEPTH-1:0]                         clear_q;
    logic [               0:0][$bits(gen_entry_t)-1:0] head_read;

    pbr_ram_flops #(
        .DEPTH     (GEN_FIFO_DEPTH),
        .WIDTH     ($bits(gen_entry_t)),
        .READ_PORTS(1)
    ) u_entries (
        .clk  (clk),
        .we   (gen_write[s]),
        .waddr(tail_q),
        .wdata(verdict_entry),
        .re   (1'b1),
        .raddr(head_q),
        .rdata(head_read)
    );

    assign gen_head[s] = gen_entry_t'(head_read[0]);
    assign gen_pop[s]  = gen_busy_q[s] & session_ready[s]
                       & (gen_beat_q[s] == GEN_BEAT_W'(BEATS_SHORT - 1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q       <= '0;
        tail_q       <= '0;
        gen_count[s] <= '0;
      end else begin
        if (gen_write[s]) tail_q <= tail_q + 1'b1;
        if (gen_pop[s]) head_q <= head_q + 1'b1;
        gen_count[s] <= gen_count[s] + GEN_COUNT_W'(gen_write[s]) - GEN_COUNT_W'(gen_pop[s]);
      end
    end

    // Head hold. An entry waits for as many grants of its order's port as
    // that port had approved messages waiting when the entry was written, so
    // the cancel never overtakes an older message of the port. The flag is
    // registered to keep the counters off the arbiter path.
    for (genvar i = 0; i < GEN_FIFO_DEPTH; i++) begin : g_entry
      always_comb begin
        if (gen_write[s] && tail_q == GEN_INDEX_W'(i)) begin
          ahead_next[i] = waiting_after_start[verdict.data.port];
        end else if (ahead_q[i] != '0 && start[hold_port_q[i]]) begin
          ahead_next[i] = ahead_q[i] - 1'b1;
        end else begin
          ahead_next[i] = ahead_q[i];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hold_port_q[i] <= '0;
          ahead_q[i]     <= '0;
          clear_q[i]     <= 1'b1;
        end else begin
          if (gen_write[s] && tail_q == GEN_INDEX_W'(i)) hold_port_q[i] <= verdict.data.port;
          ahead_q[i] <= ahead_next[i];
          clear_q[i] <= (ahead_next[i] == '0);
        end
      end
    end

    assign gen_request[s] = (gen_count[s] != '0) & clear_q[head_q];

    // Beat counter of the cancel being written
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gen_busy_q[s] <= 1'b0;
        gen_beat_q[s] <= '0;
      end else if (gen_grant[s]) begin
        gen_busy_q[s] <= 1'b1;
        gen_beat_q[s] <= GEN_BEAT_W'(1);
      end else if (gen_busy_q[s] && session_ready[s]) begin
        gen_busy_q[s] <= (gen_beat_q[s] != GEN_BEAT_W'(BEATS_SHORT - 1));
        gen_beat_q[s] <= gen_beat_q[s] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Session switch
  // ---------------------------------------------------------------------------
  logic          [N_SESSIONS-1:0][SOURCES-1:0] select;
  logic          [N_SESSIONS-1:0]              write;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [N_SESSIONS-1:0]              out_generated;
  /* verilator lint_on UNUSEDSIGNAL */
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
    logic          [  N_PORTS:0] grant;
    logic          [N_PORTS-1:0] port_grant;
    logic          [SOURCES-1:0] grant_lane;
    logic          [SOURCES-1:0] owner_q;
    logic                        busy_q;
    logic                        out_ready;
    logic                        gen_source;
    session_beat_t               first_beat;
    session_beat_t               next_beat;
    session_beat_t               gen_first_beat;
    session_beat_t               gen_next_beat;
    session_beat_t               out_beat;
    logic                        out_valid;
    logic                        out_taken;

    for (genvar p = 0; p < N_PORTS; p++) begin : g_request
      assign request[p] = offer[p] & offer_session[p][s];
      assign grant_lane[p*LANES+:LANES] = port_grant[p] ? offer_lane[p] : '0;
    end

    // A message is granted only when its first beat can be written. The
    // generator FIFO is the last requester.
    pbr_egress_arbiter #(
        .N(N_PORTS + 1)
    ) u_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .enable (~busy_q & ~gen_busy_q[s] & out_ready),
        .request({gen_request[s], request}),
        .grant  (grant)
    );

    assign port_grant = grant[N_PORTS-1:0];
    assign gen_grant[s] = grant[N_PORTS];
    assign gen_source = gen_busy_q[s] | gen_grant[s];
    assign session_ready[s] = out_ready;

    assign select[s] = busy_q ? owner_q : grant_lane;
    assign session_grant[s] = port_grant;

    // A grant already implies a ready buffer, so takes skip the write term
    assign session_take[s] = busy_q ? (out_ready ? owner_q : '0) : grant_lane;
    assign write[s] = (busy_q | gen_busy_q[s]) ? out_ready : (grant != '0);
    assign first_beat = pick_port(port_grant, offer_data, offer_last);
    assign next_beat = pick_lane(owner_q, lane_data, lane_last);

    // Generated cancel beats
    assign gen_first_beat = '{
            generated: 1'b1,
            tid: TID_W'(gen_head[s].port),
            last: 1'b0,
            data: gen_beat(gen_head[s], SESSION_W'(s), '0)
        };
    assign gen_next_beat = '{
            generated: 1'b1,
            tid: TID_W'(gen_head[s].port),
            last: gen_beat_q[s] == GEN_BEAT_W'(BEATS_SHORT - 1),
            data: gen_beat(gen_head[s], SESSION_W'(s), gen_beat_q[s])
        };

    always_comb begin
      if (busy_q) write_beat[s] = next_beat;
      else if (gen_busy_q[s]) write_beat[s] = gen_next_beat;
      else if (gen_grant[s]) write_beat[s] = gen_first_beat;
      else write_beat[s] = first_beat;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        owner_q <= '0;
      end else if (write[s] && !gen_source) begin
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
        .out_valid(out_valid),
        .out_ready(out_taken),
        .out_data (out_beat)
    );

    // Valid is gated by reset, because the buffer clears only at the edge that
    // samples reset. The buffer advances only on a beat taken at the port.
    assign m_tvalid[s] = rst_n && out_valid;
    assign out_taken = m_tvalid[s] && m_tready[s];

    assign m_tdata[s] = out_beat.data;
    assign m_tkeep[s] = '1;
    assign m_tlast[s] = out_beat.last;
    assign m_tid[s] = out_beat.tid;
    assign out_generated[s] = out_beat.generated;

    // The entry's room returns once its last beat has been sent
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gen_credit[s] <= 1'b0;
      end else begin
        gen_credit[s] <= m_tvalid[s] & m_tready[s] & out_beat.generated & out_beat.last;
      end
    end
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

  // Generator FIFO pointers wrap naturally
  if ((GEN_FIFO_DEPTH & (GEN_FIFO_DEPTH - 1)) != 0) begin : g_bad_gen_depth
    $error("the generator FIFO depth must be a power of two");
  end

endmodule
