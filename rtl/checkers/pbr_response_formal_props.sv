// =============================================================================
// pbr_response_formal_props.sv : response record order and credit twins
// =============================================================================

module pbr_response_formal_props
  import pbr_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    verdict_valid,
    // Only the fields that reach the response record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t                                verdict_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [N_PORTS-1:0]                  m_tvalid,
    input logic     [N_PORTS-1:0]                  m_tready,
    input logic     [N_PORTS-1:0][     AXIS_W-1:0] m_tdata,
    input logic     [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_tkeep,
    input logic     [N_PORTS-1:0]                  m_tlast,
    input logic     [N_PORTS-1:0]                  resp_credit
);

  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = 8;

  // ---------------------------------------------------------------------------
  // Expected record, encoded apart from the design
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] lowest_set(input check_map_t fail);
    for (int b = 0; b < 32; b++) begin
      if (fail[b]) return 5'(b);
    end
    return 5'd0;
  endfunction

  logic                answered;
  logic [2*AXIS_W-1:0] expected;

  always_comb begin
    // Generated cancels are answered on no port
    answered = verdict_valid
            && verdict_data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED}
            && !verdict_data.generated;
    expected = '0;
    expected[7:0] = verdict_data.approve ? 8'h01 : 8'h02;
    expected[15:8] = verdict_data.approve ? 8'd0 : {3'd0, lowest_set(verdict_data.fail)};
    case (verdict_data.kind)
      OP_NEW:     expected[23:16] = MSG_NEW;
      OP_CANCEL:  expected[23:16] = MSG_CANCEL;
      OP_REPLACE: expected[23:16] = MSG_REPLACE;
      default:    expected[23:16] = 8'h00;
    endcase
    expected[63:32]  = verdict_data.seq;
    expected[95:64]  = (verdict_data.kind == OP_MALFORMED) ? 32'd0 : verdict_data.coid;
    expected[127:96] = verdict_data.fail;
  end

  // ---------------------------------------------------------------------------
  // Records owed per port, in verdict order
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    logic [2*AXIS_W-1:0] slots       [SLOTS];
    logic [  SLOT_W-1:0] head;
    logic [  SLOT_W-1:0] tail;
    logic [ COUNT_W-1:0] count;
    logic                second_beat;
    logic                record_in;
    logic                beat_fire;
    logic                record_out;
    logic [2*AXIS_W-1:0] oldest;

    assign record_in  = answered && verdict_data.port == PORT_W'(p);
    assign beat_fire  = m_tvalid[p] && m_tready[p];
    assign record_out = beat_fire && second_beat;
    assign oldest     = slots[head];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head        <= '0;
        tail        <= '0;
        count       <= '0;
        second_beat <= 1'b0;
      end else begin
        if (record_in) begin
          slots[tail] <= expected;
          tail        <= tail + 1'b1;
        end
        if (record_out) head <= head + 1'b1;
        if (beat_fire) second_beat <= !second_beat;
        count <= count + COUNT_W'(record_in) - COUNT_W'(record_out);
      end
    end

    // One two-beat record per answered verdict, in verdict order
    a_valid_iff_owed :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid[p] == (count != '0));

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(RESP_DEPTH));

    a_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid[p] && !second_beat |-> m_tdata[p] == oldest[AXIS_W-1:0] && !m_tlast[p]);

    a_second_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid[p] && second_beat |-> m_tdata[p] == oldest[2*AXIS_W-1:AXIS_W] && m_tlast[p]);

    a_keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid[p] |-> m_tkeep[p] == '1);

    // One credit per record, on its last beat
    a_credit_once :
    assert property (@(posedge clk) disable iff (!rst_n) resp_credit[p] == record_out);
  end

endmodule

bind pbr_response pbr_response_formal_props u_pbr_response_formal_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict_valid(verdict.valid),
    .verdict_data (verdict.data),
    .m_tvalid     (m_tvalid),
    .m_tready     (m_tready),
    .m_tdata      (m_tdata),
    .m_tkeep      (m_tkeep),
    .m_tlast      (m_tlast),
    .resp_credit  (resp_credit)
);
