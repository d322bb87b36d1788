// =============================================================================
// tb_pbr_regs.sv : register header against the running RTL
// =============================================================================

module tb_pbr_regs;

  import pbr_pkg::*;

  import "DPI-C" function int pbr_regs_count();
  import "DPI-C" function string pbr_regs_name(input int i);
  import "DPI-C" function int pbr_regs_offset(input int i);
  import "DPI-C" function int pbr_regs_access(input int i);
  import "DPI-C" function int pbr_constants_count();
  import "DPI-C" function string pbr_constants_name(input int i);
  import "DPI-C" function int pbr_constants_value(input int i);
  import "DPI-C" function int pbr_regs_port_approved(input int port);
  import "DPI-C" function int pbr_regs_port_rejected(input int port);
  import "DPI-C" function int pbr_regs_reason_rejected(input int reason);
  import "DPI-C" function int pbr_regs_ctl_result(input int word);
  import "DPI-C" function int pbr_wide_count();
  import "DPI-C" function string pbr_wide_name(input int i);
  import "DPI-C" function longint pbr_wide_value(input int i);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_WO = 2;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // ---------------------------------------------------------------------------
  // Control unit with always-ready neighbours
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic [TIME_W-1:0] tod;
  logic kill_in;
  logic init_done;
  logic kill_global;
  logic [N_SESSIONS-1:0] kill_session;
  sym_status_e sym_status;
  logic clear_done;
  kill_kind_map_t cancel_enable;
  logic walk_request;
  logic walk_active;
  logic pass_waiting;

  always #5 clk = ~clk;

  tb_axil_master bus (.clk(clk));
  pbr_cfg_if cfg ();
  pbr_chan_if #(.T(sym_cmd_t)) sym_cmd ();
  pbr_chan_if #(.T(ctl_req_t)) ctl ();
  pbr_chan_if #(.T(verdict_t)) verdict ();
  pbr_chan_if #(.T(audit_evt_t)) evt ();

  pbr_control dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tod           (tod),
      .s_axil_awvalid(bus.awvalid),
      .s_axil_awready(bus.awready),
      .s_axil_awaddr (bus.awaddr),
      .s_axil_wvalid (bus.wvalid),
      .s_axil_wready (bus.wready),
      .s_axil_wdata  (bus.wdata),
      .s_axil_wstrb  (bus.wstrb),
      .s_axil_bvalid (bus.bvalid),
      .s_axil_bready (bus.bready),
      .s_axil_bresp  (bus.bresp),
      .s_axil_arvalid(bus.arvalid),
      .s_axil_arready(bus.arready),
      .s_axil_araddr (bus.araddr),
      .s_axil_rvalid (bus.rvalid),
      .s_axil_rready (bus.rready),
      .s_axil_rdata  (bus.rdata),
      .s_axil_rresp  (bus.rresp),
      .kill_in       (kill_in),
      .init_done     (init_done),
      .cfg           (cfg),
      .cfg_busy      (1'b0),
      .kill_global   (kill_global),
      .kill_session  (kill_session),
      .cancel_enable (cancel_enable),
      .walk_request  (walk_request),
      .walk_active   (walk_active),
      .pass_waiting  (pass_waiting),
      .sym_cmd       (sym_cmd),
      .sym_status    (sym_status),
      .clear_valid   (1'b0),
      .clear_index   ('0),
      .clear_done    (clear_done),
      .ctl           (ctl),
      .verdict       (verdict),
      .next_seq      (32'd0),
      .evt           (evt),
      .ref_dropped   (1'b0)
  );

  assign sym_cmd.ready = 1'b1;
  assign ctl.ready     = 1'b1;
  assign evt.ready     = 1'b1;
  assign verdict.ready = 1'b1;

  // Last commit, symbol command and control op seen
  cfg_table_e                   last_table;
  logic        [          31:0] last_index;
  logic        [           0:0] last_bit0;
  logic        [CFG_DATA_W-1:0] last_data;
  int unsigned                  commits;
  sym_cmd_e                     last_symbol;
  ctl_kind_e                    last_control;
  ctl_req_t                     last_request;
  logic        [CFG_DATA_W-1:0] last_map_data;
  logic        [          31:0] last_kill_scope;
  logic        [          31:0] last_kill_word;

  always @(posedge clk) begin
    tod <= tod + 1;
    if (cfg.valid) begin
      last_table <= cfg.table_id;
      last_index <= cfg.index;
      last_bit0  <= cfg.data[0];
      last_data  <= cfg.data;
      commits    <= commits + 1;
    end
    if (cfg.valid && cfg.table_id == CFG_ACCOUNT_FIRM) last_map_data <= cfg.data;
    if (evt.valid && evt.data.kind == AUD_KILL) begin
      last_kill_scope <= evt.data.index;
      last_kill_word  <= evt.data.data[31:0];
    end
    if (sym_cmd.valid) last_symbol <= sym_cmd.data.cmd;
    if (ctl.valid) begin
      last_control <= ctl.data.ctl;
      last_request <= ctl.data;
    end
    if (rst_n && clear_done) fail("index clear acknowledged without a request");
  end

  // ---------------------------------------------------------------------------
  // Header values
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int reg_offset[string];
  int reg_access[string];
  int header[string];
  longint unsigned header_wide[string];
  bit checked[string];

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  function automatic int value_of(input string name);
    if (!header.exists(name)) begin
      $error("header has no %s", name);
      errors++;
      return 0;
    end
    checked[name] = 1'b1;
    return header[name];
  endfunction

  function automatic longint unsigned wide_of(input string name);
    if (!header_wide.exists(name)) begin
      $error("header has no %s", name);
      errors++;
      return 0;
    end
    checked[name] = 1'b1;
    return header_wide[name];
  endfunction

  function automatic logic [15:0] offset_of(input string name);
    if (!reg_offset.exists(name)) begin
      $error("header has no register %s", name);
      errors++;
      return 16'hFFFF;
    end
    return 16'(reg_offset[name]);
  endfunction

  task automatic expect_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) fail($sformatf("%s: %08h, expected %08h", what, got, want));
  endtask

  task automatic expect_wide(input string name, input longint unsigned want);
    longint unsigned got;
    got = wide_of(name);
    if (got != want) fail($sformatf("%s: %016h, expected %016h", name, got, want));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bus.read(addr, data, resp);
    if (resp != 2'(value_of("RESP_OKAY"))) fail($sformatf("read %04h resp %0d", addr, resp));
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    bus.write(addr, data, resp);
    if (resp != 2'(value_of("RESP_OKAY"))) fail($sformatf("write %04h resp %0d", addr, resp));
  endtask

  // Field of a word under a header mask and shift
  function automatic logic [31:0] field(input logic [31:0] word, input string name);
    return (word & value_of({name, "_MASK"})) >> value_of({name, "_SHIFT"});
  endfunction

  // ---------------------------------------------------------------------------
  // Identification, build and registers
  // ---------------------------------------------------------------------------
  task automatic check_identity();
    logic [31:0] data;
    read_reg(offset_of("ID"), data);
    expect_equal("ID", data, value_of("ID_VALUE"));
    read_reg(offset_of("VERSION"), data);
    expect_equal("VERSION", data, value_of("VERSION_VALUE"));
    read_reg(offset_of("BUILD0"), data);
    expect_equal("BUILD0 ports", field(data, "BUILD0_N_PORTS"), N_PORTS);
    expect_equal("BUILD0 sessions", field(data, "BUILD0_N_SESSIONS"), N_SESSIONS);
    expect_equal("BUILD0 price", field(data, "BUILD0_PRICE_W"), PRICE_W);
    expect_equal("BUILD0 quantity", field(data, "BUILD0_QTY_W"), QTY_W);
    read_reg(offset_of("BUILD1"), data);
    expect_equal("BUILD1 throttle", 32'((data & value_of("BUILD1_THROTTLE_EN")) != 0),
                 32'(THROTTLE_EN));
    expect_equal("BUILD1 pair", 32'((data & value_of("BUILD1_PAIR_LIMIT_EN")) != 0),
                 32'(PAIR_LIMIT_EN));
    expect_equal("BUILD1 audit", 32'((data & value_of("BUILD1_AUDIT_EN")) != 0), 32'(AUDIT_EN));
    expect_equal("BUILD1 levels", field(data, "BUILD1_STP_LEVELS"), STP_LEVELS);
    expect_equal("BUILD1 firms", field(data, "BUILD1_N_FIRMS"), N_FIRMS);
    expect_equal("BUILD1 traders", field(data, "BUILD1_N_TRADERS"), N_TRADERS);
    read_reg(offset_of("N_SYMBOLS"), data);
    expect_equal("N_SYMBOLS", data, N_SYMBOLS);
    read_reg(offset_of("N_ACCOUNTS"), data);
    expect_equal("N_ACCOUNTS", data, N_ACCOUNTS);
    read_reg(offset_of("N_ORDERS"), data);
    expect_equal("N_ORDERS", data, N_ORDERS);
    read_reg(offset_of("N_PAIRS"), data);
    expect_equal("N_PAIRS", data, N_PAIRS);
  endtask

  task automatic check_registers();
    logic [31:0] data;
    logic [31:0] pattern;
    logic [31:0] mask;
    int seen[int];
    foreach (reg_offset[name]) begin
      if (reg_offset[name] % 4 != 0)
        fail($sformatf("%s offset %0h not aligned", name, reg_offset[name]));
      if (seen.exists(reg_offset[name])) fail($sformatf("%s offset used twice", name));
      seen[reg_offset[name]] = 1;

      // Every register answers OKAY; write-only ones read as zero
      read_reg(16'(reg_offset[name]), data);
      if (reg_access[name] == ACCESS_WO) expect_equal({name, " read"}, data, 0);

      if (reg_access[name] == ACCESS_RW) begin
        if (name == "KILL") mask = value_of("KILL_GLOBAL");
        else if (name == "SESSION_KILL") mask = (32'd1 << N_SESSIONS) - 1;
        else if (name == "CANCEL_ON_KILL") mask = (32'd1 << KILL_KINDS) - 1;
        else mask = 32'hFFFF_FFFF;
        for (int round = 0; round < 3; round++) begin
          pattern = (round == 0) ? 32'hFFFF_FFFF : (round == 1) ? 32'h0 : $urandom;
          write_reg(16'(reg_offset[name]), pattern);
          read_reg(16'(reg_offset[name]), data);
          expect_equal({name, " read-back"}, data, pattern & mask);
        end
        write_reg(16'(reg_offset[name]), 0);
      end
    end
    expect_equal("shadow words", value_of("SHADOW_WORDS"), 16);
    expect_equal("SHADOW15 offset", 32'(offset_of("SHADOW15")), 32'(offset_of("SHADOW0")) + 60);
  endtask

  task automatic check_status();
    logic [31:0] data;
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS init", data & value_of("STATUS_INIT_DONE"), value_of("STATUS_INIT_DONE"));
    write_reg(offset_of("KILL"), value_of("KILL_GLOBAL"));
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS kill", data & value_of("STATUS_KILL_GLOBAL"), value_of("STATUS_KILL_GLOBAL"
                 ));
    write_reg(offset_of("KILL"), 0);
    kill_in = 1'b1;
    repeat (4) @(posedge clk);
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS pin", data & value_of("STATUS_KILL_PIN"), value_of("STATUS_KILL_PIN"));
    kill_in = 1'b0;
    repeat (4) @(posedge clk);
    walk_active = 1'b1;
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS walk", data & value_of("STATUS_WALK_ACTIVE"), value_of("STATUS_WALK_ACTIVE"
                 ));
    walk_active = 1'b0;
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS walk idle", data & value_of("STATUS_WALK_ACTIVE"), 0);
    pass_waiting = 1'b1;
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS pass waiting", data & value_of("STATUS_PASS_WAITING"), value_of(
                 "STATUS_PASS_WAITING"));
    pass_waiting = 1'b0;
    read_reg(offset_of("STATUS"), data);
    expect_equal("STATUS no pass waiting", data & value_of("STATUS_PASS_WAITING"), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Commands with the header codes
  // ---------------------------------------------------------------------------
  task automatic check_commits();
    string names[11];
    cfg_table_e tables[11];
    int unsigned commits_before;
    logic [1:0] resp;
    names = '{
        "TABLE_ACCOUNT_ORDER",
        "TABLE_ACCOUNT_RISK",
        "TABLE_ACCOUNT_THROTTLE",
        "TABLE_SESSION_THROTTLE",
        "TABLE_SYMBOL_ATTR",
        "TABLE_TICK_CLASS",
        "TABLE_LOT_CLASS",
        "TABLE_STALE_LIMIT",
        "TABLE_REF_INVALIDATE",
        "TABLE_TRADER_RISK",
        "TABLE_FIRM_RISK"
    };
    tables = '{
        CFG_ACCOUNT_ORDER,
        CFG_ACCOUNT_RISK,
        CFG_ACCOUNT_THROTTLE,
        CFG_SESSION_THROTTLE,
        CFG_SYMBOL_ATTR,
        CFG_TICK_CLASS,
        CFG_LOT_CLASS,
        CFG_STALE_LIMIT,
        CFG_REF_INVALIDATE,
        CFG_TRADER_RISK,
        CFG_FIRM_RISK
    };
    foreach (names[k]) begin
      int unsigned count;
      // ACCOUNT_RISK writes the firm map ahead of the entry
      count = (tables[k] == CFG_ACCOUNT_RISK) ? 2 : 1;
      expect_equal(names[k], value_of(names[k]), 32'(tables[k]));
      commits_before = commits;
      write_reg(offset_of("COMMIT"), ((value_of(names[k]) << value_of("COMMIT_TABLE_SHIFT"
                )) & value_of("COMMIT_TABLE_MASK")) | ((0 << value_of("COMMIT_INDEX_SHIFT"
                )) & value_of("COMMIT_INDEX_MASK")));
      if (commits != commits_before + count || last_table != tables[k] || last_index != 0) begin
        fail($sformatf("COMMIT with %s gave table %0d", names[k], last_table));
      end
    end

    // Account kills have their own register, so COMMIT refuses their table
    commits_before = commits;
    bus.write(offset_of("COMMIT"), (32'(CFG_ACCOUNT_KILL) << value_of("COMMIT_TABLE_SHIFT"
              )) & value_of("COMMIT_TABLE_MASK"), resp);
    expect_equal("COMMIT of the account kill table", resp, value_of("RESP_SLVERR"));
    if (commits != commits_before) fail("COMMIT of the account kill table committed");

    // Index field at its highest account
    commits_before = commits;
    write_reg(offset_of("COMMIT"), (value_of("TABLE_ACCOUNT_ORDER") << value_of("COMMIT_TABLE_SHIFT"
              )) | (((N_ACCOUNTS - 1) << value_of("COMMIT_INDEX_SHIFT")) & value_of(
              "COMMIT_INDEX_MASK")));
    if (commits != commits_before + 1 || last_index != N_ACCOUNTS - 1) fail("COMMIT index field");

    commits_before = commits;
    write_reg(offset_of("ACCOUNT_KILL"), value_of("ACCOUNT_KILL_VALUE"
              ) | ((N_ACCOUNTS - 1) & value_of("ACCOUNT_KILL_ACCOUNT_MASK")));
    if (commits != commits_before + 1 || last_table != CFG_ACCOUNT_KILL || last_index != N_ACCOUNTS - 1 ||
        last_bit0 != 1'b1) begin
      fail("ACCOUNT_KILL fields");
    end
  endtask

  // Firm and trader kills and the scope of every kill record
  task automatic expect_kill_record(input string scope, input logic [31:0] word);
    repeat (3) @(posedge clk);
    expect_equal(scope, last_kill_scope, value_of(scope));
    expect_equal({scope, " word"}, last_kill_word, word);
  endtask

  task automatic check_kills();
    logic [31:0] word;
    logic [1:0] resp;
    int unsigned commits_before;

    word = value_of("FIRM_KILL_VALUE") | ((N_FIRMS - 1) & value_of("FIRM_KILL_FIRM_MASK"));
    commits_before = commits;
    write_reg(offset_of("FIRM_KILL"), word);
    if (commits != commits_before + 1 || last_table != CFG_FIRM_KILL || last_index != N_FIRMS - 1 ||
        last_bit0 != 1'b1) begin
      fail("FIRM_KILL fields");
    end
    expect_kill_record("KILL_SCOPE_FIRM", word);
    bus.write(offset_of("FIRM_KILL"), N_FIRMS & value_of("FIRM_KILL_FIRM_MASK"), resp);
    expect_equal("FIRM_KILL past the last firm", resp, value_of("RESP_SLVERR"));

    word = value_of("TRADER_KILL_VALUE") | ((N_TRADERS - 1) & value_of("TRADER_KILL_TRADER_MASK"));
    commits_before = commits;
    write_reg(offset_of("TRADER_KILL"), word);
    if (commits != commits_before + 1 || last_table != CFG_TRADER_KILL ||
        last_index != N_TRADERS - 1 || last_bit0 != 1'b1) begin
      fail("TRADER_KILL fields");
    end
    expect_kill_record("KILL_SCOPE_TRADER", word);
    bus.write(offset_of("TRADER_KILL"), N_TRADERS & value_of("TRADER_KILL_TRADER_MASK"), resp);
    expect_equal("TRADER_KILL past the last trader", resp, value_of("RESP_SLVERR"));

    word = 32'(N_ACCOUNTS - 1) & value_of("ACCOUNT_KILL_ACCOUNT_MASK");
    write_reg(offset_of("ACCOUNT_KILL"), word);
    expect_kill_record("KILL_SCOPE_ACCOUNT", word);
    write_reg(offset_of("KILL"), value_of("KILL_GLOBAL"));
    expect_kill_record("KILL_SCOPE_GLOBAL", value_of("KILL_GLOBAL"));
    write_reg(offset_of("KILL"), 0);
    write_reg(offset_of("SESSION_KILL"), 1);
    expect_kill_record("KILL_SCOPE_SESSION", 1);
    write_reg(offset_of("SESSION_KILL"), 0);
    kill_in = 1'b1;
    repeat (4) @(posedge clk);
    expect_kill_record("KILL_SCOPE_PIN", 1);
    kill_in = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // Each enable bit of CANCEL_ON_KILL reaches its kind, and a kill of that
  // kind then requests a walk
  int unsigned walk_requests;

  always @(posedge clk) if (rst_n && walk_request) walk_requests <= walk_requests + 1;

  task automatic check_cancel_on_kill();
    string names[KILL_KINDS];
    int    kinds[KILL_KINDS];
    int unsigned requests_before;
    names = '{
        "CANCEL_ON_KILL_GLOBAL",
        "CANCEL_ON_KILL_SESSION",
        "CANCEL_ON_KILL_ACCOUNT",
        "CANCEL_ON_KILL_FIRM",
        "CANCEL_ON_KILL_TRADER"
    };
    kinds = '{
        KILL_KIND_GLOBAL,
        KILL_KIND_SESSION,
        KILL_KIND_ACCOUNT,
        KILL_KIND_FIRM,
        KILL_KIND_TRADER
    };

    // Every kill so far was written with CANCEL_ON_KILL at 0
    expect_equal("walk requests with every enable clear", walk_requests, 0);
    foreach (names[k]) begin
      expect_equal(names[k], value_of(names[k]), 32'd1 << kinds[k]);
      write_reg(offset_of("CANCEL_ON_KILL"), value_of(names[k]));
      expect_equal({names[k], " output"}, 32'(cancel_enable), 32'd1 << kinds[k]);
      requests_before = walk_requests;
      case (kinds[k])
        KILL_KIND_GLOBAL: begin
          write_reg(offset_of("KILL"), value_of("KILL_GLOBAL"));
          write_reg(offset_of("KILL"), 0);
        end
        KILL_KIND_SESSION: begin
          write_reg(offset_of("SESSION_KILL"), 1);
          write_reg(offset_of("SESSION_KILL"), 0);
        end
        KILL_KIND_ACCOUNT: begin
          write_reg(offset_of("ACCOUNT_KILL"), value_of("ACCOUNT_KILL_VALUE"));
          write_reg(offset_of("ACCOUNT_KILL"), 0);
        end
        KILL_KIND_FIRM: begin
          write_reg(offset_of("FIRM_KILL"), value_of("FIRM_KILL_VALUE"));
          write_reg(offset_of("FIRM_KILL"), 0);
        end
        default: begin
          write_reg(offset_of("TRADER_KILL"), value_of("TRADER_KILL_VALUE"));
          write_reg(offset_of("TRADER_KILL"), 0);
        end
      endcase
      repeat (3) @(posedge clk);
      expect_equal({names[k], " walk requests"}, walk_requests - requests_before, 1);
    end
    write_reg(offset_of("CANCEL_ON_KILL"), 0);
    repeat (8) @(posedge clk);
  endtask

  // Firm of the account in word 8 of an ACCOUNT_RISK entry reaches the firm
  // map commit, and a firm past the build's range refuses the commit
  task automatic check_firm_field();
    logic [15:0] shadow;
    logic [31:0] mask;
    logic [31:0] commit;
    logic [1:0] resp;
    int unsigned commits_before;
    shadow = offset_of($sformatf("SHADOW%0d", value_of("ACCOUNT_RISK_FIRM_WORD")));
    mask = value_of("ACCOUNT_RISK_FIRM_MASK");
    commit = (value_of("TABLE_ACCOUNT_RISK") << value_of("COMMIT_TABLE_SHIFT")) |
        ((1 << value_of("COMMIT_INDEX_SHIFT")) & value_of("COMMIT_INDEX_MASK"));
    expect_equal("ACCOUNT_RISK_FIRM_WORD", 32'(shadow), 32'(offset_of("SHADOW8")));
    expect_equal("ACCOUNT_RISK_FIRM_MASK", mask, 32'h0000_FFFF);
    write_reg(shadow, 32'hFFFF_0000 | ((N_FIRMS - 1) & mask));
    commits_before = commits;
    write_reg(offset_of("COMMIT"), commit);
    if (commits != commits_before + 2 || last_table != CFG_ACCOUNT_RISK ||
        last_map_data[32*8+:16] != 16'(N_FIRMS - 1)) begin
      fail("ACCOUNT_RISK firm field");
    end
    write_reg(shadow, N_FIRMS & mask);
    commits_before = commits;
    bus.write(offset_of("COMMIT"), commit, resp);
    expect_equal("ACCOUNT_RISK with a firm past the range", resp, value_of("RESP_SLVERR"));
    if (commits != commits_before) fail("ACCOUNT_RISK with a firm past the range committed");
    write_reg(shadow, 0);
  endtask

  // STP enable in word 3 bit 0 of an ACCOUNT_RISK entry reaches the table commit
  localparam int unsigned STP_ENABLE_BIT = 32 * 3;

  task automatic check_stp_enable();
    logic [15:0] shadow;
    logic [31:0] enable;
    logic [31:0] commit;
    shadow = offset_of($sformatf("SHADOW%0d", value_of("ACCOUNT_RISK_STP_WORD")));
    enable = value_of("ACCOUNT_RISK_STP_ENABLE");
    commit = (value_of("TABLE_ACCOUNT_RISK") << value_of("COMMIT_TABLE_SHIFT")) |
        (((N_ACCOUNTS - 1) << value_of("COMMIT_INDEX_SHIFT")) & value_of("COMMIT_INDEX_MASK"));
    expect_equal("ACCOUNT_RISK_STP_WORD", 32'(shadow), 32'(offset_of("SHADOW3")));
    expect_equal("ACCOUNT_RISK_STP_ENABLE", enable, 1);
    for (int round = 0; round < 2; round++) begin
      write_reg(shadow, (round == 0) ? enable : 32'd0);
      write_reg(offset_of("COMMIT"), commit);
      if (last_table != CFG_ACCOUNT_RISK || last_data[STP_ENABLE_BIT] != (round == 0)) begin
        fail($sformatf("ACCOUNT_RISK STP enable committed as %0b", last_data[STP_ENABLE_BIT]));
      end
    end
  endtask

  // Short-exempt permission in word 4 bit 0 of an ACCOUNT_ORDER entry reaches
  // the table commit, with the rest of the word beside it
  localparam int unsigned EXEMPT_BIT = 32 * 4;

  task automatic check_order_exempt();
    logic [15:0] shadow;
    logic [31:0] exempt;
    logic [31:0] commit;
    logic [31:0] word;
    shadow = offset_of($sformatf("SHADOW%0d", value_of("ACCOUNT_ORDER_EXEMPT_WORD")));
    exempt = value_of("ACCOUNT_ORDER_EXEMPT");
    commit = (value_of("TABLE_ACCOUNT_ORDER") << value_of("COMMIT_TABLE_SHIFT")) |
        (((N_ACCOUNTS - 1) << value_of("COMMIT_INDEX_SHIFT")) & value_of("COMMIT_INDEX_MASK"));
    expect_equal("ACCOUNT_ORDER_EXEMPT_WORD", 32'(shadow), 32'(offset_of("SHADOW4")));
    expect_equal("ACCOUNT_ORDER_EXEMPT", exempt, 1);
    for (int round = 0; round < 2; round++) begin
      word = (round == 0) ? exempt : ~exempt;
      write_reg(shadow, word);
      write_reg(offset_of("COMMIT"), commit);
      if (last_table != CFG_ACCOUNT_ORDER || last_data[EXEMPT_BIT+:32] != word) begin
        fail($sformatf(
             "ACCOUNT_ORDER word 4 committed as %08h, written %08h", last_data[EXEMPT_BIT+:32], word
             ));
      end
    end
    write_reg(shadow, 0);
  endtask

  // Order flags and reference record fields against the package
  task automatic check_formats();
    expect_equal("ORDER_FLAGS_SHIFT", value_of("ORDER_FLAGS_SHIFT"), B0_FLAGS_LSB);
    expect_equal("ORDER_FLAG_LOCATE", value_of("ORDER_FLAG_LOCATE"), 32'd1 << FLAG_LOCATE);
    expect_equal("ORDER_FLAG_SHORT_EXEMPT", value_of("ORDER_FLAG_SHORT_EXEMPT"),
                 32'd1 << FLAG_SHORT_EXEMPT);
    expect_equal("ORDER_FLAG_GENERATED", value_of("ORDER_FLAG_GENERATED"), 32'd1 << FLAG_GENERATED);

    // Trader of a new order in beat 0 bits 63:48
    expect_equal("ORDER_TRADER_SHIFT", value_of("ORDER_TRADER_SHIFT"), 48);
    expect_wide("ORDER_TRADER_MASK", 64'hFFFF_0000_0000_0000);

    // Index in bits 31:0 and the bid in bits 127:64, as the record is specified
    expect_wide("REF_INDEX_MASK", 64'h0000_0000_FFFF_FFFF);
    expect_equal("REF_QUOTE_BID_WORD", value_of("REF_QUOTE_BID_WORD"), 1);
    expect_equal("REF_KIND_SHIFT", value_of("REF_KIND_SHIFT"), REF_KIND_LSB);
    expect_wide("REF_KIND_MASK", ((64'd1 << REF_KIND_W) - 1) << REF_KIND_LSB);
    expect_equal("REF_KIND_LAST_SALE", value_of("REF_KIND_LAST_SALE"), 32'(REF_KIND_LAST_SALE));
    expect_equal("REF_KIND_QUOTE", value_of("REF_KIND_QUOTE"), 32'(REF_KIND_QUOTE));
    expect_wide("REF_QUOTE_RESTRICTED", 64'd1 << REF_RESTRICT_BIT);
  endtask

  // Check bit names, rate buckets and the audit field against the package
  task automatic check_names();
    check_e check;
    string  name;
    check = check.first();
    forever begin
      name = check.name();
      expect_equal(name, value_of({"CHECK_", name.substr(4, name.len() - 1)}), 32'(check));
      if (check == check.last()) break;
      check = check.next();
    end

    expect_equal("RATE_SESSION_MESSAGE", value_of("RATE_SESSION_MESSAGE"),
                 32'd1 << RATE_SESSION_MESSAGE);
    expect_equal("RATE_SESSION_NOTIONAL", value_of("RATE_SESSION_NOTIONAL"),
                 32'd1 << RATE_SESSION_NOTIONAL);
    expect_equal("RATE_ACCOUNT_MESSAGE", value_of("RATE_ACCOUNT_MESSAGE"),
                 32'd1 << RATE_ACCOUNT_MESSAGE);
    expect_equal("RATE_ACCOUNT_NOTIONAL", value_of("RATE_ACCOUNT_NOTIONAL"),
                 32'd1 << RATE_ACCOUNT_NOTIONAL);

    // Decision record lane 7 bits 51:48
    expect_equal("AUDIT_RATE_LANE", value_of("AUDIT_RATE_LANE"), 7);
    expect_equal("AUDIT_RATE_SHIFT", value_of("AUDIT_RATE_SHIFT"), 48);
    expect_wide("AUDIT_RATE_MASK", 64'h000F_0000_0000_0000);

    // Short-sale parts in lane 7 bits 54:52
    expect_equal("SHORT_LOCATE", value_of("SHORT_LOCATE"), 32'd1 << SHORT_LOCATE);
    expect_equal("SHORT_AT_BID", value_of("SHORT_AT_BID"), 32'd1 << SHORT_AT_BID);
    expect_equal("SHORT_NO_BID", value_of("SHORT_NO_BID"), 32'd1 << SHORT_NO_BID);
    expect_equal("AUDIT_SHORT_LANE", value_of("AUDIT_SHORT_LANE"), 7);
    expect_equal("AUDIT_SHORT_SHIFT", value_of("AUDIT_SHORT_SHIFT"), 52);
    expect_wide("AUDIT_SHORT_MASK", 64'h0070_0000_0000_0000);

    // Trader [43:32], credit levels [46:44], kill levels [57:55] and firm
    // [63:58] of lane 7
    expect_equal("LEVEL_ACCOUNT", value_of("LEVEL_ACCOUNT"), 32'd1 << HIER_ACCOUNT);
    expect_equal("LEVEL_FIRM", value_of("LEVEL_FIRM"), 32'd1 << HIER_FIRM);
    expect_equal("LEVEL_TRADER", value_of("LEVEL_TRADER"), 32'd1 << HIER_TRADER);
    expect_equal("AUDIT_LEVEL_LANE", value_of("AUDIT_LEVEL_LANE"), 7);
    expect_equal("AUDIT_TRADER_SHIFT", value_of("AUDIT_TRADER_SHIFT"), 32);
    expect_wide("AUDIT_TRADER_MASK", 64'h0000_0FFF_0000_0000);
    expect_equal("AUDIT_CREDIT_SHIFT", value_of("AUDIT_CREDIT_SHIFT"), 44);
    expect_wide("AUDIT_CREDIT_MASK", 64'h0000_7000_0000_0000);
    expect_equal("AUDIT_KILL_SHIFT", value_of("AUDIT_KILL_SHIFT"), 55);
    expect_wide("AUDIT_KILL_MASK", 64'h0380_0000_0000_0000);
    expect_equal("AUDIT_FIRM_SHIFT", value_of("AUDIT_FIRM_SHIFT"), 58);
    expect_wide("AUDIT_FIRM_MASK", 64'hFC00_0000_0000_0000);
  endtask

  task automatic check_symbols();
    string commands[3];
    sym_cmd_e codes[3];
    string statuses[6];
    sym_status_e results[6];
    logic [31:0] data;
    int unsigned commits_before;
    commands = '{"SYM_CMD_INSERT", "SYM_CMD_DELETE", "SYM_CMD_SET_CLASS"};
    codes = '{SYM_CMD_INSERT, SYM_CMD_DELETE, SYM_CMD_SET_CLASS};
    statuses = '{
        "SYM_STATUS_IDLE",
        "SYM_STATUS_DONE",
        "SYM_STATUS_DUPLICATE",
        "SYM_STATUS_NOT_FOUND",
        "SYM_STATUS_FULL",
        "SYM_STATUS_BUSY"
    };
    results = '{
        SYM_ST_IDLE,
        SYM_ST_DONE,
        SYM_ST_DUPLICATE,
        SYM_ST_NOT_FOUND,
        SYM_ST_FULL,
        SYM_ST_BUSY
    };

    foreach (statuses[k]) begin
      sym_status = results[k];
      repeat (2) @(posedge clk);
      read_reg(offset_of("SYM_STATUS"), data);
      expect_equal(statuses[k], data & value_of("SYM_STATUS_MASK"), value_of(statuses[k]));
    end
    sym_status = SYM_ST_DONE;

    // Without a clear request from the resolver no command commits anything
    commits_before = commits;
    foreach (commands[k]) begin
      expect_equal(commands[k], value_of(commands[k]), 32'(codes[k]));
      write_reg(offset_of("SHADOW2"), 1);
      fork
        write_reg(offset_of("SYM_CMD"), value_of(commands[k]) & value_of("SYM_CMD_MASK"));
        begin
          wait (sym_cmd.valid);
          @(posedge clk);
          sym_status <= SYM_ST_BUSY;
          repeat (3) @(posedge clk);
          sym_status <= SYM_ST_DONE;
        end
      join
      repeat (4) @(posedge clk);
      if (last_symbol != codes[k]) fail($sformatf("SYM_CMD %s sent %0d", commands[k], last_symbol));
    end
    if (commits != commits_before) fail("symbol command committed without a clear request");

    // Bad index is reported by control itself
    write_reg(offset_of("SHADOW2"), N_SYMBOLS);
    write_reg(offset_of("SYM_CMD"), value_of("SYM_CMD_INSERT"));
    repeat (4) @(posedge clk);
    read_reg(offset_of("SYM_STATUS"), data);
    expect_equal("SYM_STATUS_BAD_INDEX", data, value_of("SYM_STATUS_BAD_INDEX"));
  endtask

  task automatic check_controls();
    string names[7];
    ctl_kind_e codes[7];
    logic [31:0] data;
    verdict_t v;
    names = '{
        "CTL_READ_ACCOUNT",
        "CTL_READ_PAIR",
        "CTL_LOAD_POSITION",
        "CTL_READ_ORDER",
        "CTL_READ_THROTTLE",
        "CTL_READ_TRADER",
        "CTL_READ_FIRM"
    };
    codes = '{
        CTL_READ_ACCOUNT,
        CTL_READ_PAIR,
        CTL_LOAD_POSITION,
        CTL_READ_ORDER,
        CTL_READ_THROTTLE,
        CTL_READ_TRADER,
        CTL_READ_FIRM
    };
    // The last firm, which every build's account and trader ranges hold too
    write_reg(offset_of("SHADOW0"), N_FIRMS - 1);
    foreach (names[k]) begin
      expect_equal(names[k], value_of(names[k]), 32'(codes[k]));
      write_reg(offset_of("CTL_OP"), value_of(names[k]) & value_of("CTL_OP_MASK"));
      @(posedge clk);
      if (last_control != codes[k]) fail($sformatf("CTL_OP %s sent %0d", names[k], last_control));
      if (codes[k] == CTL_READ_TRADER && last_request.trader != TRADER_W'(N_FIRMS - 1)) begin
        fail("CTL_READ_TRADER argument");
      end
      if (codes[k] == CTL_READ_FIRM && last_request.firm != FIRM_W'(N_FIRMS - 1)) begin
        fail("CTL_READ_FIRM argument");
      end
      read_reg(offset_of("CTL_STATUS"), data);
      expect_equal("CTL_STATUS_BUSY", data & value_of("CTL_STATUS_BUSY"), value_of("CTL_STATUS_BUSY"
                   ));

      v = '0;
      v.kind = OP_CONTROL;
      v.ctl_ok = 1'b1;
      for (int w = 0; w < 4; w++) v.ctl_data[w] = {32'(2 * w + 1 + 16 * k), 32'(2 * w + 16 * k)};
      verdict.data  <= v;
      verdict.valid <= 1'b1;
      @(posedge clk);
      verdict.valid <= 1'b0;
      repeat (2) @(posedge clk);
      read_reg(offset_of("CTL_STATUS"), data);
      expect_equal("CTL_STATUS_OK", data, value_of("CTL_STATUS_OK"));
      for (int w = 0; w < value_of("CTL_RESULT_WORDS"); w++) begin
        read_reg(16'(pbr_regs_ctl_result(w)), data);
        expect_equal("CTL_RESULT", data, 32'(w + 16 * k));
      end
    end
  endtask

  task automatic check_counters();
    logic [31:0] data;
    logic [1:0] resp;
    verdict_t v;
    for (int p = 0; p < N_PORTS; p++) begin
      for (int n = 0; n <= p; n++) begin
        v = '0;
        v.kind = OP_NEW;
        v.port = PORT_W'(p);
        v.approve = 1'b1;
        verdict.data  <= v;
        verdict.valid <= 1'b1;
        @(posedge clk);
        v.approve = 1'b0;
        v.fail = 32'd1 << ((p + n) % value_of("REASON_CODES"));
        verdict.data <= v;
        @(posedge clk);
      end
    end
    verdict.valid <= 1'b0;

    // Generated cancels count on their own counter when sent, and on no port
    for (int n = 0; n < 5; n++) begin
      v = '0;
      v.kind = OP_CANCEL;
      v.port = PORT_W'(n % N_PORTS);
      v.generated = 1'b1;
      v.approve = (n % 2 == 0);
      v.gen_outcome = v.approve ? GEN_SENT : GEN_NO_ROOM;
      verdict.data  <= v;
      verdict.valid <= 1'b1;
      @(posedge clk);
    end
    verdict.valid <= 1'b0;
    repeat (4) @(posedge clk);
    read_reg(offset_of("GEN_CANCELS"), data);
    expect_equal("GEN_CANCELS", data, 3);
    for (int p = 0; p < N_PORTS; p++) begin
      read_reg(16'(pbr_regs_port_approved(p)), data);
      expect_equal("PORT_APPROVED", data, p + 1);
      read_reg(16'(pbr_regs_port_rejected(p)), data);
      expect_equal("PORT_REJECTED", data, p + 1);
    end
    bus.read(16'(pbr_regs_port_approved(N_PORTS)), data, resp);
    if (resp != 2'(value_of("RESP_SLVERR"))) fail("port counter past the last port is mapped");
    for (int r = 0; r < 32; r++) begin
      int expected;
      expected = 0;
      for (int p = 0; p < N_PORTS; p++) begin
        for (int n = 0; n <= p; n++) if ((p + n) % 32 == r) expected++;
      end
      read_reg(16'(pbr_regs_reason_rejected(r)), data);
      expect_equal("REASON_REJECTED", data, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    tod = '0;
    kill_in = 1'b0;
    sym_status = SYM_ST_IDLE;
    commits = 0;
    walk_requests = 0;
    walk_active = 1'b0;
    pass_waiting = 1'b0;
    verdict.valid = 1'b0;
    verdict.data = '0;

    for (int i = 0; i < pbr_regs_count(); i++) begin
      reg_offset[pbr_regs_name(i)] = pbr_regs_offset(i);
      reg_access[pbr_regs_name(i)] = pbr_regs_access(i);
    end
    for (int i = 0; i < pbr_constants_count(); i++)
    header[pbr_constants_name(i)] = pbr_constants_value(i);
    for (int i = 0; i < pbr_wide_count(); i++) header_wide[pbr_wide_name(i)] = pbr_wide_value(i);

    rst_n = 1'b0;
    bus.idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    check_identity();
    check_registers();
    check_status();
    check_commits();
    check_kills();
    check_cancel_on_kill();
    check_firm_field();
    check_stp_enable();
    check_order_exempt();
    check_formats();
    check_names();
    check_symbols();
    check_controls();
    check_counters();

    // Every header value must have been checked
    foreach (header[name]) begin
      if (!checked.exists(name)) fail($sformatf("header value %s was not checked", name));
    end
    foreach (header_wide[name]) begin
      if (!checked.exists(name)) fail($sformatf("header value %s was not checked", name));
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_pbr_regs: %0d registers, %0d values", reg_offset.size(),
               header.size() + header_wide.size());
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
