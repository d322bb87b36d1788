// =============================================================================
// pbr_symbol_resolver_checker.sv : symbol resolver handshake and insert assertions
// =============================================================================

module pbr_symbol_resolver_checker
  import pbr_pkg::*;
  import pbr_symbol_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep,

    input logic     issue_valid,
    input logic     issue_ready,
    input op_t      issue_data,
    input logic     result_valid,
    input logic     result_ready,
    input sym_res_t result_data,

    input logic        cmd_valid,
    input logic        cmd_ready,
    input sym_cmd_t    cmd_data,
    input sym_status_e status,

    input logic                 clear_valid,
    input logic [SYM_IDX_W-1:0] clear_index,
    input logic                 clear_done,

    input logic       [            1:0] way_we,
    input logic       [  SYM_WAY_W-1:0] way_waddr,
    input sym_entry_t                   way_wdata,
    input logic                         stash_we,
    input logic       [STASH_DEPTH-1:0] stash_occupied
);

  logic                 issue_fire;
  logic                 issue_lookup;
  logic                 cmd_fire;
  logic                 clear_owed;
  logic [SYM_IDX_W-1:0] insert_index;

  assign issue_fire = issue_valid && issue_ready;
  assign issue_lookup = (issue_data.kind == OP_NEW) || (issue_data.kind == OP_CANCEL) ||
                        (issue_data.kind == OP_REPLACE);
  assign cmd_fire = cmd_valid && cmd_ready;

  // An accepted insert owes one clear until it is acknowledged or ends
  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      clear_owed <= 1'b0;
    end else if (cmd_fire) begin
      clear_owed <= cmd_data.cmd == SYM_CMD_INSERT;
    end else if (clear_done || status != SYM_ST_BUSY) begin
      clear_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) insert_index <= cmd_data.sym_idx;
  end

  // ---------------------------------------------------------------------------
  // Lookup handshake
  // ---------------------------------------------------------------------------
  // Taps inside the pipeline take every op
  property p_issue_taken;
    @(posedge clk) disable iff (!rst_n) issue_valid |-> issue_ready;
  endproperty
  a_issue_taken :
  assert property (p_issue_taken);

  property p_result_taken;
    @(posedge clk) disable iff (!rst_n) result_valid |-> result_ready;
  endproperty
  a_result_taken :
  assert property (p_result_taken);

  // One result two cycles after each op, in order
  property p_result_follows_issue;
    @(posedge clk) disable iff (!rst_n) issue_fire |-> ##2 result_valid;
  endproperty
  a_result_follows_issue :
  assert property (p_result_follows_issue);

  property p_result_has_issue;
    @(posedge clk) disable iff (!rst_n) result_valid |-> $past(
        issue_fire, 2
    );
  endproperty
  a_result_has_issue :
  assert property (p_result_has_issue);

  property p_result_seq;
    @(posedge clk) disable iff (!rst_n) result_valid |-> result_data.seq == $past(
        issue_data.seq, 2
    );
  endproperty
  a_result_seq :
  assert property (p_result_seq);

  // The ways and the stash are cleared before the first lookup reads them
  property p_no_lookup_in_sweep;
    @(posedge clk) disable iff (!rst_n) issue_fire && issue_lookup |-> !sweep;
  endproperty
  a_no_lookup_in_sweep :
  assert property (p_no_lookup_in_sweep);

  // Only orders with a symbol can hit
  property p_no_hit_without_lookup;
    @(posedge clk) disable iff (!rst_n) issue_fire && !issue_lookup |-> ##2 !result_data.hit;
  endproperty
  a_no_hit_without_lookup :
  assert property (p_no_hit_without_lookup);

  // ---------------------------------------------------------------------------
  // Command handshake
  // ---------------------------------------------------------------------------
  property p_cmd_held;
    @(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(
        cmd_data
    );
  endproperty
  a_cmd_held :
  assert property (p_cmd_held);

  property p_busy_after_accept;
    @(posedge clk) disable iff (!rst_n)
      cmd_fire && (cmd_data.cmd != 2'd3) |=> status == SYM_ST_BUSY;
  endproperty
  a_busy_after_accept :
  assert property (p_busy_after_accept);

  property p_no_accept_while_busy;
    @(posedge clk) disable iff (!rst_n) status == SYM_ST_BUSY |-> !cmd_ready;
  endproperty
  a_no_accept_while_busy :
  assert property (p_no_accept_while_busy);

  property p_final_status_held;
    @(posedge clk) disable iff (!rst_n) status != SYM_ST_BUSY && !cmd_fire |=> $stable(
        status
    );
  endproperty
  a_final_status_held :
  assert property (p_final_status_held);

  // ---------------------------------------------------------------------------
  // Insert invariants
  // ---------------------------------------------------------------------------
  // Moves are written one slot per cycle
  property p_one_way_write;
    @(posedge clk) disable iff (!rst_n) !sweep |-> !(way_we[0] && way_we[1]);
  endproperty
  a_one_way_write :
  assert property (p_one_way_write);

  // Every key is written to the slot its hash names
  property p_way0_slot;
    @(posedge clk) disable iff (!rst_n) way_we[0] && way_wdata.valid |-> way_waddr == hash_symbol(
        1'b0, way_wdata.key
    );
  endproperty
  a_way0_slot :
  assert property (p_way0_slot);

  property p_way1_slot;
    @(posedge clk) disable iff (!rst_n) way_we[1] && way_wdata.valid |-> way_waddr == hash_symbol(
        1'b1, way_wdata.key
    );
  endproperty
  a_way1_slot :
  assert property (p_way1_slot);

  // Tables change only under a command
  property p_quiet_when_idle;
    @(posedge clk) disable iff (!rst_n)
      !sweep && status != SYM_ST_BUSY |-> way_we == 2'b00 && !stash_we;
  endproperty
  a_quiet_when_idle :
  assert property (p_quiet_when_idle);

  // A stash entry moving into a way is cleared a cycle after the way write
  property p_stash_apart_from_way;
    @(posedge clk) disable iff (!rst_n) !sweep && way_we != 2'b00 |-> !stash_we;
  endproperty
  a_stash_apart_from_way :
  assert property (p_stash_apart_from_way);

  // ---------------------------------------------------------------------------
  // Index clear
  // ---------------------------------------------------------------------------
  // At most one clear per insert, for its own index
  property p_clear_for_insert;
    @(posedge clk) disable iff (!rst_n) clear_valid |-> clear_owed && clear_index == insert_index;
  endproperty
  a_clear_for_insert :
  assert property (p_clear_for_insert);

  property p_clear_held;
    @(posedge clk) disable iff (!rst_n || sweep)
      clear_valid && !clear_done |=> clear_valid && $stable(
        clear_index
    );
  endproperty
  a_clear_held :
  assert property (p_clear_held);

  property p_clear_done_requested;
    @(posedge clk) disable iff (!rst_n) clear_done |-> clear_valid;
  endproperty
  a_clear_done_requested :
  assert property (p_clear_done_requested);

  // Nothing is written for an insert before its clear is acknowledged
  property p_no_write_before_clear;
    @(posedge clk) disable iff (!rst_n) !sweep && clear_owed |-> way_we == 2'b00 && !stash_we;
  endproperty
  a_no_write_before_clear :
  assert property (p_no_write_before_clear);

  // A full table always has a full stash
  property p_full_means_stash_full;
    @(posedge clk) disable iff (!rst_n) status == SYM_ST_FULL |-> &stash_occupied;
  endproperty
  a_full_means_stash_full :
  assert property (p_full_means_stash_full);

endmodule

bind pbr_symbol_resolver pbr_symbol_resolver_checker u_pbr_symbol_resolver_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .sweep         (sweep),
    .issue_valid   (issue.valid),
    .issue_ready   (issue.ready),
    .issue_data    (issue.data),
    .result_valid  (result.valid),
    .result_ready  (result.ready),
    .result_data   (result.data),
    .cmd_valid     (cmd.valid),
    .cmd_ready     (cmd.ready),
    .cmd_data      (cmd.data),
    .status        (status),
    .clear_valid   (clear_valid),
    .clear_index   (clear_index),
    .clear_done    (clear_done),
    .way_we        (way_we),
    .way_waddr     (way_waddr),
    .way_wdata     (way_wdata),
    .stash_we      (stash_we),
    .stash_occupied(stash_occupied)
);
