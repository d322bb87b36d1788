// =============================================================================
// tb_pbr_control.sv : control and kill unit test
// =============================================================================

module tb_pbr_control;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map as the testbench expects it
  // ---------------------------------------------------------------------------
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_VERSION = 16'h0004;
  localparam logic [15:0] R_BUILD0 = 16'h0008;
  localparam logic [15:0] R_BUILD1 = 16'h000C;
  localparam logic [15:0] R_N_SYMBOLS = 16'h0010;
  localparam logic [15:0] R_N_ACCOUNTS = 16'h0014;
  localparam logic [15:0] R_N_ORDERS = 16'h0018;
  localparam logic [15:0] R_N_PAIRS = 16'h001C;
  localparam logic [15:0] R_STATUS = 16'h0020;
  localparam logic [15:0] R_KILL = 16'h0024;
  localparam logic [15:0] R_SESSION_KILL = 16'h0028;
  localparam logic [15:0] R_ACCOUNT_KILL = 16'h002C;
  localparam logic [15:0] R_FIRM_KILL = 16'h0030;
  localparam logic [15:0] R_TRADER_KILL = 16'h0034;
  localparam logic [15:0] R_CANCEL_ON_KILL = 16'h0038;
  localparam logic [15:0] R_SHADOW0 = 16'h0040;
  localparam logic [15:0] R_COMMIT = 16'h0080;
  localparam logic [15:0] R_SYM_CMD = 16'h0090;
  localparam logic [15:0] R_SYM_STATUS = 16'h0094;
  localparam logic [15:0] R_CTL_OP = 16'h00A0;
  localparam logic [15:0] R_CTL_STATUS = 16'h00A4;
  localparam logic [15:0] R_CTL_RESULT0 = 16'h00C0;
  localparam logic [15:0] R_PORT_COUNT = 16'h0100;
  localparam logic [15:0] R_REASON_COUNT = 16'h0200;
  localparam logic [15:0] R_REPORT_COUNT = 16'h0280;
  localparam logic [15:0] R_REF_DROPPED = 16'h0290;
  localparam logic [15:0] R_GEN_CANCELS = 16'h0294;

  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;

  localparam longint SWEEP_CYCLES = longint'(SWEEP_DEPTH);
  // The test runs about ten init sweeps, which dominate at the large builds
  localparam longint WATCHDOG_CYCLES = 400000 + 12 * SWEEP_CYCLES;
  localparam longint KILL_SAMPLE = longint'(SAMPLE_KILL);
  localparam longint RISK_SAMPLE = longint'(SAMPLE_ACCOUNT_RISK);
  localparam longint MAP_SAMPLE = longint'(SAMPLE_ACCOUNT_FIRM);
  localparam longint LEVEL_KILL_SAMPLE = longint'(SAMPLE_LEVEL_KILL);

  // Firm field of an ACCOUNT_RISK entry, SHADOW8[15:0]
  localparam int FIRM_WORD = 8;

  // ---------------------------------------------------------------------------
  // Design under test and its surroundings
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic [TIME_W-1:0] tod;
  logic kill_in;
  logic init_done;
  logic cfg_busy;
  logic kill_global;
  logic [N_SESSIONS-1:0] kill_session;
  sym_status_e sym_status;
  logic clear_valid;
  logic [SYM_IDX_W-1:0] clear_index;
  logic clear_done;
  logic [SEQ_W-1:0] next_seq;
  logic ref_dropped;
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
      .cfg_busy      (cfg_busy),
      .kill_global   (kill_global),
      .kill_session  (kill_session),
      .cancel_enable (cancel_enable),
      .walk_request  (walk_request),
      .walk_active   (walk_active),
      .pass_waiting  (pass_waiting),
      .sym_cmd       (sym_cmd),
      .sym_status    (sym_status),
      .clear_valid   (clear_valid),
      .clear_index   (clear_index),
      .clear_done    (clear_done),
      .ctl           (ctl),
      .verdict       (verdict),
      .next_seq      (next_seq),
      .evt           (evt),
      .ref_dropped   (ref_dropped)
  );

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  logic [31:0] shadow_model[16];
  logic kill_model;
  logic [N_SESSIONS-1:0] session_kill_model;
  logic [31:0] approve_model[N_PORTS];
  logic [31:0] reject_model[N_PORTS];
  logic [31:0] reason_model[32];
  logic [31:0] outcome_model[4];
  logic [31:0] dropped_model;
  logic [31:0] generated_model;

  int unsigned errors;

  function automatic int unsigned sample_of(input cfg_table_e table_id);
    case (table_id)
      CFG_ACCOUNT_ORDER: return SAMPLE_ACCOUNT_ORDER;
      CFG_ACCOUNT_RISK: return SAMPLE_ACCOUNT_RISK;
      CFG_ACCOUNT_THROTTLE: return SAMPLE_THROTTLE;
      CFG_SESSION_THROTTLE: return SAMPLE_THROTTLE;
      CFG_SYMBOL_ATTR: return SAMPLE_SYMBOL_ATTR;
      CFG_TICK_CLASS: return SAMPLE_CLASS;
      CFG_LOT_CLASS: return SAMPLE_CLASS;
      CFG_STALE_LIMIT: return SAMPLE_STALE;
      CFG_REF_INVALIDATE: return SAMPLE_REFERENCE;
      CFG_TRADER_RISK: return SAMPLE_LEVEL_RISK;
      CFG_FIRM_RISK: return SAMPLE_LEVEL_RISK;
      default: return SAMPLE_KILL;
    endcase
  endfunction

  function automatic int unsigned table_depth(input cfg_table_e table_id);
    case (table_id)
      CFG_ACCOUNT_ORDER, CFG_ACCOUNT_RISK, CFG_ACCOUNT_THROTTLE: return N_ACCOUNTS;
      CFG_SESSION_THROTTLE: return N_SESSIONS;
      CFG_SYMBOL_ATTR, CFG_REF_INVALIDATE: return N_SYMBOLS;
      CFG_TICK_CLASS, CFG_LOT_CLASS: return 16;
      CFG_STALE_LIMIT: return 1;
      CFG_TRADER_RISK: return N_TRADERS;
      CFG_FIRM_RISK: return N_FIRMS;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned lowest_bit(input logic [31:0] value);
    for (int b = 0; b < 32; b++) begin
      if (value[b]) return b;
    end
    return 0;
  endfunction

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle logs, indexed by the cycle that ends at a clock edge
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    cfg_table_e table_id;
    logic [31:0] index;
    logic [CFG_DATA_W-1:0] data;
  } commit_t;

  typedef struct {
    longint cycle;
    audit_evt_t record;
  } record_t;

  logic clear_valid_before;
  logic [SEQ_W-1:0] seq_log[longint];
  logic [TIME_W-1:0] tod_log[longint];
  logic busy_log[longint];
  logic kill_global_log[longint];
  logic [N_SESSIONS-1:0] kill_session_log[longint];
  logic bvalid_log[longint];
  commit_t commit_queue[$];
  record_t record_queue[$];
  longint clear_request_queue[$];
  longint clear_done_queue[$];
  longint reset_end_cycle;

  always @(posedge clk) begin
    longint c;
    c = bus.cycle;
    seq_log[c] = next_seq;
    tod_log[c] = tod;
    busy_log[c] = cfg_busy;
    kill_global_log[c] = kill_global;
    kill_session_log[c] = kill_session;
    bvalid_log[c] = bus.bvalid;
    if (rst_n) begin
      if (cfg.valid) begin
        commit_queue.push_back('{c, cfg.table_id, cfg.index, cfg.data});
        if (cfg.sweep || !init_done) fail($sformatf("commit in cycle %0d during the sweep", c));
        if (busy_log.exists(c - 1) && busy_log[c-1])
          fail($sformatf("commit in cycle %0d while busy", c));
      end
      if (evt.valid && evt.ready) record_queue.push_back('{c, evt.data});
      if (clear_valid && !clear_valid_before) clear_request_queue.push_back(c);
      if (clear_done) begin
        clear_done_queue.push_back(c);
        if (!clear_valid) fail($sformatf("clear acknowledged in cycle %0d without a request", c));
      end
    end
    clear_valid_before = clear_valid;
  end

  // Sweep: high from the first cycle after reset, one address per cycle
  always @(posedge clk) begin
    longint offset;
    offset = bus.cycle - reset_end_cycle;
    if (rst_n && offset >= 0) begin
      if (offset < SWEEP_CYCLES) begin
        if (!cfg.sweep || cfg.sweep_addr != SWEEP_W'(offset) || init_done) begin
          fail($sformatf(
               "sweep offset %0d: sweep %0b addr %0d init_done %0b",
               offset,
               cfg.sweep,
               cfg.sweep_addr,
               init_done
               ));
        end
      end else if (cfg.sweep || !init_done) begin
        fail($sformatf("sweep offset %0d: sweep %0b init_done %0b", offset, cfg.sweep, init_done));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Kill pin model
  // ---------------------------------------------------------------------------
  // Two-flop synchronizer, edge detect and the record rule of the Kill
  // section. Each pin record that leaves is compared here as it is taken.
  typedef struct {
    logic valid;
    logic [31:0] count;
    logic value;
    logic [SEQ_W-1:0] seq;
    logic [TIME_W-1:0] now;
  } pin_model_t;

  logic pin_stage;
  logic pin_synced;
  logic pin_before;
  pin_model_t pin_waiting;
  pin_model_t pin_held;
  longint pin_edges;
  longint pin_counted;
  longint pin_records;
  longint pin_edge_cycles[$];
  logic ready_on_pin_edge;

  always @(posedge clk) begin
    longint c;
    logic pin_edge;
    logic pin_taken;
    pin_model_t counted;
    c = bus.cycle;
    if (!rst_n) begin
      pin_stage  <= 1'b0;
      pin_synced <= 1'b0;
      pin_before <= 1'b0;
      pin_waiting = '{1'b0, 32'd0, 1'b0, '0, '0};
      pin_held    = '{1'b0, 32'd0, 1'b0, '0, '0};
      pin_edges   = 0;
      pin_counted = 0;
      pin_records = 0;
      pin_edge_cycles.delete();
    end else begin
      pin_edge  = pin_synced != pin_before;
      pin_taken = evt.valid && evt.ready && evt.data.kind == AUD_KILL && evt.data.index == 3;

      if (pin_taken) begin
        if (!pin_waiting.valid) begin
          fail($sformatf("pin record taken in cycle %0d with none expected", c));
        end else if (evt.data.data[63:32] != pin_waiting.count ||
                     evt.data.data[0] != pin_waiting.value || evt.data.data[31:1] != '0 ||
                     evt.data.data[255:64] != '0 || evt.data.seq_first != pin_waiting.seq ||
                     evt.data.now != pin_waiting.now) begin
          fail($sformatf(
               "pin record in cycle %0d: count %0d value %0b seq %0d time %0d, expected %0d %0b %0d %0d",
               c,
               evt.data.data[63:32],
               evt.data.data[0],
               evt.data.seq_first,
               evt.data.now,
               pin_waiting.count,
               pin_waiting.value,
               pin_waiting.seq,
               pin_waiting.now
               ));
        end
        pin_counted += longint'(evt.data.data[63:32]);
        pin_records++;
      end

      // This cycle's edge joins the held record, which moves up when the
      // waiting place is free at the clock edge
      counted = pin_held;
      if (pin_edge) begin
        pin_edges++;
        pin_edge_cycles.push_back(c);
        if (!counted.valid) begin
          counted.valid = 1'b1;
          counted.count = 32'd0;
          counted.seq   = seq_log[c+1-KILL_SAMPLE];
          counted.now   = tod;
        end
        if (counted.count != 32'hFFFF_FFFF) counted.count++;
        counted.value = pin_synced;
      end
      if (!pin_waiting.valid || pin_taken) begin
        pin_waiting = counted;
        pin_held    = '{1'b0, 32'd0, 1'b0, '0, '0};
      end else begin
        pin_held = counted;
      end

      pin_before <= pin_synced;
      pin_synced <= pin_stage;
      pin_stage  <= kill_in;
    end
  end

  function automatic logic [255:0] pin_data(input logic [31:0] count, input logic value);
    return 256'({count, 31'd0, value});
  endfunction

  task automatic check_pin_totals(input string what);
    if (pin_waiting.valid || pin_held.valid || pin_edges != pin_counted) begin
      fail($sformatf(
           "%s: %0d pin edges, %0d counted in %0d records, waiting %0b held %0b",
           what,
           pin_edges,
           pin_counted,
           pin_records,
           pin_waiting.valid,
           pin_held.valid
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stand-ins for the units around control
  // ---------------------------------------------------------------------------
  int unsigned seq_percent;
  int unsigned busy_max;
  logic busy_all_tables;
  int unsigned busy_left;
  int unsigned event_percent;
  int unsigned symbol_ready_percent;
  int unsigned control_ready_percent;
  int unsigned traffic_percent;
  int unsigned dropped_percent;
  sym_status_e symbol_result;
  int unsigned symbol_busy_cycles;
  int unsigned symbol_left;
  longint symbol_done_cycle;
  int unsigned clear_wait;
  int unsigned clear_left;
  logic clear_owed;
  sym_cmd_t symbol_taken[$];
  ctl_req_t control_taken[$];
  int unsigned control_delay;
  int unsigned control_left;
  logic control_pending;
  logic control_ok_next;
  logic [3:0][63:0] control_data_next;

  // Sequence numbers, time of day and derived-constant busy. The stress
  // mode raises busy after every commit but the firm map write, which the
  // design follows with its ACCOUNT_RISK write two cycles later whatever
  // busy shows, and after which no unit raises busy.
  always @(posedge clk) begin
    tod <= tod + 64'd3;
    if ($urandom_range(99) < seq_percent) next_seq <= next_seq + 1'b1;
    if (cfg.valid && rst_n && cfg.table_id != CFG_ACCOUNT_FIRM &&
        (busy_all_tables || cfg.table_id inside {CFG_TICK_CLASS, CFG_LOT_CLASS}) && busy_max > 0) begin
      cfg_busy  <= 1'b1;
      busy_left <= $urandom_range(busy_max - 1);
    end else if (busy_left > 0) begin
      busy_left <= busy_left - 1;
    end else begin
      cfg_busy <= 1'b0;
    end
    if (ready_on_pin_edge) evt.ready <= pin_stage != pin_synced;
    else evt.ready <= ($urandom_range(99) < event_percent);
  end

  // Symbol resolver: busy from the cycle after it takes a command. An insert
  // that passes its checks (done or full) asks for the index clear after
  // clear_wait cycles and holds the request until the acknowledge.
  always @(posedge clk) begin
    sym_cmd.ready <= ($urandom_range(99) < symbol_ready_percent);
    if (!rst_n) begin
      sym_status  <= SYM_ST_IDLE;
      clear_valid <= 1'b0;
      clear_owed  <= 1'b0;
    end else if (sym_cmd.valid && sym_cmd.ready) begin
      symbol_taken.push_back(sym_cmd.data);
      sym_status <= SYM_ST_BUSY;
      symbol_left <= symbol_busy_cycles;
      clear_owed  <= sym_cmd.data.cmd == SYM_CMD_INSERT &&
          symbol_result inside {SYM_ST_DONE, SYM_ST_FULL};
      clear_left <= clear_wait;
      clear_index <= sym_cmd.data.sym_idx;
    end else if (sym_status == SYM_ST_BUSY) begin
      if (clear_owed) begin
        if (clear_valid && clear_done) begin
          clear_valid <= 1'b0;
          clear_owed  <= 1'b0;
        end else if (!clear_valid && clear_left > 0) begin
          clear_left <= clear_left - 1;
        end else begin
          clear_valid <= 1'b1;
        end
      end else if (symbol_left > 0) begin
        symbol_left <= symbol_left - 1;
      end else begin
        sym_status        <= symbol_result;
        symbol_done_cycle <= bus.cycle + 1;
      end
    end
  end

  // Sequencer and commit group for control ops, plus decision traffic
  always @(posedge clk) begin
    verdict_t v;
    ctl.ready <= ($urandom_range(99) < control_ready_percent);
    if (ctl.valid && ctl.ready) begin
      control_taken.push_back(ctl.data);
      control_pending <= 1'b1;
      control_left    <= control_delay;
    end else if (control_pending && control_left > 0) begin
      control_left <= control_left - 1;
    end

    v = '0;
    verdict.valid <= 1'b0;
    if (control_pending && control_left == 0 && !(ctl.valid && ctl.ready)) begin
      v.kind     = OP_CONTROL;
      v.ctl_ok   = control_ok_next;
      v.ctl_data = control_data_next;
      verdict.valid   <= 1'b1;
      control_pending <= 1'b0;
    end else if ($urandom_range(99) < traffic_percent) begin
      v.kind = op_kind_e'($urandom_range(1, 5));
      v.port = PORT_W'($urandom_range(N_PORTS - 1));
      v.seq  = $urandom;

      // Walker ops: a probe counts nowhere, a generated cancel only when sent
      if ($urandom_range(9) == 0) begin
        v.kind = OP_PROBE;
      end else if ($urandom_range(9) == 0) begin
        v.kind        = OP_CANCEL;
        v.generated   = 1'b1;
        v.gen_outcome = gen_outcome_e'($urandom_range(4));
        v.approve     = (v.gen_outcome == GEN_SENT);
        v.session     = SESSION_W'($urandom_range(N_SESSIONS - 1));
        if (v.approve) generated_model++;
      end else if (v.kind == OP_REPORT) begin
        v.rpt_outcome = rpt_outcome_e'($urandom_range(3));
        v.approve     = 1'b1;
      end else begin
        v.approve = (v.kind != OP_MALFORMED) && ($urandom_range(1) == 1);
        v.fail    = v.approve ? '0 : ($urandom | (32'd1 << $urandom_range(31))) & $urandom;
        if (!v.approve && v.fail == '0) v.fail = 32'd1 << $urandom_range(31);
        if (v.kind == OP_MALFORMED) v.fail = 32'd1;
        if (v.approve) approve_model[v.port]++;
        else begin
          reject_model[v.port]++;
          reason_model[lowest_bit(v.fail)]++;
        end
      end
      if (v.kind == OP_REPORT && !v.generated) outcome_model[v.rpt_outcome]++;
      verdict.valid <= 1'b1;
    end
    verdict.data  <= v;
    verdict.ready <= 1'b1;

    ref_dropped   <= ($urandom_range(99) < dropped_percent);
    if (ref_dropped) dropped_model++;
  end

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------
  task automatic check_read(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [1:0] expected_resp = OKAY, input string what = "");
    logic [31:0] data;
    logic [ 1:0] resp;
    bus.read(addr, data, resp);
    if (data !== expected || resp !== expected_resp) begin
      fail($sformatf(
           "read %s %04h: got %08h resp %0d, expected %08h resp %0d",
           what,
           addr,
           data,
           resp,
           expected,
           expected_resp
           ));
    end
  endtask

  task automatic check_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [1:0] expected_resp = OKAY, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bus.write(addr, data, resp, strb);
    if (resp !== expected_resp) begin
      fail($sformatf("write %04h = %08h: resp %0d, expected %0d", addr, data, resp, expected_resp));
    end
  endtask

  task automatic write_shadow(input int k, input logic [31:0] value);
    check_write(R_SHADOW0 + 16'(4 * k), value);
    shadow_model[k] = value;
  endtask

  // A firm field inside the build's range, with the unused upper half set
  // now and then
  task automatic write_firm_field(input int unsigned firm);
    write_shadow(FIRM_WORD, {($urandom_range(1) == 0) ? 16'd0 : 16'($urandom), 16'(firm)});
  endtask

  // Pops the commits of one COMMIT write and returns the cycle of the entry's
  // commit. ACCOUNT_RISK writes the firm map first, with the same index and
  // shadow, and the whole entry exactly two cycles later.
  task automatic take_commits(input cfg_table_e table_id, input logic [31:0] index,
                              input logic [CFG_DATA_W-1:0] flat, output longint w,
                              output longint map_cycle, output bit ok);
    commit_t commit;
    commit_t map;
    int unsigned count;
    count = (table_id == CFG_ACCOUNT_RISK) ? 2 : 1;
    w = 0;
    map_cycle = 0;
    ok = 1'b0;
    if (commit_queue.size() != count) begin
      fail($sformatf("%0d commits for one COMMIT of table %0d", commit_queue.size(), table_id));
      commit_queue.delete();
      return;
    end
    if (table_id == CFG_ACCOUNT_RISK) begin
      map = commit_queue.pop_front();
      map_cycle = map.cycle;
      if (map.table_id != CFG_ACCOUNT_FIRM || map.index != index || map.data != flat) begin
        fail($sformatf(
             "firm map commit table %0d index %0d, expected %0d %0d",
             map.table_id,
             map.index,
             CFG_ACCOUNT_FIRM,
             index
             ));
      end
    end
    commit = commit_queue.pop_front();
    w = commit.cycle;
    if (commit.table_id != table_id || commit.index != index || commit.data != flat) begin
      fail($sformatf(
           "commit table %0d index %0d, expected %0d %0d",
           commit.table_id,
           commit.index,
           table_id,
           index
           ));
    end
    if (table_id == CFG_ACCOUNT_RISK && w != map_cycle + 2) begin
      fail($sformatf("ACCOUNT_RISK entry written %0d cycles after its firm map", w - map_cycle));
    end
    ok = 1'b1;
  endtask

  // First sequence number that sees the whole entry of a commit in cycle w.
  // The firm map of an ACCOUNT_RISK entry has its own sample stage.
  function automatic logic [SEQ_W-1:0] first_seeing(input cfg_table_e table_id, input longint w,
                                                    input longint map_cycle);
    logic [SEQ_W-1:0] first;
    first = seq_log[w+2-longint'(sample_of(table_id))];
    if (table_id == CFG_ACCOUNT_RISK && seq_log[map_cycle+2-MAP_SAMPLE] > first) begin
      first = seq_log[map_cycle+2-MAP_SAMPLE];
    end
    return first;
  endfunction

  task automatic settle(input int cycles = 8);
    repeat (cycles) @(posedge clk);
  endtask

  // Waits for the next audit record and returns it with its cycle
  task automatic next_record(output record_t item, input string what);
    int unsigned waited;
    waited = 0;
    while (record_queue.size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("no audit record for %s", what));
        item = '{0, '0};
        return;
      end
    end
    item = record_queue.pop_front();
  endtask

  task automatic check_record(input record_t item, input audit_evt_t expected, input string what);
    if (item.record.kind != expected.kind || item.record.table_id != expected.table_id ||
        item.record.index != expected.index || item.record.seq_first != expected.seq_first ||
        item.record.data != expected.data) begin
      fail($sformatf(
           "%s record: kind %0d table %0d index %0d seq %0d data %h, expected %0d %0d %0d %0d %h",
           what,
           item.record.kind,
           item.record.table_id,
           item.record.index,
           item.record.seq_first,
           item.record.data[63:0],
           expected.kind,
           expected.table_id,
           expected.index,
           expected.seq_first,
           expected.data[63:0]
           ));
    end
  endtask

  // First cycle of the last write response
  function automatic longint response_start();
    longint c;
    c = bus.b_cycle;
    while (c > 0 && bvalid_log.exists(c - 1) && bvalid_log[c-1]) c--;
    return c;
  endfunction

  function automatic longint write_taken();
    return (bus.aw_cycle > bus.w_cycle) ? bus.aw_cycle : bus.w_cycle;
  endfunction

  // First cycle at or after 'from' where the logged kill_global equals value.
  // Callers let two edges pass first so that the monitor has logged the cycle.
  function automatic longint kill_global_change(input longint from, input logic value);
    for (longint c = from; c <= bus.cycle; c++) begin
      if (kill_global_log.exists(c) && kill_global_log[c] == value) return c;
    end
    return -1;
  endfunction

  function automatic longint kill_session_change(input longint from,
                                                 input logic [N_SESSIONS-1:0] value);
    for (longint c = from; c <= bus.cycle; c++) begin
      if (kill_session_log.exists(c) && kill_session_log[c] == value) return c;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    bus.idle();
    repeat (cycles) begin
      @(posedge clk);
      if (bus.awready || bus.wready || bus.arready) fail("AXI4-Lite ready during reset");
    end
    rst_n <= 1'b1;
    reset_end_cycle = bus.cycle + 1;
    kill_model = 1'b0;
    session_kill_model = '0;
    for (int k = 0; k < 16; k++) shadow_model[k] = '0;
    for (int p = 0; p < N_PORTS; p++) begin
      approve_model[p] = '0;
      reject_model[p]  = '0;
    end
    for (int r = 0; r < 32; r++) reason_model[r] = '0;
    for (int o = 0; o < 4; o++) outcome_model[o] = '0;
    dropped_model   = '0;
    generated_model = '0;
    walk_pulses.delete();
    commit_queue.delete();
    record_queue.delete();
    clear_request_queue.delete();
    clear_done_queue.delete();
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // First cycle after reset: a read and a write, then a commit in the sweep
  // ---------------------------------------------------------------------------
  task automatic test_first_cycle_and_sweep_commit();
    logic [31:0] data;
    logic [1:0] resp;
    longint w;
    longint map_cycle;
    bit ok;
    logic [CFG_DATA_W-1:0] flat;
    record_t item;
    audit_evt_t expected;

    fork
      begin
        bus.read(R_ID, data, resp);
        if (data !== 32'h5042_5452 || resp !== OKAY) fail("ID read in the first cycle");
      end
      begin
        bus.write(R_SHADOW0, 32'hA5A5_0001, resp);
        if (resp !== OKAY) fail("shadow write in the first cycle");
      end
    join
    if (bus.aw_cycle != reset_end_cycle || bus.w_cycle != reset_end_cycle) begin
      fail($sformatf(
           "first write taken in cycle %0d, reset ended %0d", bus.aw_cycle, reset_end_cycle));
    end
    shadow_model[0] = 32'hA5A5_0001;
    check_read(R_SHADOW0, 32'hA5A5_0001, OKAY, "shadow0 after first write");
    check_read(R_STATUS, 32'h0, OKAY, "status in the sweep");

    // Commit during the sweep completes after it
    for (int k = 1; k < 16; k++) write_shadow(k, $urandom);
    write_firm_field($urandom_range(N_FIRMS - 1));
    for (int k = 0; k < 16; k++) flat[32*k+:32] = shadow_model[k];
    check_write(R_COMMIT, {24'd0, 8'h0} | (32'(N_ACCOUNTS - 1) << 8) | 32'(CFG_ACCOUNT_RISK));
    take_commits(CFG_ACCOUNT_RISK, N_ACCOUNTS - 1, flat, w, map_cycle, ok);
    if (!ok) return;
    if (map_cycle < reset_end_cycle + SWEEP_CYCLES) begin
      fail($sformatf("sweep commit in cycle %0d", map_cycle));
    end
    if (response_start() <= w) fail("sweep commit answered before its commit");
    next_record(item, "sweep commit");
    expected = '0;
    expected.kind = AUD_LIMIT_WRITE;
    expected.table_id = CFG_ACCOUNT_RISK;
    expected.index = N_ACCOUNTS - 1;
    expected.seq_first = first_seeing(CFG_ACCOUNT_RISK, w, map_cycle);
    for (int k = 0; k < 8; k++) expected.data[32*k+:32] = shadow_model[k];
    check_record(item, expected, "sweep commit");
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and access of every register
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] build1;
    check_read(R_ID, 32'h5042_5452);
    check_read(R_VERSION, 32'h0001_0004);
    check_read(R_BUILD0, {8'(QTY_W), 8'(PRICE_W), 8'(N_SESSIONS), 8'(N_PORTS)});
    build1 = {
      16'(N_TRADERS), 8'(N_FIRMS), 4'(STP_LEVELS), 1'b0, AUDIT_EN, PAIR_LIMIT_EN, THROTTLE_EN
    };
    check_read(R_BUILD1, build1);
    check_read(R_N_SYMBOLS, N_SYMBOLS);
    check_read(R_N_ACCOUNTS, N_ACCOUNTS);
    check_read(R_N_ORDERS, N_ORDERS);
    check_read(R_N_PAIRS, N_PAIRS);
    check_read(R_STATUS, 32'h1, OKAY, "status after the sweep");
    check_read(R_KILL, 32'h0);
    check_read(R_SESSION_KILL, 32'h0);
    check_read(R_ACCOUNT_KILL, 32'h0);
    check_read(R_FIRM_KILL, 32'h0);
    check_read(R_TRADER_KILL, 32'h0);
    check_read(R_CANCEL_ON_KILL, 32'h0);
    for (int k = 0; k < 16; k++) check_read(R_SHADOW0 + 16'(4 * k), 32'h0, OKAY, "shadow");
    check_read(R_COMMIT, 32'h0);
    check_read(R_SYM_CMD, 32'h0);
    check_read(R_SYM_STATUS, 32'(SYM_ST_IDLE));
    check_read(R_CTL_OP, 32'h0);
    check_read(R_CTL_STATUS, 32'h0);
    for (int k = 0; k < 8; k++) check_read(R_CTL_RESULT0 + 16'(4 * k), 32'h0, OKAY, "result");
    for (int p = 0; p < N_PORTS; p++) begin
      check_read(R_PORT_COUNT + 16'(8 * p), 32'h0, OKAY, "approvals");
      check_read(R_PORT_COUNT + 16'(8 * p + 4), 32'h0, OKAY, "rejects");
    end
    for (int r = 0; r < 32; r++) check_read(R_REASON_COUNT + 16'(4 * r), 32'h0, OKAY, "reason");
    for (int o = 0; o < 4; o++) check_read(R_REPORT_COUNT + 16'(4 * o), 32'h0, OKAY, "report");
    check_read(R_REF_DROPPED, 32'h0);
    check_read(R_GEN_CANCELS, 32'h0);
  endtask

  task automatic test_access();
    logic [15:0] unmapped[$];
    logic [31:0] value;
    logic [ 3:0] strobe;

    // Read-write registers with byte strobes
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 16; k++) begin
        value  = $urandom;
        strobe = (round == 0) ? 4'hF : 4'($urandom);
        check_write(R_SHADOW0 + 16'(4 * k), value, OKAY, strobe);
        for (int b = 0; b < 4; b++) begin
          if (strobe[b]) shadow_model[k][8*b+:8] = value[8*b+:8];
        end
      end
      for (int k = 0; k < 16; k++) check_read(R_SHADOW0 + 16'(4 * k), shadow_model[k]);
    end

    // Write-only registers read as zero whatever the shadow holds
    check_read(R_ACCOUNT_KILL, 32'h0, OKAY, "account kill");
    check_read(R_FIRM_KILL, 32'h0, OKAY, "firm kill");
    check_read(R_TRADER_KILL, 32'h0, OKAY, "trader kill");
    check_read(R_COMMIT, 32'h0, OKAY, "commit");
    check_read(R_SYM_CMD, 32'h0, OKAY, "symbol command");
    check_read(R_CTL_OP, 32'h0, OKAY, "control op");

    // Read-only registers ignore writes
    check_write(R_ID, 32'hFFFF_FFFF);
    check_write(R_BUILD0, 32'h0);
    check_write(R_STATUS, 32'hFFFF_FFFF);
    check_write(R_SYM_STATUS, 32'hFFFF_FFFF);
    check_write(R_CTL_STATUS, 32'hFFFF_FFFF);
    check_write(R_CTL_RESULT0 + 16'd28, 32'hFFFF_FFFF);
    check_write(R_PORT_COUNT, 32'hFFFF_FFFF);
    check_write(R_REASON_COUNT + 16'd124, 32'hFFFF_FFFF);
    check_write(R_REF_DROPPED, 32'hFFFF_FFFF);
    check_write(R_GEN_CANCELS, 32'hFFFF_FFFF);
    check_read(R_ID, 32'h5042_5452);
    check_read(R_GEN_CANCELS, 32'h0);
    check_read(R_CTL_RESULT0 + 16'd28, 32'h0);
    check_read(R_PORT_COUNT, 32'h0);
    check_read(R_REF_DROPPED, 32'h0);

    // Unmapped addresses answer SLVERR and read zero
    unmapped = '{
        16'h003C,
        16'h0084,
        16'h008C,
        16'h0098,
        16'h00A8,
        16'h00BC,
        16'h00E0,
        16'h00FC,
        16'h0298,
        16'h0300,
        16'h1000,
        16'hFFFC
    };
    unmapped.push_back(R_PORT_COUNT + 16'(8 * N_PORTS));
    for (int k = 0; k < 20; k++) begin
      value = 32'($urandom_range(16'h0300, 16'hFFFF)) & 32'hFFFC;
      unmapped.push_back(value[15:0]);
    end
    foreach (unmapped[k]) begin
      check_read(unmapped[k], 32'h0, SLVERR, "unmapped");
      check_write(unmapped[k], $urandom, SLVERR);
    end
    for (int k = 0; k < 16; k++) check_read(R_SHADOW0 + 16'(4 * k), shadow_model[k]);
    if (commit_queue.size() != 0) fail("commit from a plain register write");
  endtask

  // ---------------------------------------------------------------------------
  // COMMIT of every table against the busy stand-in and a slow audit channel
  // ---------------------------------------------------------------------------
  task automatic one_commit(input cfg_table_e table_id, input logic [23:0] index,
                            input bit keep_shadow = 1'b0);
    record_t item;
    audit_evt_t expected;
    longint w;
    longint map_cycle;
    bit ok;
    longint start;
    longint last_busy;
    longint bound;
    logic [CFG_DATA_W-1:0] flat;

    for (int k = 0; k < 16; k++) begin
      if (!keep_shadow && $urandom_range(3) == 0) write_shadow(k, $urandom);
    end
    if (!keep_shadow && table_id == CFG_ACCOUNT_RISK && shadow_model[FIRM_WORD][15:0] >= N_FIRMS) begin
      write_firm_field(($urandom_range(3) == 0) ? N_FIRMS - 1 : $urandom_range(N_FIRMS - 1));
    end
    for (int k = 0; k < 16; k++) flat[32*k+:32] = shadow_model[k];
    check_write(R_COMMIT, {index, 4'd0, 4'(table_id)});
    take_commits(table_id, 32'(index), flat, w, map_cycle, ok);
    if (!ok) return;

    // Response after the commit, after busy fell and after the record left
    start = response_start();
    last_busy = w;
    for (longint c = w + 1; c < start; c++) if (busy_log[c]) last_busy = c;
    if (start <= w) fail("COMMIT answered before its commit");
    if (busy_log[start-1]) fail("COMMIT answered while cfg_busy was high");
    next_record(item, "commit");
    if (item.cycle >= start) fail("COMMIT answered before its audit record was taken");
    bound = w;
    if (last_busy > bound) bound = last_busy;
    if (item.cycle > bound) bound = item.cycle;
    if (start > bound + 4) begin
      fail($sformatf(
           "COMMIT answer late: commit %0d busy %0d record %0d answer %0d",
           w,
           last_busy,
           item.cycle,
           start
           ));
    end

    expected = '0;
    expected.kind = AUD_LIMIT_WRITE;
    expected.table_id = table_id;
    expected.index = 32'(index);
    // Class constants take effect in the last cycle of cfg_busy
    if (table_id inside {CFG_TICK_CLASS, CFG_LOT_CLASS}) begin
      expected.seq_first = seq_log[last_busy+2-longint'(sample_of(table_id))];
      if (item.record.now != tod_log[last_busy+1]) fail("class write record time");
    end else begin
      expected.seq_first = first_seeing(table_id, w, map_cycle);
      if (item.record.now != tod_log[w]) fail("limit write record time");
    end
    expected.data = flat[255:0];
    check_record(item, expected, "limit write");
  endtask

  task automatic test_commits();
    cfg_table_e tables[$];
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
    for (int round = 0; round < 12; round++) begin
      busy_all_tables = (round % 3 == 2);
      busy_max        = (round % 4 == 0) ? 0 : 1 + 3 * round;
      event_percent   = (round % 2 == 0) ? 100 : 20;
      foreach (tables[t]) begin
        one_commit(tables[t], 24'($urandom_range(table_depth(tables[t]) - 1)));
        one_commit(tables[t], 24'(table_depth(tables[t]) - 1));
      end
    end
    busy_all_tables = 1'b0;
    event_percent   = 100;

    // Undefined tables and indexes past the end commit nothing. The symbol
    // clear ID belongs to inserts, so a COMMIT with it is refused at every index.
    check_write(R_COMMIT, 32'h0000_0000, SLVERR);
    check_write(R_COMMIT, 32'h0000_000B, SLVERR);
    check_write(R_COMMIT, (32'($urandom_range(N_SYMBOLS - 1)) << 8) | 32'(CFG_SYMBOL_CLEAR),
                SLVERR);
    check_write(R_COMMIT, (32'(N_SYMBOLS - 1) << 8) | 32'(CFG_SYMBOL_CLEAR), SLVERR);
    check_write(R_COMMIT, 32'h0000_000F, SLVERR);
    check_write(R_COMMIT, (32'(N_ACCOUNTS) << 8) | 32'(CFG_ACCOUNT_ORDER), SLVERR);
    check_write(R_COMMIT, (32'(N_SESSIONS) << 8) | 32'(CFG_SESSION_THROTTLE), SLVERR);
    check_write(R_COMMIT, (32'(N_SYMBOLS) << 8) | 32'(CFG_SYMBOL_ATTR), SLVERR);
    check_write(R_COMMIT, (32'd16 << 8) | 32'(CFG_TICK_CLASS), SLVERR);
    check_write(R_COMMIT, (32'd1 << 8) | 32'(CFG_STALE_LIMIT), SLVERR);
    check_write(R_COMMIT, 32'h0000_000E, SLVERR);
    check_write(R_COMMIT, 32'(CFG_ACCOUNT_KILL), SLVERR);
    check_write(R_COMMIT, (32'(N_ACCOUNTS - 1) << 8) | 32'(CFG_ACCOUNT_KILL), SLVERR);
    check_write(R_COMMIT, (32'(N_TRADERS) << 8) | 32'(CFG_TRADER_RISK), SLVERR);
    check_write(R_COMMIT, (32'h00FF_FFFF << 8) | 32'(CFG_TRADER_RISK), SLVERR);
    check_write(R_COMMIT, (32'(N_FIRMS) << 8) | 32'(CFG_FIRM_RISK), SLVERR);
    check_write(R_COMMIT, (32'(N_ACCOUNTS) << 8) | 32'(CFG_ACCOUNT_RISK), SLVERR);

    // Bits 7:4 are not part of the table ID, so the internal IDs from 0x10
    // up cannot be named
    check_write(R_COMMIT, 32'h0000_0010, SLVERR);
    check_write(R_COMMIT, 32'h0000_00F0, SLVERR);
    settle();
    if (commit_queue.size() != 0 || record_queue.size() != 0) fail("rejected COMMIT had effect");
    for (int k = 0; k < 16; k++) check_read(R_SHADOW0 + 16'(4 * k), shadow_model[k]);
  endtask

  // ---------------------------------------------------------------------------
  // Firm field of ACCOUNT_RISK
  // ---------------------------------------------------------------------------
  task automatic test_firm_field();
    int unsigned firms[$];
    int unsigned account;
    logic [31:0] saved;

    // A firm past the build's range refuses the whole commit
    saved = shadow_model[FIRM_WORD];
    firms = '{N_FIRMS, N_FIRMS + 1, 16'hFFFF};
    firms.push_back($urandom_range(16'hFFFF, N_FIRMS));
    foreach (firms[k]) begin
      write_shadow(FIRM_WORD, {16'($urandom), 16'(firms[k])});
      check_write(R_COMMIT, (32'($urandom_range(N_ACCOUNTS - 1)) << 8) | 32'(CFG_ACCOUNT_RISK),
                  SLVERR);
    end
    settle();
    if (commit_queue.size() != 0 || record_queue.size() != 0) begin
      fail("ACCOUNT_RISK with a firm past the range had effect");
    end

    // The firm field governs ACCOUNT_RISK alone
    one_commit(CFG_ACCOUNT_ORDER, 24'($urandom_range(N_ACCOUNTS - 1)), 1'b1);
    one_commit(CFG_TRADER_RISK, 24'($urandom_range(N_TRADERS - 1)), 1'b1);

    // Every firm of the range, the last one and firm 0 included, with the
    // map write under a stalled and then a slow audit stream
    for (int round = 0; round < 8; round++) begin
      event_percent = (round % 2 == 0) ? 100 : 10;
      busy_all_tables = (round % 4 == 3);
      busy_max = 6;
      write_firm_field((round == 0) ? 0 : (round == 1) ? N_FIRMS - 1 : $urandom_range(N_FIRMS - 1));
      account = (round == 2) ? N_ACCOUNTS - 1 : $urandom_range(N_ACCOUNTS - 1);
      one_commit(CFG_ACCOUNT_RISK, 24'(account), 1'b1);
    end
    busy_all_tables = 1'b0;
    event_percent   = 100;
    write_shadow(FIRM_WORD, saved);
  endtask

  // Word 4 of an ACCOUNT_ORDER entry (short-exempt permission in bit 0)
  // travels on the commit and in the record like every other word
  task automatic test_order_exempt();
    logic [31:0] words[4];
    words = '{32'h0000_0001, 32'hFFFF_FFFE, 32'h8000_0001, 32'h0000_0000};
    foreach (words[w]) begin
      for (int k = 0; k < 16; k++) write_shadow(k, $urandom);
      write_shadow(4, words[w]);
      one_commit(CFG_ACCOUNT_ORDER, 24'($urandom_range(N_ACCOUNTS - 1)), 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Kill registers
  // ---------------------------------------------------------------------------
  task automatic kill_write(input logic value, input logic expect_record);
    longint v;
    record_t item;
    audit_evt_t expected;
    check_write(R_KILL, {31'd0, value});
    kill_model = value;
    settle(2);
    v = kill_global_change(write_taken(), value);
    if (v < 0 || v > write_taken() + 3) fail($sformatf("global kill took effect in cycle %0d", v));
    check_read(R_KILL, {31'd0, value});
    if (!expect_record) return;
    next_record(item, "global kill");
    expected = '0;
    expected.kind = AUD_KILL;
    expected.index = 0;
    expected.seq_first = seq_log[v+1-KILL_SAMPLE];
    expected.data = 256'(value);
    check_record(item, expected, "global kill");
  endtask

  task automatic test_kills();
    longint v;
    longint v_first;
    longint v_second;
    logic [N_SESSIONS-1:0] mask;
    record_t item;
    audit_evt_t expected;
    commit_t commit;
    logic [31:0] account;

    // Global kill set and clear, and a rewrite of the same value
    kill_write(1'b1, 1'b1);
    check_read(R_STATUS, 32'h5);
    kill_write(1'b1, 1'b0);
    settle();
    if (record_queue.size() != 0) fail("record for a kill write that changed nothing");
    kill_write(1'b0, 1'b1);
    check_write(R_KILL, 32'h1, OKAY, 4'h0);
    check_read(R_KILL, 32'h0, OKAY, "kill with no strobe");

    // Session kill
    for (int round = 0; round < 6; round++) begin
      mask = N_SESSIONS'($urandom) | N_SESSIONS'(round == 0);
      if (mask == session_kill_model) mask = ~mask;
      check_write(R_SESSION_KILL, 32'(mask) | 32'hFFFF_FF00);
      session_kill_model = mask;
      settle(2);
      v = kill_session_change(write_taken(), mask);
      if (v < 0 || v > write_taken() + 3)
        fail($sformatf(
             "session kill late: %0d taken %0d aw %0d w %0d b %0d now %0d",
             v,
             write_taken(),
             bus.aw_cycle,
             bus.w_cycle,
             bus.b_cycle,
             bus.cycle
             ));
      check_read(R_SESSION_KILL, 32'(mask));
      next_record(item, "session kill");
      expected = '0;
      expected.kind = AUD_KILL;
      expected.index = 1;
      expected.seq_first = seq_log[v+1-KILL_SAMPLE];
      expected.data = 256'(mask);
      check_record(item, expected, "session kill");
    end
    check_write(R_SESSION_KILL, 32'h0);
    if (session_kill_model != '0) next_record(item, "session kill clear");
    session_kill_model = '0;

    // Audit stalled: the first kill acts and is answered at once, the second
    // acts at once and is answered once the first record has left
    event_percent = 0;
    settle(2);
    check_write(R_KILL, 32'h1);
    settle(2);
    v_first = kill_global_change(write_taken(), 1'b1);
    if (v_first < 0 || v_first > write_taken() + 3) fail("kill under a stalled audit was late");
    if (response_start() > write_taken() + 3)
      fail("first kill under a stalled audit was not answered");
    fork
      begin
        check_write(R_KILL, 32'h0);
      end
      begin
        repeat (40) @(posedge clk);
        if (kill_global) fail("second kill under a stalled audit did not act at once");
        if (bus.bvalid) fail("second kill answered while its record had no place");
        event_percent = 100;
      end
    join
    v_second   = kill_global_change(v_first, 1'b0);
    kill_model = 1'b0;
    next_record(item, "stalled kill 1");
    expected = '0;
    expected.kind = AUD_KILL;
    expected.seq_first = seq_log[v_first+1-KILL_SAMPLE];
    expected.data = 256'(1);
    check_record(item, expected, "stalled kill 1");
    next_record(item, "stalled kill 2");
    expected.seq_first = seq_log[v_second+1-KILL_SAMPLE];
    expected.data = 256'(0);
    check_record(item, expected, "stalled kill 2");

    // Account kill commits its table entry
    for (int round = 0; round < 4; round++) begin
      account = $urandom_range(N_ACCOUNTS - 1);
      check_write(R_ACCOUNT_KILL, {round[0] == 0, account[30:0]});
      if (commit_queue.size() != 1) begin
        fail("account kill did not commit once");
        commit_queue.delete();
        continue;
      end
      commit = commit_queue.pop_front();
      if (commit.table_id != CFG_ACCOUNT_KILL || commit.index != account ||
          commit.data != CFG_DATA_W'(round[0] == 0)) begin
        fail("account kill commit contents");
      end
      if (response_start() <= commit.cycle) fail("account kill answered before its commit");
      next_record(item, "account kill");
      expected = '0;
      expected.kind = AUD_KILL;
      expected.index = 2;
      expected.seq_first = seq_log[commit.cycle+2-KILL_SAMPLE];
      expected.data = 256'({round[0] == 0, account[30:0]});
      check_record(item, expected, "account kill");
    end
    check_write(R_ACCOUNT_KILL, 32'h8000_0000 | 32'(N_ACCOUNTS), SLVERR);
    settle();
    if (commit_queue.size() != 0) fail("account kill past the last account committed");
  endtask

  // ---------------------------------------------------------------------------
  // Firm and trader kills
  // ---------------------------------------------------------------------------
  // Each write, changed or not, commits the bit and makes one kill record of
  // scope 4 (firm) or 5 (trader) stamped for the stage that samples it
  task automatic one_level_kill(input bit firm, input logic [30:0] index, input logic value);
    commit_t commit;
    record_t item;
    audit_evt_t expected;
    longint start;
    string what;
    what = firm ? "firm kill" : "trader kill";
    check_write(firm ? R_FIRM_KILL : R_TRADER_KILL, {value, index});
    if (commit_queue.size() != 1) begin
      fail($sformatf("%s made %0d commits", what, commit_queue.size()));
      commit_queue.delete();
      return;
    end
    commit = commit_queue.pop_front();
    if (commit.table_id != (firm ? CFG_FIRM_KILL : CFG_TRADER_KILL) ||
        commit.index != 32'(index) || commit.data != CFG_DATA_W'(value)) begin
      fail($sformatf(
           "%s commit table %0d index %0d data %0h",
           what,
           commit.table_id,
           commit.index,
           commit.data[31:0]
           ));
    end
    start = response_start();
    if (start <= commit.cycle) fail($sformatf("%s answered before its commit", what));
    next_record(item, what);
    if (item.cycle >= start) fail($sformatf("%s answered before its record was taken", what));
    expected = '0;
    expected.kind = AUD_KILL;
    expected.table_id = CFG_NONE;
    expected.index = firm ? 4 : 5;
    expected.seq_first = seq_log[commit.cycle+2-LEVEL_KILL_SAMPLE];
    expected.data = 256'({value, index});
    check_record(item, expected, what);
    if (item.record.now != tod_log[commit.cycle]) fail($sformatf("%s record time", what));
  endtask

  task automatic test_level_kills();
    logic [31:0] refused[$];
    for (int round = 0; round < 16; round++) begin
      event_percent = (round % 3 == 2) ? 10 : 100;
      one_level_kill(1'b1, 31'((round == 0) ? N_FIRMS - 1 : $urandom_range(N_FIRMS - 1)),
                     1'(round >> 1));
      one_level_kill(1'b0, 31'((round == 0) ? N_TRADERS - 1 : $urandom_range(N_TRADERS - 1)),
                     1'(round >> 1));
    end
    event_percent = 100;

    // Out of range, with either value, changes nothing
    refused = '{32'(N_FIRMS), 32'h8000_0000 | 32'(N_FIRMS), 32'h7FFF_FFFF, 32'hFFFF_FFFF};
    foreach (refused[k]) check_write(R_FIRM_KILL, refused[k], SLVERR);
    refused = '{32'(N_TRADERS), 32'h8000_0000 | 32'(N_TRADERS), 32'h0001_0000, 32'hFFFF_FFFF};
    foreach (refused[k]) check_write(R_TRADER_KILL, refused[k], SLVERR);
    settle();
    if (commit_queue.size() != 0 || record_queue.size() != 0) fail("refused level kill had effect");
  endtask

  // ---------------------------------------------------------------------------
  // Walk requests of CANCEL_ON_KILL
  // ---------------------------------------------------------------------------
  // A write that sets a kill of an enabled kind requests a walk in the cycle
  // after the kill is committed, which for KILL and SESSION_KILL is the first
  // cycle that shows the kill. A rising pin edge requests one a cycle after it
  // shows.
  longint walk_pulses[$];

  always @(posedge clk) if (rst_n && walk_request) walk_pulses.push_back(bus.cycle);

  task automatic expect_walks(input longint expected[$], input string what);
    settle(4);
    if (walk_pulses.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d walk requests, expected %0d", what, walk_pulses.size(), expected.size()));
    end else begin
      foreach (expected[k]) begin
        if (expected[k] >= 0 && walk_pulses[k] != expected[k]) begin
          fail($sformatf(
               "%s: walk request in cycle %0d, expected %0d", what, walk_pulses[k], expected[k]));
        end
      end
    end
    walk_pulses.delete();
  endtask

  task automatic cancel_on_kill_write(input kill_kind_map_t enable);
    check_write(R_CANCEL_ON_KILL, 32'(enable) | 32'hFFFF_FF00);
    check_read(R_CANCEL_ON_KILL, 32'(enable));
    if (cancel_enable !== enable)
      fail($sformatf("cancel_enable %05b, expected %05b", cancel_enable, enable));
  endtask

  // Kill of one account, firm or trader through its register, and the cycle
  // of its table commit
  task automatic table_kill(input logic [15:0] addr, input logic [31:0] word, output longint c);
    commit_t commit;
    check_write(addr, word);
    c = -1;
    if (commit_queue.size() != 1) begin
      fail($sformatf("kill write %04h made %0d commits", addr, commit_queue.size()));
    end else begin
      commit = commit_queue.pop_front();
      c = commit.cycle;
    end
    commit_queue.delete();
  endtask

  task automatic test_walk_requests();
    longint v;
    longint c;
    longint none[$];
    logic [31:0] status;
    logic [1:0] resp;

    settle(8);
    walk_pulses.delete();

    // Nothing is requested while every enable is clear
    check_read(R_CANCEL_ON_KILL, 32'h0);
    check_write(R_KILL, 32'h1);
    check_write(R_KILL, 32'h0);
    check_write(R_SESSION_KILL, 32'h1);
    check_write(R_SESSION_KILL, 32'h0);
    table_kill(R_ACCOUNT_KILL, 32'h8000_0000, c);
    table_kill(R_FIRM_KILL, 32'h8000_0000, c);
    table_kill(R_TRADER_KILL, 32'h8000_0000, c);
    expect_walks(none, "kills with every enable clear");

    // Enables: byte strobe, no request from the write itself
    check_write(R_CANCEL_ON_KILL, 32'h1F, OKAY, 4'h0);
    check_read(R_CANCEL_ON_KILL, 32'h0, OKAY, "cancel on kill with no strobe");
    cancel_on_kill_write(5'h1E);

    // Global kill with only the other kinds enabled requests nothing
    check_write(R_KILL, 32'h1);
    check_write(R_KILL, 32'h0);
    expect_walks(none, "global kill, its enable clear");

    // Global kill set, set again, cleared, and written with no strobe
    cancel_on_kill_write(5'h01);
    check_write(R_KILL, 32'h1);
    settle(2);
    v = kill_global_change(write_taken(), 1'b1);
    expect_walks('{v}, "global kill set");
    check_write(R_KILL, 32'h1);
    expect_walks('{-1}, "global kill set again");
    check_write(R_KILL, 32'h0);
    check_write(R_KILL, 32'h1, OKAY, 4'h0);
    expect_walks(none, "global kill cleared");

    // Session kill: a set bit requests, a clear does not
    cancel_on_kill_write(5'h02);
    check_write(R_SESSION_KILL, 32'h1);
    settle(2);
    v = kill_session_change(write_taken(), N_SESSIONS'(1));
    expect_walks('{v}, "session kill set");
    check_write(R_SESSION_KILL, 32'h0);
    expect_walks(none, "session kill cleared");

    // Account, firm and trader kills request in the cycle after their commit
    cancel_on_kill_write(5'h04);
    table_kill(R_ACCOUNT_KILL, 32'h8000_0000 | 32'(N_ACCOUNTS - 1), c);
    expect_walks('{c + 1}, "account kill set");
    table_kill(R_ACCOUNT_KILL, 32'(N_ACCOUNTS - 1), c);
    check_write(R_ACCOUNT_KILL, 32'h8000_0000 | 32'(N_ACCOUNTS), SLVERR);
    expect_walks(none, "account kill cleared or refused");

    cancel_on_kill_write(5'h08);
    table_kill(R_FIRM_KILL, 32'h8000_0000 | 32'(N_FIRMS - 1), c);
    expect_walks('{c + 1}, "firm kill set");
    table_kill(R_FIRM_KILL, 32'(N_FIRMS - 1), c);
    expect_walks(none, "firm kill cleared");

    cancel_on_kill_write(5'h10);
    table_kill(R_TRADER_KILL, 32'h8000_0000 | 32'(N_TRADERS - 1), c);
    expect_walks('{c + 1}, "trader kill set");
    table_kill(R_TRADER_KILL, 32'(N_TRADERS - 1), c);
    expect_walks(none, "trader kill cleared");

    // Pin: a rising edge requests while bit 0 is set, a falling one never
    cancel_on_kill_write(5'h1E);
    pin_edge(1'b1, v);
    pin_edge(1'b0, v);
    expect_walks(none, "pin edges, global enable clear");
    cancel_on_kill_write(5'h01);
    pin_edge(1'b1, v);
    expect_walks('{v + 1}, "pin set");
    pin_edge(1'b0, v);
    expect_walks(none, "pin release");
    cancel_on_kill_write(5'h00);

    // Walk status
    walk_active = 1'b1;
    bus.read(R_STATUS, status, resp);
    if (status[3] !== 1'b1) fail("status does not show an active walk");
    walk_active = 1'b0;
    bus.read(R_STATUS, status, resp);
    if (status[3] !== 1'b0) fail("status shows a walk after it ended");
    pass_waiting = 1'b1;
    bus.read(R_STATUS, status, resp);
    if (status[4:3] !== 2'b10) fail("status does not show a waiting pass");
    pass_waiting = 1'b0;
    bus.read(R_STATUS, status, resp);
    if (status[4] !== 1'b0) fail("status shows a waiting pass after it started");

    settle(20);
    record_queue.delete();
    commit_queue.delete();
    kill_model = 1'b0;
    session_kill_model = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Kill pin through the synchronizer
  // ---------------------------------------------------------------------------
  task automatic pin_edge(input logic value, output longint v);
    longint changed;
    @(posedge clk);
    #3 kill_in = value;
    changed = bus.cycle;
    repeat (5) @(posedge clk);
    v = kill_global_change(changed, value);
    if (v < changed + 2 || v > changed + 3) begin
      fail($sformatf("pin change in cycle %0d reached kill_global in cycle %0d", changed, v));
    end
  endtask

  task automatic test_pin();
    longint v;
    longint edges[$];
    record_t item;
    audit_evt_t expected;
    logic [31:0] status;
    logic [1:0] resp;

    expected = '0;
    expected.kind = AUD_KILL;
    expected.index = 3;
    for (int round = 0; round < 4; round++) begin
      pin_edge(1'b1, v);
      bus.read(R_STATUS, status, resp);
      if (status[2:1] != 2'b11) fail("status does not show the pin");
      next_record(item, "pin set");
      expected.seq_first = seq_log[v+1-KILL_SAMPLE];
      expected.data = pin_data(1, 1'b1);
      check_record(item, expected, "pin set");
      pin_edge(1'b0, v);
      next_record(item, "pin release");
      expected.seq_first = seq_log[v+1-KILL_SAMPLE];
      expected.data = pin_data(1, 1'b0);
      check_record(item, expected, "pin release");
    end

    // Stalled audit: a set and a release are both kept
    event_percent = 0;
    pin_edge(1'b1, v);
    edges.push_back(v);
    pin_edge(1'b0, v);
    edges.push_back(v);
    settle(20);
    event_percent = 100;
    next_record(item, "stalled pin set");
    expected.seq_first = seq_log[edges[0]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b1);
    check_record(item, expected, "stalled pin set");
    next_record(item, "stalled pin release");
    expected.seq_first = seq_log[edges[1]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b0);
    check_record(item, expected, "stalled pin release");
    settle(4);
    check_pin_totals("pin set and release");
  endtask

  // Pulses of one to six cycles on the pin, each followed by one to six low
  task automatic pin_pulses(input int unsigned pulses);
    repeat (pulses) begin
      @(posedge clk);
      #3 kill_in = 1'b1;
      repeat ($urandom_range(1, 6)) @(posedge clk);
      #3 kill_in = 1'b0;
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end
  endtask

  // Pops the pin records that have left and returns their edge count
  task automatic drain_pin_records(input string what, output longint counted,
                                   output int unsigned records);
    record_t item;
    counted = 0;
    records = 0;
    while (record_queue.size() != 0) begin
      item = record_queue.pop_front();
      if (item.record.kind != AUD_KILL || item.record.index != 3) begin
        fail($sformatf("%s: record of kind %0d scope %0d", what, item.record.kind, item.record.index
             ));
      end else begin
        counted += longint'(item.record.data[63:32]);
        records++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Kill pin under a long audit stall
  // ---------------------------------------------------------------------------
  task automatic test_pin_stall();
    longint first_edge;
    longint stall_start;
    longint counted;
    int unsigned records;
    int unsigned pulses;
    record_t item;
    audit_evt_t expected;

    // Every edge after the first is counted into the one held record
    for (int round = 0; round < 3; round++) begin
      pulses = 40 + 20 * round;
      event_percent = 0;
      settle(2);
      stall_start = bus.cycle;
      pin_edge_cycles.delete();
      pin_pulses(pulses);
      settle(150);
      if (bus.cycle - stall_start < 300) fail("pin stall shorter than 300 cycles");
      if (pin_edge_cycles.size() != 2 * pulses) begin
        fail($sformatf("%0d pin edges for %0d pulses", pin_edge_cycles.size(), pulses));
      end
      first_edge = pin_edge_cycles[0];
      if (record_queue.size() != 0) fail("pin record left during the stall");
      event_percent = 100;
      next_record(item, "first pin record after the stall");
      expected = '0;
      expected.kind = AUD_KILL;
      expected.index = 3;
      expected.seq_first = seq_log[first_edge+1-KILL_SAMPLE];
      expected.data = pin_data(1, 1'b1);
      check_record(item, expected, "first pin record after the stall");
      if (item.record.now != tod_log[first_edge]) fail("first pin record time");
      next_record(item, "held pin record after the stall");
      expected.seq_first = seq_log[pin_edge_cycles[1]+1-KILL_SAMPLE];
      expected.data = pin_data(2 * pulses - 1, 1'b0);
      check_record(item, expected, "held pin record after the stall");
      if (item.record.now != tod_log[pin_edge_cycles[1]]) fail("held pin record time");
      settle(4);
      check_pin_totals("pin stall");
    end

    // A slow audit stream takes records while pulses arrive
    for (int round = 0; round < 4; round++) begin
      event_percent = 3 + 10 * round;
      pin_pulses(60);
      settle(60);
      event_percent = 100;
      settle(10);
      drain_pin_records("slow audit", counted, records);
      check_pin_totals("pin under a slow audit stream");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Kill pin edge in the cycle the waiting record leaves
  // ---------------------------------------------------------------------------
  task automatic pin_edge_as_taken(input logic value);
    longint taken_cycle;
    longint records_before;
    records_before = pin_records;
    ready_on_pin_edge = 1'b1;
    @(posedge clk);
    #3 kill_in = value;
    repeat (6) @(posedge clk);
    ready_on_pin_edge = 1'b0;
    taken_cycle = record_queue.size() == 0 ? -1 : record_queue[record_queue.size()-1].cycle;
    if (pin_records != records_before + 1 || pin_edge_cycles.size() == 0 ||
        taken_cycle != pin_edge_cycles[pin_edge_cycles.size()-1]) begin
      fail($sformatf("pin record not taken in the cycle of the edge (taken %0d)", taken_cycle));
    end
  endtask

  task automatic test_pin_edge_at_take();
    longint counted;
    int unsigned records;
    record_t item;
    audit_evt_t expected;
    longint held_first;

    expected = '0;
    expected.kind = AUD_KILL;
    expected.index = 3;

    // No held record: the edge becomes the next waiting record alone
    event_percent = 0;
    settle(2);
    pin_edge_cycles.delete();
    @(posedge clk);
    #3 kill_in = 1'b1;
    settle(10);
    pin_edge_as_taken(1'b0);
    settle(10);
    if (pin_edge_cycles.size() != 2) fail("edges around an edge at the take");
    event_percent = 100;
    settle(10);
    next_record(item, "pin record taken at an edge");
    expected.seq_first = seq_log[pin_edge_cycles[0]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b1);
    check_record(item, expected, "pin record taken at an edge");
    next_record(item, "pin edge at the take");
    expected.seq_first = seq_log[pin_edge_cycles[1]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b0);
    check_record(item, expected, "pin edge at the take");
    check_pin_totals("edge at the take");

    // A held record of two edges takes the place with the third
    event_percent = 0;
    settle(2);
    pin_edge_cycles.delete();
    @(posedge clk);
    #3 kill_in = 1'b1;
    settle(6);
    #3 kill_in = 1'b0;
    settle(6);
    #3 kill_in = 1'b1;
    settle(6);
    pin_edge_as_taken(1'b0);
    settle(10);
    if (pin_edge_cycles.size() != 4) fail("edges around a held record at the take");
    held_first = pin_edge_cycles[1];
    event_percent = 100;
    settle(10);
    next_record(item, "pin record before a held record");
    expected.seq_first = seq_log[pin_edge_cycles[0]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b1);
    check_record(item, expected, "pin record before a held record");
    next_record(item, "held pin record with the edge at the take");
    expected.seq_first = seq_log[held_first+1-KILL_SAMPLE];
    expected.data = pin_data(3, 1'b0);
    check_record(item, expected, "held pin record with the edge at the take");
    if (item.record.now != tod_log[held_first]) fail("held pin record time");
    check_pin_totals("held record at the take");
    drain_pin_records("edge at the take", counted, records);
    if (records != 0) fail("extra pin records after an edge at the take");
  endtask

  // ---------------------------------------------------------------------------
  // Kill pin across reset
  // ---------------------------------------------------------------------------
  task automatic test_pin_reset();
    record_t item;
    audit_evt_t expected;
    longint rise;

    expected = '0;
    expected.kind = AUD_KILL;
    expected.index = 3;

    // A pulse in the first cycle after reset
    apply_reset(3);
    #3 kill_in = 1'b1;
    @(posedge clk);
    #3 kill_in = 1'b0;
    settle(12);
    if (pin_edge_cycles.size() != 2 || pin_edge_cycles[0] != reset_end_cycle + 2) begin
      fail("pulse in the first cycle after reset: edges");
    end else begin
      next_record(item, "pulse after reset, set");
      expected.seq_first = seq_log[pin_edge_cycles[0]+1-KILL_SAMPLE];
      expected.data = pin_data(1, 1'b1);
      check_record(item, expected, "pulse after reset, set");
      next_record(item, "pulse after reset, release");
      expected.seq_first = seq_log[pin_edge_cycles[1]+1-KILL_SAMPLE];
      expected.data = pin_data(1, 1'b0);
      check_record(item, expected, "pulse after reset, release");
    end
    check_pin_totals("pulse after reset");

    // A pin held high through reset rises in the third cycle after it
    kill_in = 1'b1;
    apply_reset(4);
    settle(12);
    rise = reset_end_cycle + 2;
    if (kill_global_log[rise-1] || !kill_global_log[rise]) begin
      fail($sformatf(
           "pin held through reset: kill_global %0b then %0b in cycles %0d and %0d",
           kill_global_log[rise-1],
           kill_global_log[rise],
           rise - 1,
           rise
           ));
    end
    next_record(item, "pin held through reset");
    expected.seq_first = seq_log[rise+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b1);
    check_record(item, expected, "pin held through reset");
    if (item.record.now != tod_log[rise]) fail("pin held through reset: record time");
    @(posedge clk);
    #3 kill_in = 1'b0;
    settle(12);
    next_record(item, "release after reset");
    expected.seq_first = seq_log[pin_edge_cycles[1]+1-KILL_SAMPLE];
    expected.data = pin_data(1, 1'b0);
    check_record(item, expected, "release after reset");
    check_pin_totals("pin held through reset");
    wait_init();
  endtask

  // ---------------------------------------------------------------------------
  // Symbol commands
  // ---------------------------------------------------------------------------
  task automatic one_symbol(input sym_cmd_e cmd, input logic [31:0] index,
                            input sym_status_e result);
    logic [63:0] key;
    logic [7:0] classes;
    sym_cmd_t taken;
    commit_t commit;
    record_t item;
    audit_evt_t expected;
    logic [31:0] status;
    logic [1:0] resp;
    logic bad_index;
    logic clear_expected;
    longint request;
    longint done;
    longint symbol_clear;

    // Only an insert names an index; delete and set class ignore SHADOW2
    bad_index = cmd == SYM_CMD_INSERT && index >= N_SYMBOLS;
    clear_expected = cmd == SYM_CMD_INSERT && !bad_index &&
        result inside {SYM_ST_DONE, SYM_ST_FULL};
    key = {$urandom, $urandom};
    classes = 8'($urandom);
    write_shadow(0, key[31:0]);
    write_shadow(1, key[63:32]);
    write_shadow(2, index);
    write_shadow(3, {24'($urandom), classes});
    symbol_result = result;
    symbol_busy_cycles = $urandom_range(1, 12);
    clear_wait = $urandom_range(0, 6);
    check_write(R_SYM_CMD, 32'(cmd));

    if (bad_index) begin
      if (symbol_taken.size() != 0) fail("symbol command with a bad index was sent");
    end else begin
      // Reads while busy must show busy
      bus.read(R_SYM_STATUS, status, resp);
      if (sym_status == SYM_ST_BUSY && status != 32'(SYM_ST_BUSY)) fail("SYM_STATUS not busy");
      while (sym_status == SYM_ST_BUSY) @(posedge clk);
      if (symbol_taken.size() != 1) begin
        fail("symbol command not sent once");
        symbol_taken.delete();
        return;
      end
      taken = symbol_taken.pop_front();
      if (taken.cmd != cmd || taken.key != key || taken.sym_idx != SYM_IDX_W'(index) ||
          taken.tick_class != classes[3:0] || taken.lot_class != classes[7:4]) begin
        fail("symbol command contents");
      end
    end

    // Only an insert that passed its checks clears its index: the symbol clear
    // after the request, then the attribute clear, then the acknowledge
    if (clear_expected) begin
      if (commit_queue.size() != 2 || clear_request_queue.size() != 1 ||
          clear_done_queue.size() != 1) begin
        fail($sformatf(
             "insert made %0d commits, %0d clear requests and %0d acknowledges",
             commit_queue.size(),
             clear_request_queue.size(),
             clear_done_queue.size()
             ));
      end else begin
        request = clear_request_queue.pop_front();
        done = clear_done_queue.pop_front();
        commit = commit_queue.pop_front();
        symbol_clear = commit.cycle;
        if (commit.table_id != CFG_SYMBOL_CLEAR || commit.index != index || commit.data != '0) begin
          fail("symbol clear");
        end
        if (symbol_clear <= request) fail("symbol clear before the clear request");
        commit = commit_queue.pop_front();
        if (commit.table_id != CFG_SYMBOL_ATTR || commit.index != index || commit.data != '0) begin
          fail("attribute clear");
        end
        if (commit.cycle <= symbol_clear) fail("attribute clear before the symbol clear");
        if (done < commit.cycle) fail("clear acknowledged before the attribute clear");
      end
    end else if (commit_queue.size() != 0 || clear_request_queue.size() != 0 ||
                 clear_done_queue.size() != 0) begin
      fail($sformatf("%s with status %s committed or cleared", cmd.name(), result.name()));
    end
    commit_queue.delete();
    clear_request_queue.delete();
    clear_done_queue.delete();

    settle(4);
    check_read(R_SYM_STATUS, bad_index ? 32'(SYM_ST_BAD_INDEX) : 32'(result), OKAY, "sym status");
    next_record(item, "symbol");
    expected = '0;
    expected.kind = AUD_SYMBOL;
    expected.index = index;
    expected.seq_first = bad_index ? item.record.seq_first : seq_log[symbol_done_cycle];
    expected.data[63:0] = key;
    expected.data[65:64] = cmd;
    expected.data[74:72] = bad_index ? SYM_ST_BAD_INDEX : result;
    expected.data[87:80] = classes;
    check_record(item, expected, "symbol");
  endtask

  task automatic test_symbols();
    sym_status_e results[4];
    results = '{SYM_ST_DONE, SYM_ST_DUPLICATE, SYM_ST_NOT_FOUND, SYM_ST_FULL};
    busy_all_tables = 1'b1;
    busy_max = 6;
    for (int round = 0; round < 16; round++) begin
      one_symbol(sym_cmd_e'(round % 3), $urandom_range(N_SYMBOLS - 1), results[round%4]);
    end
    one_symbol(SYM_CMD_INSERT, N_SYMBOLS, SYM_ST_DONE);
    one_symbol(SYM_CMD_DELETE, 32'hFFFF_FFFF, SYM_ST_DONE);
    one_symbol(SYM_CMD_INSERT, N_SYMBOLS - 1, SYM_ST_DONE);
    busy_all_tables = 1'b0;
    check_write(R_SYM_CMD, 32'h3, SLVERR);
    settle();
    if (symbol_taken.size() != 0) fail("undefined symbol command was sent");
  endtask

  // An attribute COMMIT written straight after the SYM_CMD response of an
  // insert lands after the clear, or after the end of a failed insert
  task automatic test_attr_behind_insert();
    int unsigned index;
    logic passes;
    logic [CFG_DATA_W-1:0] flat;
    commit_t commit;
    record_t item;
    logic seen_limit;
    logic seen_symbol;

    busy_all_tables = 1'b1;
    busy_max = 6;
    for (int round = 0; round < 6; round++) begin
      index  = $urandom_range(N_SYMBOLS - 1);
      passes = (round % 2 == 0);
      write_shadow(0, $urandom);
      write_shadow(1, $urandom);
      write_shadow(2, index);
      write_shadow(3, 32'($urandom_range(255)));
      symbol_result = passes ? SYM_ST_DONE : SYM_ST_DUPLICATE;
      symbol_busy_cycles = 40;
      clear_wait = 40;
      check_write(R_SYM_CMD, 32'(SYM_CMD_INSERT));
      write_shadow(0, 32'(1 + round % 7));
      for (int k = 0; k < 16; k++) flat[32*k+:32] = shadow_model[k];
      check_write(R_COMMIT, {24'(index), 4'd0, 4'(CFG_SYMBOL_ATTR)});
      while (sym_status == SYM_ST_BUSY) @(posedge clk);
      settle(4);

      if (commit_queue.size() != (passes ? 3 : 1)) begin
        fail($sformatf("%0d commits around an attribute write behind an insert", commit_queue.size()
             ));
      end else begin
        if (passes) begin
          commit = commit_queue.pop_front();
          if (commit.table_id != CFG_SYMBOL_CLEAR || commit.index != index || commit.data != '0) begin
            fail("held write: symbol clear not first");
          end
          commit = commit_queue.pop_front();
          if (commit.table_id != CFG_SYMBOL_ATTR || commit.data != '0) begin
            fail("held write: attribute clear not second");
          end
        end
        commit = commit_queue.pop_front();
        if (commit.table_id != CFG_SYMBOL_ATTR || commit.index != index ||
            commit.data != flat) begin
          fail("held write: software attributes not last");
        end
        if (!passes && commit.cycle < symbol_done_cycle)
          fail("attribute write before the insert ended");
      end
      commit_queue.delete();
      clear_request_queue.delete();
      clear_done_queue.delete();

      // One limit-write and one symbol record, in either order
      seen_limit  = 1'b0;
      seen_symbol = 1'b0;
      repeat (2) begin
        next_record(item, "attribute write behind an insert");
        if (item.record.kind == AUD_LIMIT_WRITE && item.record.table_id == CFG_SYMBOL_ATTR &&
            item.record.index == index && item.record.data == flat[255:0]) begin
          seen_limit = 1'b1;
        end else if (item.record.kind == AUD_SYMBOL && item.record.index == index &&
                     item.record.data[74:72] == symbol_result) begin
          seen_symbol = 1'b1;
        end
      end
      if (!seen_limit || !seen_symbol) fail("records of an attribute write behind an insert");
    end
    busy_all_tables = 1'b0;
  endtask

  // ACCOUNT_RISK commits written back to back while an insert's clear is
  // due, with the clear request swept across them. No clear may land between
  // a firm map write and the entry two cycles later.
  task automatic test_risk_beside_clear();
    localparam int unsigned COMMITS = 6;
    commit_t commit;
    commit_t map;
    record_t item;
    int unsigned pairs;
    int unsigned clears;
    int unsigned limit_records;
    int unsigned symbol_records;
    int unsigned index;

    busy_all_tables = 1'b0;
    bus.order_mode = 0;
    bus.max_gap = 0;
    bus.ready_percent = 100;
    for (int round = 0; round < 24; round++) begin
      index = $urandom_range(N_SYMBOLS - 1);
      write_shadow(2, index);
      write_firm_field($urandom_range(N_FIRMS - 1));
      symbol_result = SYM_ST_DONE;
      symbol_busy_cycles = 60;
      clear_wait = round;
      check_write(R_SYM_CMD, 32'(SYM_CMD_INSERT));
      repeat (COMMITS) begin
        check_write(R_COMMIT, (32'($urandom_range(N_ACCOUNTS - 1)) << 8) | 32'(CFG_ACCOUNT_RISK));
      end
      while (sym_status == SYM_ST_BUSY) @(posedge clk);
      settle(8);

      pairs  = 0;
      clears = 0;
      while (commit_queue.size() != 0) begin
        commit = commit_queue.pop_front();
        if (commit.table_id == CFG_ACCOUNT_FIRM) begin
          map = commit;
          if (commit_queue.size() == 0) begin
            fail("firm map write with nothing after it");
            break;
          end
          commit = commit_queue.pop_front();
          if (commit.table_id != CFG_ACCOUNT_RISK || commit.cycle != map.cycle + 2 ||
              commit.index != map.index) begin
            fail($sformatf(
                 "firm map write in cycle %0d followed by table %0d in cycle %0d",
                 map.cycle,
                 commit.table_id,
                 commit.cycle
                 ));
          end
          pairs++;
        end else if (commit.table_id inside {CFG_SYMBOL_CLEAR, CFG_SYMBOL_ATTR}) begin
          clears++;
        end else begin
          fail($sformatf("commit of table %0d beside an insert", commit.table_id));
        end
      end
      if (pairs != COMMITS || clears != 2) begin
        fail($sformatf("%0d ACCOUNT_RISK pairs and %0d clears beside an insert", pairs, clears));
      end
      clear_request_queue.delete();
      clear_done_queue.delete();
      symbol_taken.delete();

      limit_records  = 0;
      symbol_records = 0;
      repeat (COMMITS + 1) begin
        next_record(item, "ACCOUNT_RISK beside an insert");
        if (item.record.kind == AUD_LIMIT_WRITE && item.record.table_id == CFG_ACCOUNT_RISK) begin
          limit_records++;
        end else if (item.record.kind == AUD_SYMBOL) begin
          symbol_records++;
        end
      end
      if (limit_records != COMMITS || symbol_records != 1)
        fail("records of ACCOUNT_RISK beside an insert");
    end
    bus.order_mode = 3;
    bus.max_gap = 3;
    bus.ready_percent = 60;
  endtask

  // Reset while an insert waits for its clear, or part way through it
  task automatic test_reset_in_clear();
    for (int round = 0; round < 4; round++) begin
      write_shadow(2, $urandom_range(N_SYMBOLS - 1));
      symbol_result = SYM_ST_DONE;
      symbol_busy_cycles = 4;
      clear_wait = 0;
      check_write(R_SYM_CMD, 32'(SYM_CMD_INSERT));
      while (!clear_valid) @(posedge clk);
      repeat (round) @(posedge clk);
      apply_reset(3);
      wait_init();
      settle(20);
      if (commit_queue.size() != 0 || clear_done_queue.size() != 0) begin
        fail("commit or clear acknowledge after a reset in the middle of a clear");
      end
      check_read(R_SYM_STATUS, 32'(SYM_ST_IDLE), OKAY, "sym status after reset");
      symbol_taken.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Control ops
  // ---------------------------------------------------------------------------
  function automatic logic signed [POS_W-1:0] position_of(input logic signed [63:0] value);
    longint max_value;
    longint min_value;
    max_value = (64'sd1 <<< (POS_W - 1)) - 1;
    min_value = -(64'sd1 <<< (POS_W - 1));
    if (value > max_value) return POS_W'(max_value);
    if (value < min_value) return POS_W'(min_value);
    return POS_W'(value);
  endfunction

  task automatic one_control(input ctl_kind_e kind, input logic signed [63:0] position);
    ctl_req_t expected;
    ctl_req_t taken;
    logic [31:0] status;
    logic [1:0] resp;

    int unsigned target;

    // Account, trader or firm and port inside the build's range
    case (kind)
      CTL_READ_TRADER: target = $urandom_range(N_TRADERS - 1);
      CTL_READ_FIRM:   target = $urandom_range(N_FIRMS - 1);
      default:         target = $urandom_range(N_ACCOUNTS - 1);
    endcase
    write_shadow(0, {4'($urandom), 4'($urandom_range(N_PORTS - 1)), 8'($urandom), 16'(target)});
    write_shadow(1, $urandom);
    write_shadow(2, $urandom);
    write_shadow(3, $urandom);
    write_shadow(4, position[31:0]);
    write_shadow(5, position[63:32]);
    control_delay = $urandom_range(2, 30);
    control_ok_next = 1'($urandom);
    control_data_next = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    check_write(R_CTL_OP, 32'(kind));

    bus.read(R_CTL_STATUS, status, resp);
    if (control_pending || control_taken.size() == 0) begin
      if (status[0] != 1'b1) fail("CTL_STATUS not busy while the op is out");
    end
    while (control_taken.size() == 0 || control_pending) @(posedge clk);
    settle(3);
    check_read(R_CTL_STATUS, {30'd0, control_ok_next, 1'b0}, OKAY, "ctl status");
    for (int k = 0; k < 8; k++) begin
      check_read(R_CTL_RESULT0 + 16'(4 * k), control_data_next[k/2][32*(k%2)+:32], OKAY,
                 "ctl result");
    end

    expected = '0;
    expected.ctl = kind;
    expected.port = PORT_W'(shadow_model[0][27:24]);
    expected.account = ACCOUNT_W'(shadow_model[0][15:0]);
    // Only the read of its level carries a trader or a firm
    if (kind == CTL_READ_TRADER) expected.trader = TRADER_W'(shadow_model[0][15:0]);
    if (kind == CTL_READ_FIRM) expected.firm = FIRM_W'(shadow_model[0][15:0]);
    expected.coid = shadow_model[1];
    expected.sym_key = {shadow_model[3], shadow_model[2]};
    expected.position = position_of(position);
    expected.hash.sym0 = hash_symbol(1'b0, expected.sym_key);
    expected.hash.sym1 = hash_symbol(1'b1, expected.sym_key);
    expected.hash.book0 = hash_book(1'b0, expected.port, expected.coid);
    expected.hash.book1 = hash_book(1'b1, expected.port, expected.coid);
    expected.hash.pair0 = hash_pair(1'b0, expected.account, expected.sym_key);
    expected.hash.pair1 = hash_pair(1'b1, expected.account, expected.sym_key);
    taken = control_taken.pop_front();
    if (taken != expected) fail($sformatf("control op request %p, expected %p", taken, expected));
  endtask

  task automatic test_controls();
    logic signed [63:0] positions[5];
    positions = '{
        64'sd0,
        -64'sd5,
        64'sh7FFF_FFFF_FFFF_FFFF,
        -64'sh8000_0000_0000_0000,
        64'sd123456
    };
    for (int round = 0; round < 21; round++) begin
      one_control(ctl_kind_e'(1 + round % 7), positions[round%5]);
    end
    check_write(R_CTL_OP, 32'h0, SLVERR);
    check_write(R_CTL_OP, 32'h8, SLVERR);

    // A trader or firm past the build's range is refused, whatever the account
    write_shadow(0, {4'd0, 4'd0, 8'd0, 16'(N_TRADERS)});
    check_write(R_CTL_OP, 32'(CTL_READ_TRADER), SLVERR);
    write_shadow(0, {4'd0, 4'd0, 8'd0, 16'hFFFF});
    check_write(R_CTL_OP, 32'(CTL_READ_TRADER), SLVERR);
    check_write(R_CTL_OP, 32'(CTL_READ_FIRM), SLVERR);
    write_shadow(0, {4'd0, 4'd0, 8'd0, 16'(N_FIRMS)});
    check_write(R_CTL_OP, 32'(CTL_READ_FIRM), SLVERR);

    // An account or port past the build's range is refused
    write_shadow(0, {4'd0, 4'd0, 8'd0, 16'(N_ACCOUNTS)});
    check_write(R_CTL_OP, 32'(CTL_READ_ACCOUNT), SLVERR);
    check_write(R_CTL_OP, 32'(CTL_LOAD_POSITION), SLVERR);
    if (N_PORTS < 16) begin
      write_shadow(0, {4'd0, 4'(N_PORTS), 8'd0, 16'd0});
      check_write(R_CTL_OP, 32'(CTL_READ_ORDER), SLVERR);
    end
    settle();
    if (control_taken.size() != 0) fail("refused control op was sent");
  endtask

  // ---------------------------------------------------------------------------
  // Counters from driven verdicts
  // ---------------------------------------------------------------------------
  task automatic check_counters();
    settle(6);
    for (int p = 0; p < N_PORTS; p++) begin
      check_read(R_PORT_COUNT + 16'(8 * p), approve_model[p], OKAY, "approvals");
      check_read(R_PORT_COUNT + 16'(8 * p + 4), reject_model[p], OKAY, "rejects");
    end
    for (int r = 0; r < 32; r++) begin
      check_read(R_REASON_COUNT + 16'(4 * r), reason_model[r], OKAY, "reason");
    end
    for (int o = 0; o < 4; o++) check_read(R_REPORT_COUNT + 16'(4 * o), outcome_model[o]);
    check_read(R_REF_DROPPED, dropped_model);
    check_read(R_GEN_CANCELS, generated_model);
  endtask

  task automatic test_counters();
    traffic_percent = 90;
    dropped_percent = 10;
    repeat (3000) @(posedge clk);
    traffic_percent = 0;
    dropped_percent = 0;
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in the middle of a commit and of traffic
  // ---------------------------------------------------------------------------
  task automatic test_mid_reset();
    logic [1:0] resp;
    event_percent   = 0;
    traffic_percent = 80;
    check_write(R_KILL, 32'h1);

    // A COMMIT whose record cannot leave, so its response is still owed
    bus.awvalid <= 1'b1;
    bus.awaddr  <= R_COMMIT;
    bus.wvalid  <= 1'b1;
    bus.wdata   <= 32'(CFG_ACCOUNT_ORDER);
    bus.wstrb   <= 4'hF;
    do @(posedge clk); while (!(bus.awready && bus.wready));
    bus.awvalid <= 1'b0;
    bus.wvalid  <= 1'b0;
    repeat (30) begin
      @(posedge clk);
      if (bus.bvalid) fail("COMMIT answered while its record could not leave");
    end
    traffic_percent = 0;
    apply_reset(5);
    event_percent = 100;
    if (kill_global) fail("kill survived reset");
    test_first_cycle_and_sweep_commit();
    wait_init();
    test_reset_values_after_commit();
  endtask

  task automatic test_reset_values_after_commit();
    check_read(R_KILL, 32'h0);
    check_read(R_CTL_STATUS, 32'h0);
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    tod = 64'h1000;
    next_seq = '0;
    kill_in = 1'b0;
    cfg_busy = 1'b0;
    busy_left = 0;
    busy_max = 4;
    busy_all_tables = 1'b0;
    seq_percent = 60;
    event_percent = 100;
    symbol_ready_percent = 60;
    control_ready_percent = 60;
    traffic_percent = 0;
    dropped_percent = 0;
    sym_status = SYM_ST_IDLE;
    symbol_result = SYM_ST_DONE;
    symbol_busy_cycles = 3;
    symbol_left = 0;
    clear_wait = 0;
    clear_left = 0;
    clear_owed = 1'b0;
    clear_valid = 1'b0;
    clear_index = '0;
    clear_valid_before = 1'b0;
    ready_on_pin_edge = 1'b0;
    control_pending = 1'b0;
    control_left = 0;
    control_delay = 4;
    control_ok_next = 1'b0;
    control_data_next = '0;
    ref_dropped = 1'b0;
    walk_active = 1'b0;
    pass_waiting = 1'b0;
    evt.ready = 1'b1;
    sym_cmd.ready = 1'b0;
    ctl.ready = 1'b0;
    verdict.valid = 1'b0;
    verdict.ready = 1'b1;
    verdict.data = '0;

    apply_reset(4);
    test_first_cycle_and_sweep_commit();
    wait_init();
    apply_reset(3);
    wait_init();
    test_reset_values();
    test_access();
    bus.order_mode = 3;
    bus.max_gap = 3;
    bus.ready_percent = 60;
    test_commits();
    test_firm_field();
    test_order_exempt();
    test_kills();
    test_level_kills();
    test_pin();
    test_pin_stall();
    test_pin_edge_at_take();
    test_pin_reset();
    test_walk_requests();
    bus.order_mode = 3;
    bus.max_gap = 3;
    bus.ready_percent = 60;
    test_symbols();
    test_attr_behind_insert();
    test_risk_beside_clear();
    test_reset_in_clear();
    test_controls();
    test_counters();
    test_mid_reset();
    settle(20);

    if (record_queue.size() != 0) fail($sformatf("%0d audit records left", record_queue.size()));
    check_pin_totals("end of test");
    if (errors == 0) $display("TEST PASSED tb_pbr_control: %0d cycles", bus.cycle);
    else $display("TEST FAILED tb_pbr_control: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
