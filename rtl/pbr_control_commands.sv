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
    CLR_IDLE,
    CLR_INVALIDATE,
    CLR_ATTR,
    CLR_DONE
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
  sym_cmd_t        sym_active;
  logic     [31:0] sym_active_index;
  logic            sym_start;
  logic            sym_reject;
  logic            sym_wait;
  logic            sym_idle;
  logic            sym_fire;
  logic            sym_done;

  assign sym_idle   = ~sym_wait & symbol_record.ready;
  assign sym_fire   = sym_cmd.valid & sym_cmd.ready;
  assign sym_start  = write.symbol_wait && init_done && sym_idle;
  // Only an insert names an index; delete and set class take the key alone
  assign sym_reject = sym_start && write.data[1:0] == SYM_CMD_INSERT && shadow[2] >= N_SYMBOLS;
  assign sym_done   = sym_wait && sym_status != SYM_ST_BUSY;

  // Command fields are held for the whole command because software may load
  // the shadow for the next one as soon as this one has been handed over.
  always_ff @(posedge clk) begin
    if (sym_start) begin
      sym_active.cmd        <= sym_cmd_e'(write.data[1:0]);
      sym_active.key        <= {shadow[1], shadow[0]};
      sym_active.sym_idx    <= shadow[2][SYM_IDX_W-1:0];
      sym_active.tick_class <= shadow[3][3:0];
      sym_active.lot_class  <= shadow[3][7:4];
      sym_active_index      <= shadow[2];
    end
  end

  assign sym_cmd.valid = write.symbol_send;
  assign sym_cmd.data  = sym_active;

  // The resolver shows busy from the cycle after it takes a command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_wait <= 1'b0;
    end else begin
      if (sym_fire) sym_wait <= 1'b1;
      if (sym_done) sym_wait <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol records
  // ---------------------------------------------------------------------------
  assign symbol_record.valid = sym_done || sym_reject;

  always_comb begin
    symbol_record.data           = '0;
    symbol_record.data.kind      = AUD_SYMBOL;
    symbol_record.data.table_id  = CFG_NONE;
    symbol_record.data.seq_first = next_seq;
    symbol_record.data.now       = tod;
    if (sym_reject) begin
      symbol_record.data.index = shadow[2];
      symbol_record.data.data = {
        168'd0, shadow[3][7:0], 5'd0, SYM_ST_BAD_INDEX, 6'd0, write.data[1:0], shadow[1], shadow[0]
      };
    end else begin
      symbol_record.data.index = sym_active_index;
      symbol_record.data.data = {
        168'd0,
        sym_active.lot_class,
        sym_active.tick_class,
        5'd0,
        sym_status,
        6'd0,
        sym_active.cmd,
        sym_active.key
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
  assign clear_launch = (clear_state inside {CLR_INVALIDATE, CLR_ATTR}) && write.launch_ok &&
                        !write.commit_launch;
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
  logic                 ctl_valid_q;
  ctl_req_t             ctl_req_q;
  ctl_req_t             ctl_req_next;
  logic                 ctl_busy;
  logic                 ctl_ok;
  logic     [3:0][63:0] ctl_result;
  logic                 ctl_launch;
  logic                 control_verdict;

  always_comb begin
    ctl_req_next            = '0;
    ctl_req_next.ctl        = ctl_kind_e'(write.data[2:0]);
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

  assign ctl_launch      = write.control_wait && !ctl_busy;
  assign control_verdict = verdict.valid && verdict.ready && verdict.data.kind == OP_CONTROL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_q <= 1'b0;
      ctl_busy    <= 1'b0;
      ctl_ok      <= 1'b0;
      ctl_result  <= '0;
    end else begin
      if (ctl.valid && ctl.ready) ctl_valid_q <= 1'b0;
      if (control_verdict) begin
        ctl_busy   <= 1'b0;
        ctl_ok     <= verdict.data.ctl_ok;
        ctl_result <= verdict.data.ctl_data;
      end
      if (ctl_launch) begin
        ctl_valid_q <= 1'b1;
        ctl_busy    <= 1'b1;
        ctl_ok      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_launch) ctl_req_q <= ctl_req_next;
  end

  assign ctl.valid               = ctl_valid_q;
  assign ctl.data                = ctl_req_q;

  // ---------------------------------------------------------------------------
  // Status to the write sequencer
  // ---------------------------------------------------------------------------
  assign commands.symbol_start   = sym_start;
  assign commands.symbol_reject  = sym_reject;
  assign commands.symbol_taken   = sym_fire;
  assign commands.symbol_busy    = sym_wait;
  assign commands.clear_commit   = clear_commit;
  assign commands.clear_table    = clear_table;
  assign commands.clear_index    = clear_index_q;
  assign commands.control_busy   = ctl_busy;
  assign commands.control_taken  = ctl.valid && ctl.ready;
  assign commands.control_ok     = ctl_ok;
  assign commands.control_result = ctl_result;

endmodule
