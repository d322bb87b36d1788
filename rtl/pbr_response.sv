// =============================================================================
// pbr_response.sv : verdict encoding and per-port response streams
// =============================================================================

module pbr_response
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Verdicts at c9
    pbr_chan_if.dst verdict,

    // Response streams
    output logic [N_PORTS-1:0]                  m_tvalid,
    input  logic [N_PORTS-1:0]                  m_tready,
    output logic [N_PORTS-1:0][     AXIS_W-1:0] m_tdata,
    output logic [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_tkeep,
    output logic [N_PORTS-1:0]                  m_tlast,

    // One pulse per record that has left its buffer
    output logic [N_PORTS-1:0] resp_credit
);

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  localparam logic [7:0] STATUS_ACK = 8'h01;
  localparam logic [7:0] STATUS_REJECT = 8'h02;

  typedef struct packed {
    logic              approve;
    logic [4:0]        reason;
    logic [7:0]        msg_type;
    logic [SEQ_W-1:0]  seq;
    logic [COID_W-1:0] coid;
    check_map_t        fail;
  } record_t;

  // ---------------------------------------------------------------------------
  // Encoding
  // ---------------------------------------------------------------------------
  logic    answered;
  record_t record;

  assign verdict.ready = 1'b1;

  always_comb begin
    record = '0;
    // A generated cancel has no strategy port to answer
    answered = verdict.data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED}
             && !verdict.data.generated;
    case (verdict.data.kind)
      OP_NEW:     record.msg_type = MSG_NEW;
      OP_CANCEL:  record.msg_type = MSG_CANCEL;
      OP_REPLACE: record.msg_type = MSG_REPLACE;
      default:    record.msg_type = 8'h00;
    endcase
    record.approve = verdict.data.approve;
    record.reason  = verdict.data.approve ? 5'd0 : reason_code(verdict.data.fail);
    record.seq     = verdict.data.seq;
    record.coid    = (verdict.data.kind == OP_MALFORMED) ? '0 : verdict.data.coid;
    record.fail    = verdict.data.fail;
  end

  // ---------------------------------------------------------------------------
  // Per-port buffers
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] buffer_write;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_PORTS-1:0] buffer_room;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    logic    head_valid;
    logic    head_take;
    record_t head;
    logic    second_beat;
    logic    beat_fire;

    assign buffer_write[p] = verdict.valid && answered && (verdict.data.port == PORT_W'(p));

    pbr_fifo #(
        .T    (record_t),
        .DEPTH(RESP_DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (buffer_write[p]),
        .in_ready (buffer_room[p]),
        .in_data  (record),
        .out_valid(head_valid),
        .out_ready(head_take),
        .out_data (head),
        // The sequencer counts the records in flight, so the fill is not needed here
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Valid is gated by reset, because the buffer count clears only at the edge
    // that samples reset
    assign m_tvalid[p] = rst_n && head_valid;

    // Beat select
    assign beat_fire   = m_tvalid[p] && m_tready[p];
    assign head_take   = beat_fire && second_beat;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        second_beat <= 1'b0;
      end else if (beat_fire) begin
        second_beat <= !second_beat;
      end
    end

    // Stream
    assign m_tkeep[p] = '1;
    assign m_tlast[p] = second_beat;
    assign m_tdata[p]     = second_beat ? {head.fail, head.coid}
                                        : {head.seq,
                                           8'h00,
                                           head.msg_type,
                                           3'b000,
                                           head.reason,
                                           head.approve ? STATUS_ACK : STATUS_REJECT};
    assign resp_credit[p] = head_take;
  end

endmodule
