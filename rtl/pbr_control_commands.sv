// =============================================================================
// pbr_control_commands.sv : symbol commands, index clear and control ops
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_control_commands
  import pbr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [TIME_W-1:0]      tod,
    input  logic [SEQ_W-1:0]       next_seq,
    input  logic                   init_done,

    // Register writes and the status seen by the write sequencer
    pbr_control_write_if.unit      write,
    pbr_control_command_if.commands commands,

    // Symbol commands and the index clear of an insert
    pbr_chan_if.src                sym_cmd,
    input  sym_status_e            sym_status,
    input  logic                   clear_valid,
    input  logic [SYM_IDX_W-1:0]   clear_index,
    output logic                   clear_done,

    // Symbol records to the audit slots
    pbr_chan_if.src                symbol_record,

    // Control ops through the sequencer and their results
    pbr_chan_if.src                ctl,
    pbr_chan_if.tap                verdict
);
// verilog_format: on

  typedef logic [AXIL_DATA_W-1:0] word_t;

  typedef enum logic [1:0] {
    CLEAR_IDLE,
    CLEAR_SYMBOL,
    CLEAR_ATTRIBUTE,
    CLEAR_DONE
  } clear_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [POS_W-1:0] saturate_position(input logic signed [63:0] value);
    logic signed [63:0] max_value;
    logic signed [63:0] min_value;
    max_value = (64'sd1 <<< (POS_W - 1)) - 64'sd1;
    min_value = -(64'sd1 <<< (POS_W - 1));
    if (value > max_value) return max_value[POS_W-1:0];
    if (value < min_value) return min_value[POS_W-1:0];
    return value[POS_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow words
  // ---------------------------------------------------------------------------
  localparam int unsigned SHADOW_USED = 6;

  word_t shadow[SHADOW_USED];

  always_comb begin
    for (int k = 0; k < SHADOW_USED; k++) begin
      shadow[k] = write.shadow[32*k+:32];
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol commands
  // ---------------------------------------------------------------------------
  sym_cmd_t        symbol_active;
  logic     [31:0] symbol_index;
  logic            symbol_start;
  logic            symbol_reject;
  logic            symbol_busy;
  logic            symbol_idle;
  logic            symbol_fire;
  logic            symbol_done;

  assign symbol_idle = ~symbol_busy & symbol_record.ready;
  assign symbol_fire = sym_cmd.valid & sym_cmd.ready;
  assign symbol_start = write.symbol_wait && init_done && symbol_idle;
  // Only an insert names an index; delete and set class take the key alone
  assign symbol_reject = symbol_start && write.command[1:0] == SYM_CMD_INSERT && shadow[2] >= N_SYMBOLS;
  assign symbol_done = symbol_busy && sym_status != SYM_ST_BUSY;

  // Command fields are held for the whole command because software may load
  // the shadow for the next one as soon as this one has been handed over.
  always_ff @(posedge clk) begin
    if (symbol_start) begin
      symbol_active.cmd        <= sym_cmd_e'(write.command[1:0]);
      symbol_active.key        <= {shadow[1], shadow[0]};
      symbol_active.sym_idx    <= shadow[2][SYM_IDX_W-1:0];
      symbol_active.tick_class <= shadow[3][3:0];
      symbol_active.lot_class  <= shadow[3][7:4];
      symbol_index             <= shadow[2];
    end
  end

  assign sym_cmd.valid = write.symbol_send;
  assign sym_cmd.data  = symbol_active;

  // The resolver shows busy from the cycle after it takes a command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_busy <= 1'b0;
    end else begin
      if (symbol_fire) symbol_busy <= 1'b1;
      if (symbol_done) symbol_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol records
  // ---------------------------------------------------------------------------
  assign symbol_record.valid = symbol_done || symbol_reject;

  always_comb begin
    symbol_record.data           = '0;
    symbol_record.data.kind      = AUD_SYMBOL;
    symbol_record.data.table_id  = CFG_NONE;
    symbol_record.data.seq_first = next_seq;
    symbol_record.data.now       = tod;
    if (symbol_reject) begin
      symbol_record.data.index = shadow[2];
      symbol_record.data.data = {
        168'd0,
        shadow[3][7:0],
        5'd0,
        SYM_ST_BAD_INDEX,
        6'd0,
        write.command[1:0],
        shadow[1],
        shadow[0]
      };
    end else begin
      symbol_record.data.index = symbol_index;
      symbol_record.data.data = {
        168'd0,
        symbol_active.lot_class,
        symbol_active.tick_class,
        5'd0,
        sym_status,
        6'd0,
        symbol_active.cmd,
        symbol_active.key
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Index clear of an insert
  // ---------------------------------------------------------------------------
  // The resolver asks for the clear once the index and key checks of an
  // insert have passed and makes no table write before the acknowledge, which
  // is given in the cycle of the attribute commit.
  clear_state_e                 clear_state;
  logic                         clear_launch;
  logic                         clear_commit;
  cfg_table_e                   clear_table;
  logic         [SYM_IDX_W-1:0] clear_index_q;
  logic                         clear_owed;

  // SYM_CMD is answered before the clear, so a COMMIT of SYMBOL_ATTR waits
  // until the clear is done or the insert has failed. Otherwise attributes
  // set for the new symbol right after the response could be wiped.
  assign commands.commit_held = clear_owed && write.table_id == CFG_SYMBOL_ATTR;
  assign clear_launch = (clear_state inside {CLEAR_SYMBOL, CLEAR_ATTRIBUTE}) && write.launch_ok &&
                        !write.commit_launch;
  assign clear_done = clear_state == CLEAR_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_state  <= CLEAR_IDLE;
      clear_commit <= 1'b0;
      clear_table  <= CFG_SYMBOL_CLEAR;
      clear_owed   <= 1'b0;
    end else begin
      clear_commit <= clear_launch;

      case (clear_state)
        CLEAR_IDLE: begin
          if (clear_valid) clear_state <= CLEAR_SYMBOL;
        end

        CLEAR_SYMBOL: begin
          if (clear_launch) begin
            clear_table <= CFG_SYMBOL_CLEAR;
            clear_state <= CLEAR_ATTRIBUTE;
          end
        end

        CLEAR_ATTRIBUTE: begin
          if (clear_launch) begin
            clear_table <= CFG_SYMBOL_ATTR;
            clear_state <= CLEAR_DONE;
          end
        end

        default: clear_state <= CLEAR_IDLE;
      endcase

      if (symbol_fire) clear_owed <= symbol_active.cmd == SYM_CMD_INSERT;
      else if (clear_done || symbol_done) clear_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_state == CLEAR_IDLE && clear_valid) clear_index_q <= clear_index;
  end

  // ---------------------------------------------------------------------------
  // Control ops
  // ---------------------------------------------------------------------------
  logic                 control_valid_q;
  ctl_req_t             control_request_q;
  ctl_req_t             control_request_next;
  logic                 control_busy;
  logic                 control_ok;
  logic     [3:0][63:0] control_result;
  logic                 control_launch;
  logic                 control_verdict;

  always_comb begin
    control_request_next = '0;
    control_request_next.ctl = ctl_kind_e'(write.command);
    control_request_next.port = shadow[0][24+:PORT_W];
    control_request_next.account = shadow[0][ACCOUNT_W-1:0];
    if (write.command == CTL_READ_TRADER) control_request_next.trader = shadow[0][TRADER_W-1:0];
    if (write.command == CTL_READ_FIRM) control_request_next.firm = shadow[0][FIRM_W-1:0];
    control_request_next.coid = shadow[1];
    control_request_next.sym_key = {shadow[3], shadow[2]};
    control_request_next.position = saturate_position({shadow[5], shadow[4]});
    control_request_next.hash.sym0 = hash_symbol(1'b0, control_request_next.sym_key);
    control_request_next.hash.sym1 = hash_symbol(1'b1, control_request_next.sym_key);
    control_request_next.hash.book0 =
        hash_book(1'b0, control_request_next.port, control_request_next.coid);
    control_request_next.hash.book1 =
        hash_book(1'b1, control_request_next.port, control_request_next.coid);
    control_request_next.hash.pair0 =
        hash_pair(1'b0, control_request_next.account, control_request_next.sym_key);
    control_request_next.hash.pair1 =
        hash_pair(1'b1, control_request_next.account, control_request_next.sym_key);
  end

  assign control_launch  = write.control_wait && !control_busy;
  assign control_verdict = verdict.valid && verdict.ready && verdict.data.kind == OP_CONTROL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control_valid_q <= 1'b0;
      control_busy    <= 1'b0;
      control_ok      <= 1'b0;
      control_result  <= '0;
    end else begin
      if (ctl.valid && ctl.ready) control_valid_q <= 1'b0;
      if (control_verdict) begin
        control_busy   <= 1'b0;
        control_ok     <= verdict.data.ctl_ok;
        control_result <= verdict.data.ctl_data;
      end
      if (control_launch) begin
        control_valid_q <= 1'b1;
        control_busy    <= 1'b1;
        control_ok      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (control_launch) control_request_q <= control_request_next;
  end

  assign ctl.valid               = control_valid_q;
  assign ctl.data                = control_request_q;

  // ---------------------------------------------------------------------------
  // Status to the write sequencer
  // ---------------------------------------------------------------------------
  assign commands.symbol_start   = symbol_start;
  assign commands.symbol_reject  = symbol_reject;
  assign commands.symbol_taken   = symbol_fire;
  assign commands.symbol_busy    = symbol_busy;
  assign commands.clear_commit   = clear_commit;
  assign commands.clear_table    = clear_table;
  assign commands.clear_index    = clear_index_q;
  assign commands.control_busy   = control_busy;
  assign commands.control_taken  = ctl.valid && ctl.ready;
  assign commands.control_ok     = control_ok;
  assign commands.control_result = control_result;

endmodule
