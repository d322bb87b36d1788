// =============================================================================
// pbr_report_ingest.sv : execution report parser and queue
// =============================================================================

module pbr_report_ingest
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Execution report stream
    input  logic             s_tvalid,
    output logic             s_tready,
    input  logic [RPT_W-1:0] s_tdata,

    // Report ops to the sequencer
    pbr_chan_if.src report
);

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  localparam int unsigned TYPE_LSB = 0;
  localparam int unsigned PORT_LSB = 8;
  localparam int unsigned COID_LSB = 32;
  localparam int unsigned QTY_LSB = 64;
  localparam int unsigned FIELD_W = 8;
  localparam int unsigned TYPE_LAST = 7;

  // Quantity bits above QTY_W, empty when QTY_W is 32
  localparam logic [RAW_QTY_W-1:0] QTY_OVER = RAW_QTY_W'(~((64'd1 << QTY_W) - 64'd1));

  logic [FIELD_W-1:0]   raw_type;
  logic [FIELD_W-1:0]   raw_port;
  logic [COID_W-1:0]    raw_coid;
  logic [RAW_QTY_W-1:0] raw_qty;

  assign raw_type = s_tdata[TYPE_LSB+:FIELD_W];
  assign raw_port = s_tdata[PORT_LSB+:FIELD_W];
  assign raw_coid = s_tdata[COID_LSB+:COID_W];
  assign raw_qty  = s_tdata[QTY_LSB+:RAW_QTY_W];

  // Reserved record bits are ignored
  logic unused_reserved;
  assign unused_reserved = ^{s_tdata[RPT_W-1:QTY_LSB+RAW_QTY_W],
                             s_tdata[COID_LSB-1:PORT_LSB+FIELD_W]};

  // ---------------------------------------------------------------------------
  // Validation
  // ---------------------------------------------------------------------------
  logic type_ok;
  logic port_ok;
  logic fill_bad;
  logic malformed;

  assign type_ok   = (raw_type != '0) && (raw_type <= FIELD_W'(TYPE_LAST));
  assign port_ok   = (raw_port < FIELD_W'(N_PORTS));
  assign fill_bad  = (raw_type == FIELD_W'(RPT_FILL)) && ((raw_qty == '0) || |(raw_qty & QTY_OVER));
  assign malformed = !type_ok || !port_ok || fill_bad;

  // ---------------------------------------------------------------------------
  // Report op
  // ---------------------------------------------------------------------------
  rpt_req_t parsed;

  always_comb begin
    parsed            = '0;
    parsed.rpt        = malformed ? RPT_NONE : rpt_kind_e'(raw_type[3:0]);
    parsed.malformed  = malformed;
    parsed.port       = raw_port[PORT_W-1:0];
    parsed.coid       = raw_coid;
    parsed.qty        = raw_qty[QTY_W-1:0];
    parsed.hash.book0 = hash_book(1'b0, parsed.port, raw_coid);
    parsed.hash.book1 = hash_book(1'b1, parsed.port, raw_coid);
  end

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  logic buffer_ready;

  assign s_tready = rst_n && enable && buffer_ready;

  pbr_eb2 #(
      .T(rpt_req_t)
  ) u_input_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_tvalid && s_tready),
      .in_ready (buffer_ready),
      .in_data  (parsed),
      .out_valid(report.valid),
      .out_ready(report.ready),
      .out_data (report.data)
  );

endmodule
