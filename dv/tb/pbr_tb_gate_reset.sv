// =============================================================================
// pbr_tb_gate_reset.sv : netlist leaves reset with known control outputs
// =============================================================================

module pbr_tb_gate_reset;
  import pbr_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_LIMIT = SWEEP_DEPTH + 64;
  localparam int unsigned AFTER_INIT = 32;

  // ---------------------------------------------------------------------------
  // Clock and inputs
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [    N_PORTS-1:0]                  s_order_tready;
  logic [    N_PORTS-1:0]                  m_resp_tvalid;
  logic [    N_PORTS-1:0][     AXIS_W-1:0] m_resp_tdata;
  logic [    N_PORTS-1:0][AXIS_KEEP_W-1:0] m_resp_tkeep;
  logic [    N_PORTS-1:0]                  m_resp_tlast;
  logic [ N_SESSIONS-1:0]                  m_sess_tvalid;
  logic [ N_SESSIONS-1:0][     AXIS_W-1:0] m_sess_tdata;
  logic [ N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_sess_tkeep;
  logic [ N_SESSIONS-1:0]                  m_sess_tlast;
  logic [ N_SESSIONS-1:0][      TID_W-1:0] m_sess_tid;
  logic                                    s_ref_tready;
  logic                                    s_rpt_tready;
  logic                                    m_audit_tvalid;
  logic [    AUDIT_W-1:0]                  m_audit_tdata;
  logic                                    s_axil_awready;
  logic                                    s_axil_wready;
  logic                                    s_axil_bvalid;
  logic [            1:0]                  s_axil_bresp;
  logic                                    s_axil_arready;
  logic                                    s_axil_rvalid;
  logic [AXIL_DATA_W-1:0]                  s_axil_rdata;
  logic [            1:0]                  s_axil_rresp;
  logic                                    init_done;

  // ---------------------------------------------------------------------------
  // Device under test, every input held idle
  // ---------------------------------------------------------------------------
  pbr_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_order_tvalid('0),
      .s_order_tready(s_order_tready),
      .s_order_tdata ('0),
      .s_order_tkeep ('0),
      .s_order_tlast ('0),
      .m_resp_tvalid (m_resp_tvalid),
      .m_resp_tready ('1),
      .m_resp_tdata  (m_resp_tdata),
      .m_resp_tkeep  (m_resp_tkeep),
      .m_resp_tlast  (m_resp_tlast),
      .m_sess_tvalid (m_sess_tvalid),
      .m_sess_tready ('1),
      .m_sess_tdata  (m_sess_tdata),
      .m_sess_tkeep  (m_sess_tkeep),
      .m_sess_tlast  (m_sess_tlast),
      .m_sess_tid    (m_sess_tid),
      .s_ref_tvalid  (1'b0),
      .s_ref_tready  (s_ref_tready),
      .s_ref_tdata   ('0),
      .s_rpt_tvalid  (1'b0),
      .s_rpt_tready  (s_rpt_tready),
      .s_rpt_tdata   ('0),
      .m_audit_tvalid(m_audit_tvalid),
      .m_audit_tready(1'b1),
      .m_audit_tdata (m_audit_tdata),
      .tod           (64'd1_000_000),
      .kill_in       (1'b0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .init_done     (init_done)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic [N_PORTS*2+N_SESSIONS+9-1:0] controls;

  assign controls = {
    s_order_tready,
    m_resp_tvalid,
    m_sess_tvalid,
    s_ref_tready,
    s_rpt_tready,
    m_audit_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    init_done
  };

  // ---------------------------------------------------------------------------
  // Reset from unknown state, then check every cycle
  // ---------------------------------------------------------------------------
  int errors;
  int cycles_to_init;

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // A run that does not start from unknown state checks nothing. The data
    // outputs come from registers alone, while every control output is gated
    // low by reset from the first cycle.
    #1;
    if (!$isunknown({m_resp_tdata, m_sess_tdata, s_axil_rdata})) begin
      errors++;
      $error("data outputs known before the first clock edge");
    end

    repeat (RESET_CYCLES) begin
      if (controls !== '0) begin
        errors++;
        if (errors <= 10) $error("control outputs %b with rst_n low", controls);
      end
      @(posedge clk);
      #1;
    end
    rst_n <= 1'b1;

    cycles_to_init = 0;
    do begin
      @(posedge clk);
      #1;
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10)
          $error("control outputs unknown %b, cycle %0d after reset", controls, cycles_to_init);
      end
      cycles_to_init++;
    end while (init_done !== 1'b1 && cycles_to_init < SETTLE_LIMIT);

    if (init_done !== 1'b1) begin
      errors++;
      $error("init_done not asserted %0d cycles after reset", SETTLE_LIMIT);
    end

    repeat (AFTER_INIT) begin
      @(posedge clk);
      #1;
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) $error("control outputs unknown %b after init_done", controls);
      end
    end

    $display("init_done %0d cycles after reset", cycles_to_init);
    if (errors == 0) $display("TEST PASSED gate_reset");
    else $display("TEST FAILED gate_reset, %0d errors", errors);
    $finish;
  end

endmodule
