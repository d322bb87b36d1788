// =============================================================================
// pbr_top.sv : Pittsboro-PTRC pre-trade risk gate
// =============================================================================

module pbr_top
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Strategy ports
    input  logic [N_PORTS-1:0]                  s_order_tvalid,
    output logic [N_PORTS-1:0]                  s_order_tready,
    input  logic [N_PORTS-1:0][     AXIS_W-1:0] s_order_tdata,
    input  logic [N_PORTS-1:0][AXIS_KEEP_W-1:0] s_order_tkeep,
    input  logic [N_PORTS-1:0]                  s_order_tlast,

    // Responses per strategy port
    output logic [N_PORTS-1:0]                  m_resp_tvalid,
    input  logic [N_PORTS-1:0]                  m_resp_tready,
    output logic [N_PORTS-1:0][     AXIS_W-1:0] m_resp_tdata,
    output logic [N_PORTS-1:0][AXIS_KEEP_W-1:0] m_resp_tkeep,
    output logic [N_PORTS-1:0]                  m_resp_tlast,

    // Session streams
    output logic [N_SESSIONS-1:0]                  m_sess_tvalid,
    input  logic [N_SESSIONS-1:0]                  m_sess_tready,
    output logic [N_SESSIONS-1:0][     AXIS_W-1:0] m_sess_tdata,
    output logic [N_SESSIONS-1:0][AXIS_KEEP_W-1:0] m_sess_tkeep,
    output logic [N_SESSIONS-1:0]                  m_sess_tlast,
    output logic [N_SESSIONS-1:0][      TID_W-1:0] m_sess_tid,

    // Reference prices
    input  logic             s_ref_tvalid,
    output logic             s_ref_tready,
    input  logic [REF_W-1:0] s_ref_tdata,

    // Execution reports
    input  logic             s_rpt_tvalid,
    output logic             s_rpt_tready,
    input  logic [RPT_W-1:0] s_rpt_tdata,

    // Audit stream
    output logic               m_audit_tvalid,
    input  logic               m_audit_tready,
    output logic [AUDIT_W-1:0] m_audit_tdata,

    // Time of day and kill pin
    input logic [TIME_W-1:0] tod,
    input logic              kill_in,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic init_done
);

  // ---------------------------------------------------------------------------
  // Build checks
  // ---------------------------------------------------------------------------
  // Table hashes keep low bits, so hashed and account tables need a power of
  // two for their depth
  localparam bit SIZES_POW2 = ((N_SYMBOLS & (N_SYMBOLS - 1)) == 0) &&
      ((N_ACCOUNTS & (N_ACCOUNTS - 1)) == 0) && ((N_ORDERS & (N_ORDERS - 1)) == 0) &&
      ((N_PAIRS & (N_PAIRS - 1)) == 0);

  if (!SIZES_POW2) begin : g_size_error
    $error("N_SYMBOLS, N_ACCOUNTS, N_ORDERS and N_PAIRS must be powers of two");
  end

  // Self-trade levels live beside the pair slots
  if (STP_LEVELS == 1 || STP_LEVELS > 8) begin : g_stp_levels_error
    $error("STP_LEVELS must be 0 or 2 to 8");
  end

  if (STP_EN && !PAIR_LIMIT_EN) begin : g_stp_pair_error
    $error("STP_LEVELS must be 0 when PAIR_LIMIT_EN is 0");
  end

  // The audit record and BUILD1 carry firm and trader in 6 and 12 bits
  if (N_FIRMS < 1 || N_FIRMS > 64) begin : g_firms_error
    $error("N_FIRMS must be 1 to 64");
  end

  if (N_TRADERS < 16 || N_TRADERS > 4096) begin : g_traders_error
    $error("N_TRADERS must be 16 to 4096");
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  pbr_chan_if #(.T(req_t)) req_c[N_PORTS] ();
  pbr_chan_if #(.T(beat_t)) payload_c[N_PORTS] ();
  pbr_chan_if #(.T(rpt_req_t)) rpt_c ();
  pbr_chan_if #(.T(ctl_req_t)) ctl_c ();
  pbr_chan_if #(.T(walk_req_t)) walk_c ();
  pbr_chan_if #(.T(op_t)) issue_c ();
  pbr_chan_if #(.T(sym_res_t)) sym_c ();
  pbr_chan_if #(.T(static_res_t)) static_c ();
  pbr_chan_if #(.T(verdict_t)) verdict_c ();
  pbr_chan_if #(.T(sym_cmd_t)) sym_cmd_c ();
  pbr_chan_if #(.T(audit_evt_t)) evt_c ();
  pbr_cfg_if cfg_c ();

  logic                                            cfg_busy;
  logic                                            kill_global;
  logic           [N_SESSIONS-1:0]                 kill_session;
  sym_status_e                                     sym_status;
  logic                                            sym_clear_valid;
  logic           [ SYM_IDX_W-1:0]                 sym_clear_index;
  logic                                            sym_clear_done;
  logic           [     SEQ_W-1:0]                 next_seq;
  logic           [   N_PORTS-1:0]                 resp_credit;
  logic                                            audit_credit;
  logic                                            ref_dropped;
  logic                                            walk_request;
  logic                                            walk_active;
  logic                                            pass_waiting;
  kill_kind_map_t                                  cancel_enable;
  probe_result_t                                   probe_result;
  logic           [N_SESSIONS-1:0]                 gen_credit;
  logic           [N_SESSIONS-1:0][GEN_ROOM_W-1:0] cancel_room;

  // ---------------------------------------------------------------------------
  // Ingress adapters
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < N_PORTS; p++) begin : g_ingress
    pbr_ingress #(
        .PORT_INDEX(p)
    ) u_ingress (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (init_done),
        .s_tvalid(s_order_tvalid[p]),
        .s_tready(s_order_tready[p]),
        .s_tdata (s_order_tdata[p]),
        .s_tkeep (s_order_tkeep[p]),
        .s_tlast (s_order_tlast[p]),
        .payload (payload_c[p]),
        .req     (req_c[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Execution report ingest
  // ---------------------------------------------------------------------------
  pbr_report_ingest u_report_ingest (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (init_done),
      .s_tvalid(s_rpt_tvalid),
      .s_tready(s_rpt_tready),
      .s_tdata (s_rpt_tdata),
      .report  (rpt_c)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  pbr_sequencer u_sequencer (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (init_done),
      .tod         (tod),
      .req         (req_c),
      .report      (rpt_c),
      .control     (ctl_c),
      .walk        (walk_c),
      .issue       (issue_c),
      .resp_credit (resp_credit),
      .audit_credit(audit_credit),
      .next_seq    (next_seq)
  );

  // ---------------------------------------------------------------------------
  // Mass-cancel walker
  // ---------------------------------------------------------------------------
  pbr_mass_cancel u_mass_cancel (
      .clk         (clk),
      .rst_n       (rst_n),
      .walk_request(walk_request),
      .walk_active (walk_active),
      .pass_waiting(pass_waiting),
      .walk        (walk_c),
      .probe_result(probe_result),
      .verdict     (verdict_c),
      .cancel_room (cancel_room)
  );

  // ---------------------------------------------------------------------------
  // Symbol resolver
  // ---------------------------------------------------------------------------
  pbr_symbol_resolver u_symbol_resolver (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue_c),
      .result     (sym_c),
      .cmd        (sym_cmd_c),
      .status     (sym_status),
      .clear_valid(sym_clear_valid),
      .clear_index(sym_clear_index),
      .clear_done (sym_clear_done),
      .cfg        (cfg_c)
  );

  // ---------------------------------------------------------------------------
  // Static checks, reference and band table
  // ---------------------------------------------------------------------------
  pbr_static_check u_static_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .tod         (tod),
      .issue       (issue_c),
      .sym         (sym_c),
      .result      (static_c),
      .cfg         (cfg_c),
      .cfg_busy    (cfg_busy),
      .kill_global (kill_global),
      .kill_session(kill_session),
      .s_ref_tvalid(s_ref_tvalid),
      .s_ref_tready(s_ref_tready),
      .s_ref_tdata (s_ref_tdata),
      .ref_dropped (ref_dropped)
  );

  // ---------------------------------------------------------------------------
  // Commit group
  // ---------------------------------------------------------------------------
  pbr_commit_group u_commit_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue_c),
      .stat         (static_c),
      .verdict      (verdict_c),
      .probe_result (probe_result),
      .cfg          (cfg_c),
      .kill_global  (kill_global),
      .kill_session (kill_session),
      .cancel_enable(cancel_enable),
      .gen_credit   (gen_credit),
      .cancel_room  (cancel_room)
  );


  // ---------------------------------------------------------------------------
  // Response generator
  // ---------------------------------------------------------------------------
  pbr_response u_response (
      .clk        (clk),
      .rst_n      (rst_n),
      .verdict    (verdict_c),
      .m_tvalid   (m_resp_tvalid),
      .m_tready   (m_resp_tready),
      .m_tdata    (m_resp_tdata),
      .m_tkeep    (m_resp_tkeep),
      .m_tlast    (m_resp_tlast),
      .resp_credit(resp_credit)
  );

  // ---------------------------------------------------------------------------
  // Audit generator
  // ---------------------------------------------------------------------------
  if (AUDIT_EN) begin : g_audit
    pbr_audit u_audit (
        .clk         (clk),
        .rst_n       (rst_n),
        .verdict     (verdict_c),
        .evt         (evt_c),
        .m_tvalid    (m_audit_tvalid),
        .m_tready    (m_audit_tready),
        .m_tdata     (m_audit_tdata),
        .audit_credit(audit_credit)
    );
  end else begin : g_no_audit
    assign evt_c.ready    = 1'b1;
    assign m_audit_tvalid = 1'b0;
    assign m_audit_tdata  = '0;
    assign audit_credit   = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Egress switch
  // ---------------------------------------------------------------------------
  pbr_egress u_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .payload   (payload_c),
      .verdict   (verdict_c),
      .m_tvalid  (m_sess_tvalid),
      .m_tready  (m_sess_tready),
      .m_tdata   (m_sess_tdata),
      .m_tkeep   (m_sess_tkeep),
      .m_tlast   (m_sess_tlast),
      .m_tid     (m_sess_tid),
      .gen_credit(gen_credit)
  );

  // ---------------------------------------------------------------------------
  // Control and kill
  // ---------------------------------------------------------------------------
  pbr_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .tod           (tod),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .kill_in       (kill_in),
      .init_done     (init_done),
      .cfg           (cfg_c),
      .cfg_busy      (cfg_busy),
      .kill_global   (kill_global),
      .kill_session  (kill_session),
      .cancel_enable (cancel_enable),
      .walk_request  (walk_request),
      .walk_active   (walk_active),
      .pass_waiting  (pass_waiting),
      .sym_cmd       (sym_cmd_c),
      .sym_status    (sym_status),
      .clear_valid   (sym_clear_valid),
      .clear_index   (sym_clear_index),
      .clear_done    (sym_clear_done),
      .ctl           (ctl_c),
      .verdict       (verdict_c),
      .next_seq      (next_seq),
      .evt           (evt_c),
      .ref_dropped   (ref_dropped)
  );

endmodule
