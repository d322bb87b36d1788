// =============================================================================
// pbr_tb_top.sv : top-level testbench of the risk gate
// =============================================================================

module pbr_tb_top;
  import pbr_pkg::*;
  import pbr_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, cycle count and time of day
  // ---------------------------------------------------------------------------
  logic   clk;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pbr_tb_sys_if sys (.clk(clk));

  // Every input is driven from time 0
  initial begin
    reference_if.valid = 1'b0;
    reference_if.data  = '0;
    report_if.valid    = 1'b0;
    report_if.data     = '0;
    audit_if.ready     = 1'b1;
    axil_if.awvalid    = 1'b0;
    axil_if.awaddr     = '0;
    axil_if.wvalid     = 1'b0;
    axil_if.wdata      = '0;
    axil_if.wstrb      = '0;
    axil_if.bready     = 1'b0;
    axil_if.arvalid    = 1'b0;
    axil_if.araddr     = '0;
    axil_if.rready     = 1'b0;
    sys.rst_n          = 1'b0;
    sys.cycle          = 0;
    sys.tod            = 64'd1_000_000;
    sys.tod_jump       = '0;
    sys.tod_jump_valid = 1'b0;
    sys.kill           = 1'b0;
  end

  always @(posedge clk) begin
    sys.cycle <= sys.cycle + 1;
    sys.tod   <= sys.tod + (sys.tod_jump_valid ? sys.tod_jump : 64'(TOD_STEP));
  end

  // ---------------------------------------------------------------------------
  // Stream and register interfaces
  // ---------------------------------------------------------------------------
  pbr_tb_axis_if order_if[N_PORTS] (.clk(clk));
  pbr_tb_axis_if response_if[N_PORTS] (.clk(clk));
  pbr_tb_axis_if session_if[N_SESSIONS] (.clk(clk));
  pbr_tb_record_if reference_if (.clk(clk));
  pbr_tb_record_if report_if (.clk(clk));
  pbr_tb_record_if audit_if (.clk(clk));
  pbr_tb_axil_if axil_if (.clk(clk));

  virtual pbr_tb_axis_if                                   order_vifs     [   N_PORTS];
  virtual pbr_tb_axis_if                                   response_vifs  [   N_PORTS];
  virtual pbr_tb_axis_if                                   session_vifs   [N_SESSIONS];

  logic                  [   N_PORTS-1:0]                  s_order_tvalid;
  logic                  [   N_PORTS-1:0]                  s_order_tready;
  logic                  [   N_PORTS-1:0][     AXIS_W-1:0] s_order_tdata;
  logic                  [   N_PORTS-1:0][AXIS_KEEP_W-1:0] s_order_tkeep;
  logic                  [   N_PORTS-1:0]                  s_order_tlast;
  logic                  [   N_PORTS-1:0]                  m_resp_tvalid;
  logic                  [   N_PORTS-1:0]                  m_resp_tready;
  logic                  [   N_PORTS-1:0][     AXIS_W-1:0] m_resp_tdata;
  logic                  [   N_PORTS-1:0][AXIS_KEEP_W-1:0] m_resp_tkeep;
  logic                  [   N_PORTS-1:0]                  m_resp_tlast;
  logic                  [N_SESSIONS-1:0]                  m_sess_tvalid;
  logic                  [N_SESSIONS-1:0]                  m_sess_tready;
  logic                  [N_SESSIONS-1:0][     AXIS_W-1:0] m_sess_tdata;
  logic                  [N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_sess_tkeep;
  logic                  [N_SESSIONS-1:0]                  m_sess_tlast;
  logic                  [N_SESSIONS-1:0][      TID_W-1:0] m_sess_tid;
  logic                                                    m_audit_tvalid;
  logic                  [   AUDIT_W-1:0]                  m_audit_tdata;

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    assign s_order_tvalid[p]    = order_if[p].valid;
    assign s_order_tdata[p]     = order_if[p].data;
    assign s_order_tkeep[p]     = order_if[p].keep;
    assign s_order_tlast[p]     = order_if[p].last;
    assign order_if[p].ready    = s_order_tready[p];

    assign response_if[p].valid = m_resp_tvalid[p];
    assign response_if[p].data  = m_resp_tdata[p];
    assign response_if[p].keep  = m_resp_tkeep[p];
    assign response_if[p].last  = m_resp_tlast[p];
    assign response_if[p].id    = '0;
    assign m_resp_tready[p]     = response_if[p].ready;

    initial begin
      order_if[p].valid    = 1'b0;
      order_if[p].data     = '0;
      order_if[p].keep     = '0;
      order_if[p].last     = 1'b0;
      order_if[p].id       = '0;
      response_if[p].ready = 1'b1;
      order_vifs[p]        = order_if[p];
      response_vifs[p]     = response_if[p];
    end
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    assign session_if[s].valid = m_sess_tvalid[s];
    assign session_if[s].data  = m_sess_tdata[s];
    assign session_if[s].keep  = m_sess_tkeep[s];
    assign session_if[s].last  = m_sess_tlast[s];
    assign session_if[s].id    = m_sess_tid[s];
    assign m_sess_tready[s] = session_if[s].ready;

    initial begin
      session_if[s].ready = 1'b1;
      session_vifs[s]     = session_if[s];
    end
  end

  assign audit_if.valid = m_audit_tvalid;
  assign audit_if.data  = m_audit_tdata;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  pbr_top u_dut (
      .clk           (clk),
      .rst_n         (sys.rst_n),
      .s_order_tvalid(s_order_tvalid),
      .s_order_tready(s_order_tready),
      .s_order_tdata (s_order_tdata),
      .s_order_tkeep (s_order_tkeep),
      .s_order_tlast (s_order_tlast),
      .m_resp_tvalid (m_resp_tvalid),
      .m_resp_tready (m_resp_tready),
      .m_resp_tdata  (m_resp_tdata),
      .m_resp_tkeep  (m_resp_tkeep),
      .m_resp_tlast  (m_resp_tlast),
      .m_sess_tvalid (m_sess_tvalid),
      .m_sess_tready (m_sess_tready),
      .m_sess_tdata  (m_sess_tdata),
      .m_sess_tkeep  (m_sess_tkeep),
      .m_sess_tlast  (m_sess_tlast),
      .m_sess_tid    (m_sess_tid),
      .s_ref_tvalid  (reference_if.valid),
      .s_ref_tready  (reference_if.ready),
      .s_ref_tdata   (reference_if.data[REF_W-1:0]),
      .s_rpt_tvalid  (report_if.valid),
      .s_rpt_tready  (report_if.ready),
      .s_rpt_tdata   (report_if.data[RPT_W-1:0]),
      .m_audit_tvalid(m_audit_tvalid),
      .m_audit_tready(audit_if.ready),
      .m_audit_tdata (m_audit_tdata),
      .tod           (sys.tod),
      .kill_in       (sys.kill),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (axil_if.wstrb),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .init_done     (sys.init_done)
  );

  pbr_tb_env env;

  // ---------------------------------------------------------------------------
  // Ports in reset and during the init sweep
  // ---------------------------------------------------------------------------
  // Every rule holds from the first cycle of reset, power-up included, so
  // each is checked from the first edge. The values are those sampled just
  // before the edge that ends the cycle.
  function automatic void port_fault(string port, string state, longint cycle);
    if (env != null) env.control_errors++;
    $error("[%0d] %s high %s", cycle, port, state);
  endfunction

  for (genvar p = 0; p < N_PORTS; p++) begin : g_port_rules
    assert property (@(posedge clk) !sys.rst_n |-> !s_order_tready[p])
    else port_fault($sformatf("s_order_tready[%0d]", p), "with rst_n low", $sampled(sys.cycle));
    assert property (@(posedge clk) sys.rst_n && !sys.init_done |-> !s_order_tready[p])
    else port_fault($sformatf("s_order_tready[%0d]", p), "before init_done", $sampled(sys.cycle));
    assert property (@(posedge clk) !sys.rst_n |-> !m_resp_tvalid[p])
    else port_fault($sformatf("m_resp_tvalid[%0d]", p), "with rst_n low", $sampled(sys.cycle));
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session_rules
    assert property (@(posedge clk) !sys.rst_n |-> !m_sess_tvalid[s])
    else port_fault($sformatf("m_sess_tvalid[%0d]", s), "with rst_n low", $sampled(sys.cycle));
  end

  // Record streams
  assert property (@(posedge clk) !sys.rst_n |-> !reference_if.ready)
  else port_fault("s_ref_tready", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) sys.rst_n && !sys.init_done |-> !reference_if.ready)
  else port_fault("s_ref_tready", "before init_done", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !report_if.ready)
  else port_fault("s_rpt_tready", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) sys.rst_n && !sys.init_done |-> !report_if.ready)
  else port_fault("s_rpt_tready", "before init_done", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !m_audit_tvalid)
  else port_fault("m_audit_tvalid", "with rst_n low", $sampled(sys.cycle));

  // AXI4-Lite
  assert property (@(posedge clk) !sys.rst_n |-> !axil_if.awready)
  else port_fault("s_axil_awready", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !axil_if.wready)
  else port_fault("s_axil_wready", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !axil_if.arready)
  else port_fault("s_axil_arready", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !axil_if.bvalid)
  else port_fault("s_axil_bvalid", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) !sys.rst_n |-> !axil_if.rvalid)
  else port_fault("s_axil_rvalid", "with rst_n low", $sampled(sys.cycle));

  // Init sweep
  assert property (@(posedge clk) !sys.rst_n |-> !sys.init_done)
  else port_fault("init_done", "with rst_n low", $sampled(sys.cycle));
  assert property (@(posedge clk) sys.rst_n && $past(!sys.rst_n) |-> !sys.init_done)
  else port_fault("init_done", "in the first cycle after reset", $sampled(sys.cycle));

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (sys.cycle > watchdog_limit)
      $fatal(1, "watchdog: test still running after %0d cycles", watchdog_limit);
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    watchdog_limit = 4_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    #1;
    env = new(sys, order_vifs, response_vifs, session_vifs, reference_if, report_if, audit_if,
              axil_if);
    env.start();
    pbr_tb_tests_pkg::run(name, env);
    $finish;
  end

endmodule
