// =============================================================================
// pbr_lifecycle_checker.sv : order write-back request assertions
// =============================================================================

module pbr_lifecycle_checker
  import pbr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input op_kind_e    kind,
    input logic        good,
    input logic        write,
    input check_map_t  fail,
    input logic        replace_pending,
    input stp_change_t stp,

    // Walker ops
    input logic                      generated,
    input logic                      insert,
    input logic                      remove,
    input cg_cost_t                  cost,
    input pbr_book_pkg::book_entry_t entry,
    input pbr_book_pkg::book_entry_t base
);

  // Only the sequence number and the outcome of a record may be set
  function automatic logic cost_idle(input cg_cost_t record);
    return !record.check && !record.need_pair && record.cost == '0 && record.dq == '0 &&
        !record.release_valid && record.release_notional == '0 && record.release_buy == '0 &&
        record.release_sell == '0 && record.position_delta == '0 && !record.stp.add &&
        !record.stp.remove_current && !record.stp.remove_pending;
  endfunction

  function automatic pbr_book_pkg::book_entry_t cancelled(input pbr_book_pkg::book_entry_t record);
    pbr_book_pkg::book_entry_t result;
    result = record;
    result.cancel_pending = 1'b1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Probes and generated cancels
  // ---------------------------------------------------------------------------
  a_probe_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && kind == OP_PROBE |-> !write && !insert && !remove && fail == '0 && cost_idle(
      cost
  ));

  a_generated_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && generated |-> !insert && !remove && !fail[CHK_MISMATCH] && cost_idle(
      cost
  ));

  a_generated_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && generated && write |-> entry == cancelled(
      base
  ));

  // A cancel asks for its write-back only when it would be approved by the book
  a_cancel_write_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && write && kind == OP_CANCEL |->
      good && !fail[CHK_UNKNOWN_ID] && !fail[CHK_MISMATCH]);

  // ---------------------------------------------------------------------------
  // Self-trade level change
  // ---------------------------------------------------------------------------
  if (STP_EN) begin : g_stp

    a_remove_by_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && (stp.remove_current || stp.remove_pending) |-> kind == OP_REPORT);

    a_remove_pending_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && stp.remove_pending |-> replace_pending);

    a_add_no_remove :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && stp.add |-> !stp.remove_current && !stp.remove_pending);

    a_current_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && stp.remove_current |-> 32'(stp.current_level) < STP_LEVELS);

    a_pending_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && stp.remove_pending |-> 32'(stp.pending_level) < STP_LEVELS);

  end else begin : g_no_stp

    a_no_change :
    assert property (@(posedge clk) disable iff (!rst_n) stp == '0);

  end

endmodule

bind pbr_lifecycle pbr_lifecycle_checker u_pbr_lifecycle_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (stage6_valid),
    .kind           (stage6_op.kind),
    .good           (stage6_good),
    .write          (write6),
    .fail           (stage6_fail),
    .replace_pending(stage6_status.replace_pending),
    .stp            (stp6),
    .generated      (stage6_op.kind == OP_CANCEL && stage6_op.generated),
    .insert         (insert6),
    .remove         (remove6),
    .cost           (cost_levels6),
    .entry          (entry6),
    .base           (base6)
);
