// =============================================================================
// pbr_control.sv : AXI4-Lite registers, limit commits, kill and init
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_control
  import pbr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [TIME_W-1:0]        tod,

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

    // Kill pin, asynchronous
    input  logic                     kill_in,

    // Init sweep and table commits
    output logic                     init_done,
    pbr_cfg_if.ctl                   cfg,
    input  logic                     cfg_busy,

    // Kill state to the static checks
    output logic                     kill_global,
    output logic [N_SESSIONS-1:0]    kill_session,

    // Symbol commands and the index clear of an insert
    pbr_chan_if.src                  sym_cmd,
    input  sym_status_e              sym_status,
    input  logic                     clear_valid,
    input  logic [SYM_IDX_W-1:0]     clear_index,
    output logic                     clear_done,

    // Control ops through the sequencer and their results
    pbr_chan_if.src                  ctl,
    pbr_chan_if.tap                  verdict,
    input  logic [SEQ_W-1:0]         next_seq,

    // Audit events
    pbr_chan_if.src                  evt,

    // Event counts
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
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SHADOW = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COMMIT = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SYM_CMD = 16'h0090;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SYM_STATUS = 16'h0094;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_OP = 16'h00A0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_STATUS = 16'h00A4;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTL_RESULT = 16'h00C0;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PORT_COUNT = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REASON_COUNT = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_DROPPED_COUNT = 16'h0290;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h5042_5452;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned SHADOW_WORDS = 16;
  localparam int unsigned RESULT_WORDS = 8;
  localparam int unsigned CLASS_ENTRIES = 16;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // Kill scopes in the audit record
  localparam logic [31:0] SCOPE_GLOBAL = 32'd0;
  localparam logic [31:0] SCOPE_SESSION = 32'd1;
  localparam logic [31:0] SCOPE_ACCOUNT = 32'd2;
  localparam logic [31:0] SCOPE_PIN = 32'd3;

  // next_seq of this cycle and of the three before. Class commits take
  // effect in the last cycle of cfg_busy and are stamped one cycle later.
  localparam int unsigned SEQ_HISTORY = 4;

  typedef logic [AXIL_DATA_W-1:0] word_t;
  typedef logic [$clog2(SEQ_HISTORY)-1:0] history_index_t;
  typedef logic [SYM_IDX_W-1:0] sym_index_t;

  typedef enum logic [3:0] {
    WR_IDLE,
    WR_COMMIT,
    WR_COMMIT_CYCLE,
    WR_SETTLE,
    WR_SYM_WAIT,
    WR_SYM_SEND,
    WR_CTL_WAIT,
    WR_CTL_SEND,
    WR_RESP
  } write_state_e;

  typedef enum logic [1:0] {
    CLR_IDLE,
    CLR_INVALIDATE,
    CLR_ATTR,
    CLR_DONE
  } clear_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic history_index_t sample_index(input cfg_table_e table_id);
    int unsigned sample;
    case (table_id)
      CFG_ACCOUNT_ORDER:                          sample = SAMPLE_ACCOUNT_ORDER;
      CFG_ACCOUNT_RISK:                           sample = SAMPLE_ACCOUNT_RISK;
      CFG_ACCOUNT_THROTTLE, CFG_SESSION_THROTTLE: sample = SAMPLE_THROTTLE;
      CFG_SYMBOL_ATTR:                            sample = SAMPLE_SYMBOL_ATTR;
      CFG_TICK_CLASS, CFG_LOT_CLASS:              sample = SAMPLE_CLASS;
      CFG_STALE_LIMIT:                            sample = SAMPLE_STALE;
      CFG_REF_INVALIDATE:                         sample = SAMPLE_REFERENCE;
      default:                                    sample = SAMPLE_KILL;
    endcase
    return history_index_t'(sample - 2);
  endfunction

  function automatic logic commit_index_ok(input cfg_table_e table_id, input logic [23:0] index);
    case (table_id)
      CFG_ACCOUNT_ORDER, CFG_ACCOUNT_RISK, CFG_ACCOUNT_THROTTLE, CFG_ACCOUNT_KILL:
      return index < 24'(N_ACCOUNTS);
      CFG_SESSION_THROTTLE: return index < 24'(N_SESSIONS);
      CFG_SYMBOL_ATTR, CFG_REF_INVALIDATE: return index < 24'(N_SYMBOLS);
      CFG_TICK_CLASS, CFG_LOT_CLASS: return index < 24'(CLASS_ENTRIES);
      CFG_STALE_LIMIT: return index == '0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic signed [POS_W-1:0] saturate_position(input logic signed [63:0] value);
    logic signed [63:0] max_value;
    logic signed [63:0] min_value;
    max_value = (64'sd1 <<< (POS_W - 1)) - 64'sd1;
    min_value = -(64'sd1 <<< (POS_W - 1));
    if (value > max_value) return max_value[POS_W-1:0];
    if (value < min_value) return min_value[POS_W-1:0];
    return value[POS_W-1:0];
  endfunction

  function automatic logic counter_address(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr >= ADDR_PORT_COUNT && addr < ADDR_PORT_COUNT + 16'(8 * N_PORTS)) ||
        (addr >= ADDR_REASON_COUNT && addr <= ADDR_DROPPED_COUNT);
  endfunction

  function automatic audit_evt_t audit_record(
      input audit_kind_e kind, input cfg_table_e table_id, input logic [31:0] index,
      input logic [SEQ_W-1:0] seq_first, input logic [TIME_W-1:0] now, input logic [255:0] data);
    audit_evt_t record;
    record.kind      = kind;
    record.table_id  = table_id;
    record.index     = index;
    record.seq_first = seq_first;
    record.now       = now;
    record.data      = data;
    return record;
  endfunction

  function automatic word_t apply_strobe(input word_t old_value, input word_t new_value,
                                         input logic [AXIL_DATA_W/8-1:0] strobe);
    word_t result;
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  logic               sweep;
  logic [SWEEP_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep      <= 1'b1;
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (sweep) begin
      if (sweep_addr == SWEEP_W'(SWEEP_DEPTH - 1)) begin
        sweep     <= 1'b0;
        init_done <= 1'b1;
      end else begin
        sweep_addr <= sweep_addr + 1'b1;
      end
    end
  end

  assign cfg.sweep      = sweep;
  assign cfg.sweep_addr = sweep_addr;

  // ---------------------------------------------------------------------------
  // Sequence number history
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] seq_past   [SEQ_HISTORY-1];
  logic [SEQ_W-1:0] seq_history[SEQ_HISTORY];

  always_comb begin
    seq_history[0] = next_seq;
    for (int k = 1; k < SEQ_HISTORY; k++) begin
      seq_history[k] = seq_past[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SEQ_HISTORY - 1; k++) begin
      if (!rst_n) seq_past[k] <= '0;
      else seq_past[k] <= seq_history[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Kill pin
  // ---------------------------------------------------------------------------
  logic kill_pin;
  logic kill_pin_prev;
  logic pin_change;

  pbr_sync #(
      .WIDTH(1)
  ) u_kill_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(kill_in),
      .sync_out(kill_pin)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_pin_prev <= 1'b0;
    end else begin
      kill_pin_prev <= kill_pin;
    end
  end

  assign pin_change = kill_pin ^ kill_pin_prev;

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

  // Ready is gated by reset so that nothing is taken while the block is held
  assign s_axil_awready = rst_n & ~aw_held;
  assign s_axil_wready  = rst_n & ~w_held;
  assign s_axil_bvalid  = b_valid;
  assign s_axil_bresp   = b_resp;
  assign b_fire         = b_valid & s_axil_bready;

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
  logic       wr_shadow;
  logic       wr_read_only;
  logic       commit_ok;
  logic       account_kill_ok;
  logic       sym_cmd_ok;
  logic       ctl_op_ok;
  cfg_table_e commit_table;

  assign commit_table = cfg_table_e'(wr_data[3:0]);

  always_comb begin
    wr_shadow = wr_addr >= ADDR_SHADOW && wr_addr < ADDR_SHADOW + 16'(4 * SHADOW_WORDS);
    wr_read_only    = wr_addr <= ADDR_STATUS || wr_addr == ADDR_SYM_STATUS ||
        wr_addr == ADDR_CTL_STATUS ||
        (wr_addr >= ADDR_CTL_RESULT && wr_addr < ADDR_CTL_RESULT + 16'(4 * RESULT_WORDS)) ||
        counter_address(wr_addr);
    commit_ok = commit_index_ok(commit_table, wr_data[31:8]);
    account_kill_ok = wr_data[30:0] < 31'(N_ACCOUNTS);
    sym_cmd_ok = wr_data[1:0] != 2'd3;
    ctl_op_ok       = wr_data[2:0] inside {CTL_READ_ACCOUNT, CTL_READ_PAIR, CTL_LOAD_POSITION,
                                           CTL_READ_ORDER, CTL_READ_THROTTLE};
  end

  // ---------------------------------------------------------------------------
  // Registers written by software
  // ---------------------------------------------------------------------------
  word_t                  shadow            [SHADOW_WORDS];
  logic                   kill_reg;
  logic  [N_SESSIONS-1:0] session_kill_reg;
  logic  [N_SESSIONS-1:0] session_kill_next;
  logic                   kill_next;
  logic  [           3:0] shadow_select;

  assign shadow_select = wr_addr[5:2];
  assign kill_next = wr_strb[0] ? wr_data[0] : kill_reg;
  assign session_kill_next = N_SESSIONS'(apply_strobe(word_t'(session_kill_reg), wr_data, wr_strb));

  assign kill_global = kill_reg | kill_pin;
  assign kill_session = session_kill_reg;

  // A control op on an account or port past the build's range would alias
  // another one, so it is refused
  logic ctl_target_ok;

  assign ctl_target_ok = (wr_data[2:0] == CTL_READ_ORDER) ?
      ({1'b0, shadow[0][27:24]} < 5'(N_PORTS)) : (shadow[0][15:0] < 16'(N_ACCOUNTS));

  // ---------------------------------------------------------------------------
  // Write sequencing
  // ---------------------------------------------------------------------------
  write_state_e                    wr_state;
  logic                            cfg_valid_q;
  cfg_table_e                      cfg_table_q;
  logic         [      31:0]       cfg_index_q;
  logic                            cfg_from_shadow;
  logic                            cfg_bit0;
  logic                            cfg_launch_ok;
  logic                            commit_launch;
  logic                            commit_held;

  // Index clear of an insert
  clear_state_e                    clear_state;
  logic                            clear_launch;
  logic                            clear_commit;
  cfg_table_e                      clear_table;
  sym_index_t                      clear_index_q;
  logic                            clear_owed;

  // Slots for audit records
  logic                            write_rec_valid;
  logic                            class_commit;
  logic                            class_wait;
  logic         [ SEQ_W-1:0]       class_seq;
  audit_evt_t                      write_rec;
  logic                            global_rec_valid;
  audit_evt_t                      global_rec;
  logic                            session_rec_valid;
  audit_evt_t                      session_rec;
  logic                            symbol_rec_valid;
  audit_evt_t                      symbol_rec;
  logic                            pin_rec_valid;
  audit_evt_t                      pin_rec;
  logic                            pin_next_valid;
  logic         [ SEQ_W-1:0]       pin_next_seq;
  logic         [TIME_W-1:0]       pin_next_now;

  // Symbol command and control op state
  sym_cmd_t                        sym_active;
  logic         [      31:0]       sym_active_index;
  logic                            sym_start;
  logic                            sym_reject;
  logic                            sym_wait;
  logic                            sym_bad_index;
  logic                            sym_idle;
  logic                            sym_fire;
  logic                            ctl_valid_q;
  ctl_req_t                        ctl_req_q;
  logic                            ctl_busy;
  logic                            ctl_ok;
  logic         [       3:0][63:0] ctl_result;
  logic                            control_verdict;
  ctl_req_t                        ctl_req_next;

  // Audit grant
  logic                            global_fire;
  logic                            session_fire;
  logic                            write_fire;
  logic                            symbol_fire;
  logic                            pin_fire;

  assign cfg_launch_ok = init_done & ~cfg_busy & ~cfg.valid;
  assign commit_launch = (wr_state == WR_COMMIT) & cfg_launch_ok & ~commit_held;
  assign sym_idle      = ~sym_wait & ~symbol_rec_valid;
  assign sym_fire      = sym_cmd.valid & sym_cmd.ready;

  always_comb begin
    ctl_req_next            = '0;
    ctl_req_next.ctl        = ctl_kind_e'(wr_data[2:0]);
    ctl_req_next.port       = shadow[0][24+:PORT_W];
    ctl_req_next.account    = shadow[0][ACCOUNT_W-1:0];
    ctl_req_next.coid       = shadow[1];
    ctl_req_next.sym_key    = {shadow[3], shadow[2]};
    ctl_req_next.position   = saturate_position({shadow[5], shadow[4]});
    ctl_req_next.hash.sym0  = hash_symbol(1'b0, ctl_req_next.sym_key);
    ctl_req_next.hash.sym1  = hash_symbol(1'b1, ctl_req_next.sym_key);
    ctl_req_next.hash.book0 = hash_book(1'b0, ctl_req_next.port, ctl_req_next.coid);
    ctl_req_next.hash.book1 = hash_book(1'b1, ctl_req_next.port, ctl_req_next.coid);
    ctl_req_next.hash.pair0 = hash_pair(1'b0, ctl_req_next.account, ctl_req_next.sym_key);
    ctl_req_next.hash.pair1 = hash_pair(1'b1, ctl_req_next.account, ctl_req_next.sym_key);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state          <= WR_IDLE;
      b_valid           <= 1'b0;
      b_resp            <= RESP_OKAY;
      kill_reg          <= 1'b0;
      session_kill_reg  <= '0;
      cfg_valid_q       <= 1'b0;
      cfg_table_q       <= CFG_NONE;
      cfg_index_q       <= '0;
      cfg_from_shadow   <= 1'b0;
      cfg_bit0          <= 1'b0;
      write_rec_valid   <= 1'b0;
      class_wait        <= 1'b0;
      global_rec_valid  <= 1'b0;
      session_rec_valid <= 1'b0;
      sym_bad_index     <= 1'b0;
      ctl_valid_q       <= 1'b0;
      ctl_busy          <= 1'b0;
      ctl_ok            <= 1'b0;
      ctl_result        <= '0;
      for (int k = 0; k < SHADOW_WORDS; k++) begin
        shadow[k] <= '0;
      end
    end else begin
      cfg_valid_q <= 1'b0;

      // Records leave on the audit channel
      if (write_fire) write_rec_valid <= 1'b0;
      if (global_fire) global_rec_valid <= 1'b0;
      if (session_fire) session_rec_valid <= 1'b0;

      // Control op hand-off and result
      if (ctl.valid && ctl.ready) ctl_valid_q <= 1'b0;
      if (control_verdict) begin
        ctl_busy   <= 1'b0;
        ctl_ok     <= verdict.data.ctl_ok;
        ctl_result <= verdict.data.ctl_data;
      end

      case (wr_state)
        WR_IDLE: begin
          if (aw_held && w_held) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
            b_resp   <= RESP_OKAY;

            if (wr_shadow) begin
              shadow[shadow_select] <= apply_strobe(shadow[shadow_select], wr_data, wr_strb);
            end else if (wr_addr == ADDR_KILL) begin
              kill_reg <= kill_next;
              if (kill_next != kill_reg) begin
                // A second change while the first record still waits keeps the
                // response back until the record has left, so none is lost.
                if (global_rec_valid && !global_fire) begin
                  write_rec_valid <= 1'b1;
                  wr_state        <= WR_SETTLE;
                  b_valid         <= 1'b0;
                end else begin
                  global_rec_valid <= 1'b1;
                end
              end
            end else if (wr_addr == ADDR_SESSION_KILL) begin
              session_kill_reg <= session_kill_next;
              if (session_kill_next != session_kill_reg) begin
                if (session_rec_valid && !session_fire) begin
                  write_rec_valid <= 1'b1;
                  wr_state        <= WR_SETTLE;
                  b_valid         <= 1'b0;
                end else begin
                  session_rec_valid <= 1'b1;
                end
              end
            end else if (wr_addr == ADDR_ACCOUNT_KILL) begin
              if (account_kill_ok) begin
                wr_state        <= WR_COMMIT;
                b_valid         <= 1'b0;
                cfg_table_q     <= CFG_ACCOUNT_KILL;
                cfg_index_q     <= {1'b0, wr_data[30:0]};
                cfg_from_shadow <= 1'b0;
                cfg_bit0        <= wr_data[31];
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_COMMIT) begin
              if (commit_ok) begin
                wr_state        <= WR_COMMIT;
                b_valid         <= 1'b0;
                cfg_table_q     <= commit_table;
                cfg_index_q     <= {8'h00, wr_data[31:8]};
                cfg_from_shadow <= 1'b1;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_SYM_CMD) begin
              if (sym_cmd_ok) begin
                wr_state <= WR_SYM_WAIT;
                b_valid  <= 1'b0;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (wr_addr == ADDR_CTL_OP) begin
              if (ctl_op_ok && ctl_target_ok) begin
                wr_state <= WR_CTL_WAIT;
                b_valid  <= 1'b0;
              end else begin
                b_resp <= RESP_SLVERR;
              end
            end else if (!wr_read_only) begin
              b_resp <= RESP_SLVERR;
            end
          end
        end

        WR_COMMIT: begin
          if (commit_launch) begin
            cfg_valid_q <= 1'b1;
            wr_state    <= WR_COMMIT_CYCLE;
          end
        end

        WR_COMMIT_CYCLE: begin
          write_rec_valid <= !class_commit;
          class_wait      <= class_commit;
          wr_state        <= WR_SETTLE;
        end

        // cfg_busy is sampled from the cycle after the commit, when it has risen
        WR_SETTLE: begin
          if (!cfg_busy && class_wait) begin
            write_rec_valid <= 1'b1;
            class_wait      <= 1'b0;
          end else if (!cfg_busy && !write_rec_valid) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
          end
        end

        WR_SYM_WAIT: begin
          if (sym_start) begin
            sym_bad_index <= sym_reject;
            if (sym_reject) begin
              wr_state <= WR_RESP;
              b_valid  <= 1'b1;
            end else begin
              wr_state <= WR_SYM_SEND;
            end
          end
        end

        WR_SYM_SEND: begin
          if (sym_fire) begin
            wr_state <= WR_RESP;
            b_valid  <= 1'b1;
          end
        end

        WR_CTL_WAIT: begin
          if (!ctl_busy) begin
            ctl_valid_q <= 1'b1;
            ctl_req_q   <= ctl_req_next;
            ctl_busy    <= 1'b1;
            ctl_ok      <= 1'b0;
            wr_state    <= WR_CTL_SEND;
          end
        end

        // Answered once the sequencer has taken the op, so that traffic sent
        // after the response is decided after it
        WR_CTL_SEND: begin
          if (ctl.valid && ctl.ready) begin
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
  // Record contents
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] kill_seq;
  logic [SEQ_W-1:0] commit_seq;
  logic [SEQ_W-1:0] pin_seq;

  assign kill_seq = seq_history[history_index_t'(SAMPLE_KILL-2)];

  always_comb begin
    commit_seq = seq_history[0];
    for (int k = 1; k < SEQ_HISTORY; k++) begin
      if (sample_index(cfg_table_q) == history_index_t'(k)) commit_seq = seq_history[k];
    end
  end

  assign class_commit = cfg_table_q == CFG_TICK_CLASS || cfg_table_q == CFG_LOT_CLASS;
  assign class_seq    = seq_history[history_index_t'(SAMPLE_CLASS - 1)];

  // The pin change is seen one cycle after it reached kill_global
  assign pin_seq = seq_history[history_index_t'(SAMPLE_KILL-1)];

  always_ff @(posedge clk) begin
    if (wr_state == WR_IDLE && aw_held && w_held) begin
      if (wr_addr == ADDR_KILL && kill_next != kill_reg) begin
        if (global_rec_valid && !global_fire) begin
          write_rec <=
              audit_record(AUD_KILL, CFG_NONE, SCOPE_GLOBAL, kill_seq, tod, 256'(kill_next));
        end else begin
          global_rec <=
              audit_record(AUD_KILL, CFG_NONE, SCOPE_GLOBAL, kill_seq, tod, 256'(kill_next));
        end
      end
      if (wr_addr == ADDR_SESSION_KILL && session_kill_next != session_kill_reg) begin
        if (session_rec_valid && !session_fire) begin
          write_rec <= audit_record(AUD_KILL, CFG_NONE, SCOPE_SESSION, kill_seq, tod,
                                    256'(session_kill_next));
        end else begin
          session_rec <= audit_record(AUD_KILL, CFG_NONE, SCOPE_SESSION, kill_seq, tod,
                                      256'(session_kill_next));
        end
      end
    end

    // A class entry changes in the last cycle of cfg_busy, so its record is
    // stamped in the cycle after that
    if (wr_state == WR_SETTLE && class_wait && !cfg_busy) begin
      write_rec <= audit_record(
          AUD_LIMIT_WRITE,
          cfg_table_q,
          cfg_index_q,
          class_seq,
          tod,
          {
            shadow[7], shadow[6], shadow[5], shadow[4], shadow[3], shadow[2], shadow[1], shadow[0]
          }
      );
    end

    // An account kill is logged with the word as written, value and account
    if (wr_state == WR_COMMIT_CYCLE && !class_commit) begin
      if (cfg_table_q == CFG_ACCOUNT_KILL) begin
        write_rec <= audit_record(AUD_KILL, CFG_NONE, SCOPE_ACCOUNT, commit_seq, tod,
                                  256'({cfg_bit0, cfg_index_q[30:0]}));
      end else begin
        write_rec <= audit_record(
            AUD_LIMIT_WRITE,
            cfg_table_q,
            cfg_index_q,
            commit_seq,
            tod,
            {
              shadow[7], shadow[6], shadow[5], shadow[4], shadow[3], shadow[2], shadow[1], shadow[0]
            }
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table commit bus
  // ---------------------------------------------------------------------------
  logic [CFG_DATA_W-1:0] shadow_flat;

  always_comb begin
    for (int k = 0; k < SHADOW_WORDS; k++) begin
      shadow_flat[32*k+:32] = shadow[k];
    end
  end

  assign cfg.valid    = cfg_valid_q | clear_commit;
  assign cfg.table_id = clear_commit ? clear_table : cfg_table_q;
  assign cfg.index    = clear_commit ? 32'(clear_index_q) : cfg_index_q;
  assign cfg.data     = clear_commit ? '0 : cfg_from_shadow ? shadow_flat : CFG_DATA_W'(cfg_bit0);

  // ---------------------------------------------------------------------------
  // Symbol commands
  // ---------------------------------------------------------------------------
  logic sym_done;

  assign sym_start  = wr_state == WR_SYM_WAIT && init_done && sym_idle;
  // Only an insert names an index; delete and set class take the key alone
  assign sym_reject = sym_start && wr_data[1:0] == SYM_CMD_INSERT && shadow[2] >= N_SYMBOLS;
  assign sym_done   = sym_wait && sym_status != SYM_ST_BUSY;

  // Command fields are held for the whole command because software may load
  // the shadow for the next one as soon as this one has been handed over.
  always_ff @(posedge clk) begin
    if (sym_start) begin
      sym_active.cmd        <= sym_cmd_e'(wr_data[1:0]);
      sym_active.key        <= {shadow[1], shadow[0]};
      sym_active.sym_idx    <= shadow[2][SYM_IDX_W-1:0];
      sym_active.tick_class <= shadow[3][3:0];
      sym_active.lot_class  <= shadow[3][7:4];
      sym_active_index      <= shadow[2];
    end
  end

  assign sym_cmd.valid = wr_state == WR_SYM_SEND;
  assign sym_cmd.data  = sym_active;

  // The resolver shows busy from the cycle after it takes a command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_wait         <= 1'b0;
      symbol_rec_valid <= 1'b0;
    end else begin
      if (symbol_fire) symbol_rec_valid <= 1'b0;
      if (sym_fire) sym_wait <= 1'b1;
      if (sym_done) sym_wait <= 1'b0;
      if (sym_done || sym_reject) symbol_rec_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_reject) begin
      symbol_rec <= audit_record(
          AUD_SYMBOL,
          CFG_NONE,
          shadow[2],
          seq_history[0],
          tod,
          {
            168'd0, shadow[3][7:0], 5'd0, SYM_ST_BAD_INDEX, 6'd0, wr_data[1:0], shadow[1], shadow[0]
          }
      );
    end else if (sym_done) begin
      symbol_rec <= audit_record(
          AUD_SYMBOL,
          CFG_NONE,
          sym_active_index,
          seq_history[0],
          tod,
          {
            168'd0,
            sym_active.lot_class,
            sym_active.tick_class,
            5'd0,
            sym_status,
            6'd0,
            sym_active.cmd,
            sym_active.key
          }
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Index clear of an insert
  // ---------------------------------------------------------------------------
  // The resolver asks for the clear once the index and key checks of an
  // insert have passed and makes no table write before the acknowledge, which
  // is given in the cycle of the attribute commit.

  // SYM_CMD is answered before the clear, so a COMMIT of SYMBOL_ATTR waits
  // until the clear is done or the insert has failed. Otherwise attributes
  // set for the new symbol right after the response could be wiped.
  assign commit_held = clear_owed && cfg_table_q == CFG_SYMBOL_ATTR;
  assign clear_launch = (clear_state inside {CLR_INVALIDATE, CLR_ATTR}) && cfg_launch_ok &&
                        !commit_launch;
  assign clear_done = clear_state == CLR_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_state  <= CLR_IDLE;
      clear_commit <= 1'b0;
      clear_table  <= CFG_REF_INVALIDATE;
      clear_owed   <= 1'b0;
    end else begin
      clear_commit <= clear_launch;

      case (clear_state)
        CLR_IDLE: begin
          if (clear_valid) clear_state <= CLR_INVALIDATE;
        end

        CLR_INVALIDATE: begin
          if (clear_launch) begin
            clear_table <= CFG_REF_INVALIDATE;
            clear_state <= CLR_ATTR;
          end
        end

        CLR_ATTR: begin
          if (clear_launch) begin
            clear_table <= CFG_SYMBOL_ATTR;
            clear_state <= CLR_DONE;
          end
        end

        default: clear_state <= CLR_IDLE;
      endcase

      if (sym_fire) clear_owed <= sym_active.cmd == SYM_CMD_INSERT;
      else if (clear_done || sym_done) clear_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_state == CLR_IDLE && clear_valid) clear_index_q <= clear_index;
  end

  // ---------------------------------------------------------------------------
  // Control ops
  // ---------------------------------------------------------------------------
  assign ctl.valid       = ctl_valid_q;
  assign ctl.data        = ctl_req_q;
  assign control_verdict = verdict.valid && verdict.ready && verdict.data.kind == OP_CONTROL;

  // ---------------------------------------------------------------------------
  // Kill pin records
  // ---------------------------------------------------------------------------
  // One record waits on the channel and one more change is held behind it.
  // A pin that returns to the waiting value drops the held change, so a pulse
  // shorter than an audit stall leaves no record of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_rec_valid  <= 1'b0;
      pin_next_valid <= 1'b0;
    end else begin
      if (pin_fire && pin_next_valid) begin
        pin_rec.data      <= {255'd0, ~pin_rec.data[0]};
        pin_rec.seq_first <= pin_next_seq;
        pin_rec.now       <= pin_next_now;
        pin_next_valid    <= 1'b0;
      end else if (pin_fire) begin
        pin_rec_valid <= 1'b0;
      end

      if (pin_change) begin
        if (!pin_rec_valid || (pin_fire && !pin_next_valid)) begin
          pin_rec_valid <= 1'b1;
          pin_rec <= audit_record(AUD_KILL, CFG_NONE, SCOPE_PIN, pin_seq, tod, 256'(kill_pin));
        end else if (kill_pin != (pin_fire ? ~pin_rec.data[0] : pin_rec.data[0])) begin
          pin_next_valid <= 1'b1;
          pin_next_seq   <= pin_seq;
          pin_next_now   <= tod;
        end else begin
          pin_next_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Audit channel
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_PIN,
    SRC_GLOBAL,
    SRC_SESSION,
    SRC_WRITE,
    SRC_SYMBOL
  } evt_source_e;

  evt_source_e grant_q;
  evt_source_e grant;
  logic        evt_fire;

  // Hold the grant while a record waits so that its data stays stable
  always_comb begin
    if (grant_q != SRC_NONE) grant = grant_q;
    else if (pin_rec_valid) grant = SRC_PIN;
    else if (global_rec_valid) grant = SRC_GLOBAL;
    else if (session_rec_valid) grant = SRC_SESSION;
    else if (write_rec_valid) grant = SRC_WRITE;
    else if (symbol_rec_valid) grant = SRC_SYMBOL;
    else grant = SRC_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= SRC_NONE;
    end else if (evt_fire) begin
      grant_q <= SRC_NONE;
    end else begin
      grant_q <= grant;
    end
  end

  assign evt.valid = grant != SRC_NONE;
  assign evt_fire  = evt.valid & evt.ready;

  always_comb begin
    case (grant)
      SRC_PIN:     evt.data = pin_rec;
      SRC_GLOBAL:  evt.data = global_rec;
      SRC_SESSION: evt.data = session_rec;
      SRC_WRITE:   evt.data = write_rec;
      SRC_SYMBOL:  evt.data = symbol_rec;
      default:     evt.data = '0;
    endcase
  end

  assign pin_fire     = evt_fire && grant == SRC_PIN;
  assign global_fire  = evt_fire && grant == SRC_GLOBAL;
  assign session_fire = evt_fire && grant == SRC_SESSION;
  assign write_fire   = evt_fire && grant == SRC_WRITE;
  assign symbol_fire  = evt_fire && grant == SRC_SYMBOL;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic  [AXIL_ADDR_W-1:0] rd_addr;
  logic                    counter_hit;
  word_t                   counter_data;

  pbr_counter_bank u_counter_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .verdict_valid  (verdict.valid && verdict.ready),
      .verdict_kind   (verdict.data.kind),
      .verdict_approve(verdict.data.approve),
      .verdict_port   (verdict.data.port),
      .verdict_fail   (verdict.data.fail),
      .verdict_outcome(verdict.data.rpt_outcome),
      .ref_dropped    (ref_dropped),
      .rd_addr        (rd_addr),
      .rd_hit         (counter_hit),
      .rd_data        (counter_data)
  );

  // ---------------------------------------------------------------------------
  // AXI4-Lite read
  // ---------------------------------------------------------------------------
  logic        rd_addr_valid;
  logic        r_valid;
  word_t       rd_value;
  logic        rd_mapped;
  sym_status_e sym_status_shown;

  assign s_axil_arready = rst_n & ~rd_addr_valid & ~r_valid;
  assign s_axil_rvalid  = r_valid;

  always_comb begin
    if (sym_wait || wr_state == WR_SYM_SEND) begin
      sym_status_shown = SYM_ST_BUSY;
    end else if (sym_bad_index) begin
      sym_status_shown = SYM_ST_BAD_INDEX;
    end else begin
      sym_status_shown = sym_status;
    end
  end

  always_comb begin
    rd_mapped = 1'b1;
    rd_value  = '0;
    if (rd_addr >= ADDR_SHADOW && rd_addr < ADDR_SHADOW + 16'(4 * SHADOW_WORDS)) begin
      rd_value = shadow[rd_addr[5:2]];
    end else if (rd_addr >= ADDR_CTL_RESULT && rd_addr < ADDR_CTL_RESULT + 16'(4 * RESULT_WORDS)) begin
      rd_value = ctl_result[rd_addr[4:3]][32*rd_addr[2]+:32];
    end else if (counter_hit) begin
      rd_value = counter_data;
    end else begin
      case (rd_addr)
        ADDR_ID: rd_value = ID_VALUE;
        ADDR_VERSION: rd_value = VERSION_VALUE;
        ADDR_BUILD0: rd_value = {8'(QTY_W), 8'(PRICE_W), 8'(N_SESSIONS), 8'(N_PORTS)};
        ADDR_BUILD1: rd_value = {29'd0, AUDIT_EN, PAIR_LIMIT_EN, THROTTLE_EN};
        ADDR_N_SYMBOLS: rd_value = N_SYMBOLS;
        ADDR_N_ACCOUNTS: rd_value = N_ACCOUNTS;
        ADDR_N_ORDERS: rd_value = N_ORDERS;
        ADDR_N_PAIRS: rd_value = N_PAIRS;
        ADDR_STATUS: rd_value = {29'd0, kill_global, kill_pin, init_done};
        ADDR_KILL: rd_value = {31'd0, kill_reg};
        ADDR_SESSION_KILL: rd_value = 32'(session_kill_reg);
        ADDR_SYM_STATUS: rd_value = 32'(sym_status_shown);
        ADDR_CTL_STATUS: rd_value = {30'd0, ctl_ok, ctl_busy};
        ADDR_ACCOUNT_KILL, ADDR_COMMIT, ADDR_SYM_CMD, ADDR_CTL_OP: rd_value = '0;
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
      if (r_valid && s_axil_rready) r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr <= {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  end

endmodule
