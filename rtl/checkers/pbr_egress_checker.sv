// =============================================================================
// pbr_egress_checker.sv : egress switch assertions
// =============================================================================

module pbr_egress_checker
  import pbr_pkg::*;
#(
    parameter int unsigned LANES          = 2,
    // Session beats are packed as tid, last and data from the top bit down
    parameter int unsigned SESSION_BEAT_W = TID_W + 1 + AXIS_W
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         verdict_valid,
    input logic                                         verdict_ready,
    input logic [       N_PORTS-1:0]                    offer,
    input logic [       N_PORTS-1:0][   N_SESSIONS-1:0] offer_session,
    input logic [ N_PORTS*LANES-1:0]                    take,
    input logic [    N_SESSIONS-1:0][N_PORTS*LANES-1:0] select,
    input logic [    N_SESSIONS-1:0]                    write,
    input logic [SESSION_BEAT_W-1:0]                    write_beat   [N_SESSIONS],
    input logic [    N_SESSIONS-1:0]                    m_tvalid,
    input logic [    N_SESSIONS-1:0]                    m_tready,
    input logic [    N_SESSIONS-1:0][       AXIS_W-1:0] m_tdata,
    input logic [    N_SESSIONS-1:0][  AXIS_KEEP_W-1:0] m_tkeep,
    input logic [    N_SESSIONS-1:0]                    m_tlast,
    input logic [    N_SESSIONS-1:0][        TID_W-1:0] m_tid
);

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
      @(posedge clk) disable iff (!rst_n) write[s] |-> write_beat[s][SESSION_BEAT_W-1-:TID_W] == port_of(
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

endmodule

bind pbr_egress pbr_egress_checker #(
    .LANES(LANES)
) u_pbr_egress_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict_valid(verdict.valid),
    .verdict_ready(verdict.ready),
    .offer        (offer),
    .offer_session(offer_session),
    .take         (take),
    .select       (select),
    .write        (write),
    .write_beat   (write_beat),
    .m_tvalid     (m_tvalid),
    .m_tready     (m_tready),
    .m_tdata      (m_tdata),
    .m_tkeep      (m_tkeep),
    .m_tlast      (m_tlast),
    .m_tid        (m_tid)
);
