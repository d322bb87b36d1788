// =============================================================================
// pbr_control_regs.sv : AXI4-Lite register file and write sequencer
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_control_regs
  import pbr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    // Registers are word aligned, so address bits 1:0 are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [1:0]               s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    // Registers are word aligned, so address bits 1:0 are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AXIL_DATA_W-1:0]   s_axil_rdata,
    output logic [1:0]               s_axil_rresp,

    // State around the register file
    input  logic                     init_done,
    input  logic                     cfg_busy,
    input  sym_status_e              sym_status,
    input  logic                     walk_active,
    input  logic                     pass_waiting,
    pbr_control_write_if.regs        write,
    pbr_control_event_if.sequencer   events,
    pbr_control_command_if.sequencer commands,

    // Counted events
    pbr_chan_if.tap                  verdict,
    input  logic                     ref_dropped
);
// verilog_format: on

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_BUILD0 = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_BUILD1 = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_N_SYMBOLS = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_N_ACCOUNTS = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_N_ORDERS = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_N_PAIRS = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_KILL = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SESSION_KILL = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ACCOUNT_KILL = 16'h002C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FIRM_KILL = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TRADER_KILL = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CANCEL_ON_KILL = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SHADOW = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COMMIT = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SYM_CMD = 16'h0090;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SYM_STATUS = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_OP = 16'h00A0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_STATUS = 16'h00A4;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_RESULT = 16'h00C0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PORT_COUNT = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REASON_COUNT = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GEN_CANCEL_COUNT = 16'h0294;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h5042_5452;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0004;

  localparam int unsigned SHADOW_WORDS = 16;
  localparam int unsigned RESULT_WORDS = 8;
  localparam int unsigned CLASS_ENTRIES = 16;

  // Firm field of an ACCOUNT_RISK entry
  localparam int unsigned FIRM_WORD = 8;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  typedef logic [AXIL_DATA_W-1:0] word_t;

  typedef enum logic [3:0] {
    WR_IDLE,
    WR_COMMIT,
    WR_FIRM_CYCLE,
    WR_FIRM_GAP,
    WR_COMMIT_CYCLE,
    WR_SETTLE,
    WR_SYMBOL_WAIT,
    WR_SYMBOL_SEND,
    WR_CONTROL_WAIT,
    WR_CONTROL_SEND,
    WR_RESP
  } write_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Account kills are written through ACCOUNT_KILL only, so COMMIT refuses
  // their table ID
  function automatic logic commit_index_ok(input cfg_table_e table_id, input logic [23:0] index);
    case (table_id)
      CFG_ACCOUNT_ORDER, CFG_ACCOUNT_RISK, CFG_ACCOUNT_THROTTLE: return index < 24'(N_ACCOUNTS);
      CFG_SESSION_THROTTLE: return index < 24'(N_SESSIONS);
      CFG_SYMBOL_ATTR, CFG_REF_INVALIDATE: return index < 24'(N_SYMBOLS);
      CFG_TICK_CLASS, CFG_LOT_CLASS: return index < 24'(CLASS_ENTRIES);
      CFG_STALE_LIMIT: return index == '0;
      CFG_TRADER_RISK: return index < 24'(N_TRADERS);
      CFG_FIRM_RISK: return index < 24'(N_FIRMS);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic counter_address(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_PORT_COUNT && addr < ADDR_PORT_COUNT + 16'(8 * N_PORTS)) ||
        (addr >= ADDR_REASON_COUNT && addr <= ADDR_GEN_CANCEL_COUNT);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite write channels
  // ---------------------------------------------------------------------------
  logic                      aw_held;
  logic                      w_held;
  logic  [  AXIL_ADDR_W-1:0] wr_addr;
  word_t                     wr_data;
  logic  [AXIL_DATA_W/8-1:0] wr_strb;
  logic                      b_valid;
  logic  [              1:0] b_resp;
  logic                      b_fire;

  // Ready and valid are gated by reset so that nothing is taken or offered in reset
  assign s_axil_awready = rst_n & ~aw_held;
  assign s_axil_wready  = rst_n & ~w_held;
  assign s_axil_bvalid  = rst_n & b_valid;
  assign s_axil_bresp   = b_resp;
  assign b_fire         = s_axil_bvalid & s_axil_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      if (b_fire) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) wr_addr <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    if (s_axil_wvalid && s_axil_wready) begin
      wr_data <= s_axil_wdata;
      wr_strb <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  word_t                                 shadow            [SHADOW_WORDS];
  logic                                  wr_shadow;
  logic                                  wr_read_only;
  logic                                  commit_ok;
  logic                                  account_kill_ok;
  logic                                  firm_kill_ok;
  logic                                  trader_kill_ok;
  logic                                  firm_field_ok;
  logic                                  symbol_command_ok;
  logic                                  control_op_ok;
  logic                                  control_target_ok;
  cfg_table_e                            commit_table;
  cfg_table_e                            commit_first;
  word_t                                 bit_enable;
  logic       [$clog2(SHADOW_WORDS)-1:0] shadow_select;

  assign commit_table  = cfg_table_e'({1'b0, wr_data[3:0]});
  assign commit_first  = (commit_table == CFG_ACCOUNT_RISK) ? CFG_ACCOUNT_FIRM : commit_table;
  assign shadow_select = wr_addr[5:2];

  always_comb begin
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      bit_enable[8*b+:8] = {8{wr_strb[b]}};
    end
  end

  always_comb begin
    wr_shadow = wr_addr >= ADDR_SHADOW && wr_addr < ADDR_SHADOW + 16'(4 * SHADOW_WORDS);
    wr_read_only    = wr_addr <= ADDR_STATUS || wr_addr == ADDR_SYM_STATUS ||
        wr_addr == ADDR_CTL_STATUS ||
        (wr_addr >= ADDR_CTL_RESULT && wr_addr < ADDR_CTL_RESULT + 16'(4 * RESULT_WORDS)) ||
        counter_address(wr_addr);
    firm_field_ok = shadow[FIRM_WORD][15:0] < 16'(N_FIRMS);
    commit_ok = commit_index_ok(commit_table, wr_data[31:8]) &&
        (commit_table != CFG_ACCOUNT_RISK || firm_field_ok);
    account_kill_ok = wr_data[30:0] < 31'(N_ACCOUNTS);
    firm_kill_ok = wr_data[30:0] < 31'(N_FIRMS);
    trader_kill_ok = wr_data[30:0] < 31'(N_TRADERS);
    symbol_command_ok = wr_data[1:0] != 2'd3;
    control_op_ok = wr_data[2:0] != CTL_NONE;
  end

  // A control op on an account, trader, firm or port past the build's range
  // would alias another one, so it is refused
  always_comb begin
    case (ctl_kind_e'(wr_data[2:0]))
      CTL_READ_ORDER:  control_target_ok = {1'b0, shadow[0][27:24]} < 5'(N_PORTS);
      CTL_READ_TRADER: control_target_ok = shadow[0][15:0] < 16'(N_TRADERS);
      CTL_READ_FIRM:   control_target_ok = shadow[0][15:0] < 16'(N_FIRMS);
      default:         control_target_ok = shadow[0][15:0] < 16'(N_ACCOUNTS);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write sequencing
  // ---------------------------------------------------------------------------
  write_state_e        wr_state;
  logic                cfg_valid_q;
  cfg_table_e          cfg_table_q;
  logic         [31:0] cfg_index_q;
  logic                cfg_from_shadow;
  logic                cfg_value;
  logic                cfg_launch_ok;
  logic                commit_launch;
  logic                class_commit;
  logic                class_wait;
  logic                symbol_bad_index;

  assign cfg_launch_ok = init_done & ~cfg_busy & ~(cfg_valid_q | commands.clear_commit);
  assign commit_launch = ((wr_state == WR_COMMIT) & cfg_launch_ok & ~commands.commit_held) |
      (wr_state == WR_FIRM_GAP);
  assign class_commit = cfg_table_q == CFG_TICK_CLASS || cfg_table_q == CFG_LOT_CLASS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state         <= WR_IDLE;
      b_valid          <= 1'b0;
      b_resp           <= RESP_OKAY;
      cfg_valid_q      <= 1'b0;
      cfg_table_q      <= CFG_NONE;
      cfg_index_q      <= '0;
      cfg_from_shadow  <= 1'b0;
      cfg_value        <= 1'b0;
      class_wait       <= 1'b0;
      symbol_bad_index <= 1'b0;
      for (int k = 0; k < SHADOW_WORDS; k++) begin
        shadow[k] <= '0;
      end
    end else begin
      cfg_valid_q <= 1'b0;

      case (wr_state)
        WR_IDLE: begin
          if (aw_held && w_held) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
            b_resp   <= RESP_OKAY;

            if (wr_shadow) begin
              shadow[shadow_select] <= (shadow[shadow_select] & ~bit_enable) |
                  (wr_data & bit_enable);
            end else if (wr_addr == ADDR_KILL) begin
              // A second change while the first record still waits keeps the
              // response back until the record has left, so none is lost.
              if (events.global_change && events.global_hold) begin
                wr_state <= WR_SETTLE;
                b_valid  <= 1'b0;
              end
            end else if (wr_addr == ADDR_SESSION_KILL) begin
              if (events.session_change && events.session_hold) begin
                wr_state <= WR_SETTLE;
                b_valid  <= 1'b0;
              end
            end else if (wr_addr == ADDR_ACCOUNT_KILL) begin
              if (account_kill_ok) begin
                wr_state        <= WR_COMMIT;
                b_valid         <= 1'b0;
                cfg_table_q     <= CFG_ACCOUNT_KILL;
                cfg_index_q     <= {1'b0, wr_data[30:0]};
                cfg_from_shadow <= 1'b0;
                cfg_value       <= wr_data[31];
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_FIRM_KILL || wr_addr == ADDR_TRADER_KILL) begin
              if (wr_addr == ADDR_FIRM_KILL ? firm_kill_ok : trader_kill_ok) begin
                wr_state        <= WR_COMMIT;
                b_valid         <= 1'b0;
                cfg_table_q     <= (wr_addr == ADDR_FIRM_KILL) ? CFG_FIRM_KILL : CFG_TRADER_KILL;
                cfg_index_q     <= {1'b0, wr_data[30:0]};
                cfg_from_shadow <= 1'b0;
                cfg_value       <= wr_data[31];
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_COMMIT) begin
              // ACCOUNT_RISK first writes the firm map, which is sampled two
              // stages ahead of the rest of the entry
              if (commit_ok) begin
                wr_state        <= WR_COMMIT;
                b_valid         <= 1'b0;
                cfg_table_q     <= commit_first;
                cfg_index_q     <= {8'h00, wr_data[31:8]};
                cfg_from_shadow <= 1'b1;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_SYM_CMD) begin
              if (symbol_command_ok) begin
                wr_state <= WR_SYMBOL_WAIT;
                b_valid  <= 1'b0;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_CTL_OP) begin
              if (control_op_ok && control_target_ok) begin
                wr_state <= WR_CONTROL_WAIT;
                b_valid  <= 1'b0;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (!wr_read_only && wr_addr != ADDR_CANCEL_ON_KILL) begin
              b_resp <= RESP_SLVERR;
            end
          end
        end

        WR_COMMIT: begin
          if (commit_launch) begin
            cfg_valid_q <= 1'b1;
            wr_state    <= (cfg_table_q == CFG_ACCOUNT_FIRM) ? WR_FIRM_CYCLE : WR_COMMIT_CYCLE;
          end
        end

        WR_FIRM_CYCLE: begin
          cfg_table_q <= CFG_ACCOUNT_RISK;
          wr_state    <= WR_FIRM_GAP;
        end

        // The rest of the entry follows the map exactly two cycles later, so
        // this launch waits for nothing
        WR_FIRM_GAP: begin
          cfg_valid_q <= 1'b1;
          wr_state    <= WR_COMMIT_CYCLE;
        end

        WR_COMMIT_CYCLE: begin
          class_wait <= class_commit;
          wr_state   <= WR_SETTLE;
        end

        // cfg_busy is sampled from the cycle after the commit, when it has risen
        WR_SETTLE: begin
          if (!cfg_busy && class_wait) begin
            class_wait <= 1'b0;
          end else if (!cfg_busy && !events.write_slot_busy) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
          end
        end

        WR_SYMBOL_WAIT: begin
          if (commands.symbol_start) begin
            symbol_bad_index <= commands.symbol_reject;
            if (commands.symbol_reject) begin
              wr_state <= WR_RESP;
              b_valid  <= 1'b1;
            end else begin
              wr_state <= WR_SYMBOL_SEND;
            end
          end
        end

        WR_SYMBOL_SEND: begin
          if (commands.symbol_taken) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
          end
        end

        WR_CONTROL_WAIT: begin
          if (!commands.control_busy) wr_state <= WR_CONTROL_SEND;
        end

        // Answered once the sequencer has taken the op, so that traffic sent
        // after the response is decided after it
        WR_CONTROL_SEND: begin
          if (commands.control_taken) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
          end
        end

        WR_RESP: begin
          if (b_fire) begin
            wr_state <= WR_IDLE;
            b_valid  <= 1'b0;
          end
        end

        default: wr_state <= WR_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write as seen by the other control units
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < SHADOW_WORDS; k++) begin
      write.shadow[32*k+:32] = shadow[k];
    end
  end

  assign write.start                 = wr_state == WR_IDLE && aw_held && w_held;
  assign write.command               = wr_data[2:0];
  assign write.kill_value            = wr_data[0];
  assign write.kill_enable           = wr_strb[0];
  assign write.session_mask          = wr_data[N_SESSIONS-1:0];
  assign write.session_enable        = bit_enable[N_SESSIONS-1:0];
  assign write.select_kill           = wr_addr == ADDR_KILL;
  assign write.select_session_kill   = wr_addr == ADDR_SESSION_KILL;
  assign write.select_cancel_on_kill = wr_addr == ADDR_CANCEL_ON_KILL;
  assign write.cancel_mask           = wr_data[KILL_KINDS-1:0];
  assign write.cancel_mask_enable    = bit_enable[KILL_KINDS-1:0];
  assign write.commit_cycle          = wr_state == WR_COMMIT_CYCLE;
  assign write.settle                = wr_state == WR_SETTLE;
  assign write.symbol_wait           = wr_state == WR_SYMBOL_WAIT;
  assign write.symbol_send           = wr_state == WR_SYMBOL_SEND;
  assign write.control_wait          = wr_state == WR_CONTROL_WAIT;
  assign write.commit_valid          = cfg_valid_q;
  assign write.table_id              = cfg_table_q;
  assign write.index                 = cfg_index_q;
  assign write.from_shadow           = cfg_from_shadow;
  assign write.value                 = cfg_value;
  assign write.class_commit          = class_commit;
  assign write.class_wait            = class_wait;
  assign write.launch_ok             = cfg_launch_ok;
  assign write.commit_launch         = commit_launch;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic  [AXIL_ADDR_W-1:0] rd_addr;
  logic                    counter_hit;
  word_t                   counter_data;

  pbr_counter_bank u_counter_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .verdict_valid    (verdict.valid && verdict.ready),
      .verdict_kind     (verdict.data.kind),
      .verdict_approve  (verdict.data.approve),
      .verdict_generated(verdict.data.generated),
      .verdict_port     (verdict.data.port),
      .verdict_fail     (verdict.data.fail),
      .verdict_outcome  (verdict.data.rpt_outcome),
      .ref_dropped      (ref_dropped),
      .rd_addr          (rd_addr),
      .rd_hit           (counter_hit),
      .rd_data          (counter_data)
  );

  // ---------------------------------------------------------------------------
  // AXI4-Lite read
  // ---------------------------------------------------------------------------
  logic        rd_addr_valid;
  logic        r_valid;
  word_t       rd_value;
  logic        rd_mapped;
  sym_status_e symbol_status_shown;

  assign s_axil_arready = rst_n & ~rd_addr_valid & ~r_valid;
  assign s_axil_rvalid  = rst_n & r_valid;

  always_comb begin
    if (commands.symbol_busy || wr_state == WR_SYMBOL_SEND) begin
      symbol_status_shown = SYM_ST_BUSY;
    end else if (symbol_bad_index) begin
      symbol_status_shown = SYM_ST_BAD_INDEX;
    end else begin
      symbol_status_shown = sym_status;
    end
  end

  always_comb begin
    rd_mapped = 1'b1;
    rd_value  = '0;
    if (rd_addr >= ADDR_SHADOW && rd_addr < ADDR_SHADOW + 16'(4 * SHADOW_WORDS)) begin
      rd_value = shadow[rd_addr[5:2]];
    end else if (rd_addr >= ADDR_CTL_RESULT && rd_addr < ADDR_CTL_RESULT + 16'(4 * RESULT_WORDS)) begin
      rd_value = commands.control_result[rd_addr[4:3]][32*rd_addr[2]+:32];
    end else if (counter_hit) begin
      rd_value = counter_data;
    end else begin
      case (rd_addr)
        ADDR_ID: rd_value = ID_VALUE;
        ADDR_VERSION: rd_value = VERSION_VALUE;
        ADDR_BUILD0: rd_value = {8'(QTY_W), 8'(PRICE_W), 8'(N_SESSIONS), 8'(N_PORTS)};
        ADDR_BUILD1:
        rd_value = {
          16'(N_TRADERS), 8'(N_FIRMS), 4'(STP_LEVELS), 1'b0, AUDIT_EN, PAIR_LIMIT_EN, THROTTLE_EN
        };
        ADDR_N_SYMBOLS: rd_value = N_SYMBOLS;
        ADDR_N_ACCOUNTS: rd_value = N_ACCOUNTS;
        ADDR_N_ORDERS: rd_value = N_ORDERS;
        ADDR_N_PAIRS: rd_value = N_PAIRS;
        ADDR_STATUS:
        rd_value = {
          27'd0,
          pass_waiting,
          walk_active,
          events.kill_bit | events.kill_pin,
          events.kill_pin,
          init_done
        };
        ADDR_KILL: rd_value = {31'd0, events.kill_bit};
        ADDR_SESSION_KILL: rd_value = 32'(events.session_kill);
        ADDR_CANCEL_ON_KILL: rd_value = 32'(events.cancel_enable);
        ADDR_SYM_STATUS: rd_value = 32'(symbol_status_shown);
        ADDR_CTL_STATUS: rd_value = {30'd0, commands.control_ok, commands.control_busy};
        ADDR_ACCOUNT_KILL, ADDR_FIRM_KILL, ADDR_TRADER_KILL, ADDR_COMMIT, ADDR_SYM_CMD, ADDR_CTL_OP:
        rd_value = '0;
        default: rd_mapped = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_addr_valid <= 1'b0;
      r_valid       <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        rd_addr_valid <= 1'b1;
      end
      if (rd_addr_valid) begin
        rd_addr_valid <= 1'b0;
        r_valid       <= 1'b1;
        s_axil_rdata  <= rd_value;
        s_axil_rresp  <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      end
      if (s_axil_rvalid && s_axil_rready) r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  end

endmodule
