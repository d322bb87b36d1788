// =============================================================================
// pbr_response_formal.sv : response record proof harness
// =============================================================================

module pbr_response_formal
  import pbr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   verdict_valid,
    input verdict_t               verdict_data,
    input logic     [N_PORTS-1:0] m_tready,
    input logic                   pick
);

  localparam int unsigned HELD_W = 5;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(verdict_t)) verdict_c ();

  logic [N_PORTS-1:0]                  m_tvalid;
  logic [N_PORTS-1:0][     AXIS_W-1:0] m_tdata;
  logic [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_tkeep;
  logic [N_PORTS-1:0]                  m_tlast;
  logic [N_PORTS-1:0]                  resp_credit;

  assign verdict_c.valid = verdict_valid;
  assign verdict_c.data  = verdict_data;

  pbr_response dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .verdict    (verdict_c),
      .m_tvalid   (m_tvalid),
      .m_tready   (m_tready),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .resp_credit(resp_credit)
  );

  // ---------------------------------------------------------------------------
  // Records held per port, verdicts in minus records out
  // ---------------------------------------------------------------------------
  logic                           answered;
  logic [N_PORTS-1:0]             record_in;
  logic [N_PORTS-1:0]             record_out;
  logic [N_PORTS-1:0]             beat_fire;
  logic [N_PORTS-1:0]             second_beat;
  logic [N_PORTS-1:0][HELD_W-1:0] held;

  assign answered = verdict_valid && !verdict_data.generated
                 && verdict_data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED};

  for (genvar p = 0; p < N_PORTS; p++) begin : g_held
    assign record_in[p]  = answered && verdict_data.port == PORT_W'(p);
    assign beat_fire[p]  = m_tvalid[p] && m_tready[p];
    assign record_out[p] = beat_fire[p] && second_beat[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[p]        <= '0;
        second_beat[p] <= 1'b0;
      end else begin
        held[p] <= held[p] + HELD_W'(record_in[p]) - HELD_W'(record_out[p]);
        if (beat_fire[p]) second_beat[p] <= !second_beat[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interface contract
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // The sequencer issues an order only with a free response slot of its port
  for (genvar p = 0; p < N_PORTS; p++) begin : g_credit_contract
    always_comb assume (!record_in[p] || held[p] < HELD_W'(RESP_DEPTH));
  end

  // ---------------------------------------------------------------------------
  // Expected record of a verdict, encoded apart from the design
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] lowest_set(input check_map_t fail);
    for (int b = 0; b < 32; b++) begin
      if (fail[b]) return 5'(b);
    end
    return 5'd0;
  endfunction

  logic [AXIS_W-1:0] expect_first;
  logic [AXIS_W-1:0] expect_second;

  always_comb begin
    expect_first = '0;
    expect_first[7:0] = verdict_data.approve ? 8'h01 : 8'h02;
    expect_first[15:8] = verdict_data.approve ? 8'd0 : {3'd0, lowest_set(verdict_data.fail)};
    unique case (verdict_data.kind)
      OP_NEW:     expect_first[23:16] = MSG_NEW;
      OP_CANCEL:  expect_first[23:16] = MSG_CANCEL;
      OP_REPLACE: expect_first[23:16] = MSG_REPLACE;
      default:    expect_first[23:16] = 8'h00;
    endcase
    expect_first[63:32] = verdict_data.seq;
    expect_second = {
      verdict_data.fail, verdict_data.kind == OP_MALFORMED ? 32'd0 : verdict_data.coid
    };
  end

  // ---------------------------------------------------------------------------
  // Watched verdict, followed to its port
  // ---------------------------------------------------------------------------
  logic              watching;
  logic [PORT_W-1:0] watched_port;
  logic [HELD_W-1:0] ahead;
  logic [AXIS_W-1:0] watched_first;
  logic [AXIS_W-1:0] watched_second;
  logic              watched_front;

  assign watched_front = watching && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching       <= 1'b0;
      watched_port   <= '0;
      ahead          <= '0;
      watched_first  <= '0;
      watched_second <= '0;
    end else if (!watching && pick && answered) begin
      watching       <= 1'b1;
      watched_port   <= verdict_data.port;
      ahead          <= held[verdict_data.port] - HELD_W'(record_out[verdict_data.port]);
      watched_first  <= expect_first;
      watched_second <= expect_second;
    end else if (watching && record_out[watched_port]) begin
      if (ahead == '0) watching <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_watched_first :
      assert (!(watched_front && m_tvalid[watched_port] && !second_beat[watched_port])
              || m_tdata[watched_port] == watched_first);
      a_watched_second :
      assert (!(watched_front && m_tvalid[watched_port] && second_beat[watched_port])
              || m_tdata[watched_port] == watched_second);
      a_watched_held : assert (!watching || ahead < held[watched_port]);
    end
  end

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_props
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_valid_iff_held : assert (m_tvalid[p] == (held[p] != '0));
        a_held_bound : assert (held[p] <= HELD_W'(RESP_DEPTH));
        a_last_beat : assert (m_tlast[p] == second_beat[p]);
        a_keep : assert (m_tkeep[p] == '1);
        a_credit_once : assert (resp_credit[p] == record_out[p]);
      end
    end
  end

  a_verdict_ready :
  assert property (@(posedge clk) verdict_c.ready);

  a_closed_in_reset :
  assert property (@(posedge clk) rst_n || m_tvalid == '0);

  // Reachability, checked in cover mode
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_watched_out :
      cover (watched_front && record_out[watched_port] && held[watched_port] == HELD_W'(RESP_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening: buffer pointers and the watched record's slot
  // ---------------------------------------------------------------------------
  localparam int unsigned PTR_W = $clog2(RESP_DEPTH);

  typedef struct packed {
    logic              approve;
    logic [4:0]        reason;
    logic [7:0]        msg_type;
    logic [SEQ_W-1:0]  seq;
    logic [COID_W-1:0] coid;
    check_map_t        fail;
  } record_t;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_help
    logic    [PTR_W-1:0] slot;
    record_t             stored;

    assign slot   = dut.g_port[p].u_buffer.head + PTR_W'(ahead);
    assign stored = dut.g_port[p].u_buffer.u_storage.mem[slot];

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_count : assert (dut.g_port[p].u_buffer.count == 4'(held[p]));
        h_tail :
        assert (dut.g_port[p].u_buffer.tail
                == dut.g_port[p].u_buffer.head + PTR_W'(dut.g_port[p].u_buffer.count));
        h_beat : assert (dut.g_port[p].second_beat == second_beat[p]);
        h_slot_second :
        assert (!(watching && watched_port == PORT_W'(p))
                || {stored.fail, stored.coid} == watched_second);
        h_slot_first :
        assert (!(watching && watched_port == PORT_W'(p))
                || {stored.seq, 8'h00, stored.msg_type, 3'b000, stored.reason,
                    stored.approve ? 8'h01 : 8'h02} == watched_first);
      end
    end
  end

endmodule
