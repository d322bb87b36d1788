// =============================================================================
// pbr_lifecycle_checker.sv : order write-back request assertions
// =============================================================================

module pbr_lifecycle_checker
  import pbr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input op_kind_e   kind,
    input logic       good,
    input logic       write,
    input check_map_t fail
);

  // A cancel asks for its write-back only when it would be approved by the book
  a_cancel_write_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && write && kind == OP_CANCEL |->
      good && !fail[CHK_UNKNOWN_ID] && !fail[CHK_MISMATCH]);

endmodule

bind pbr_lifecycle pbr_lifecycle_checker u_pbr_lifecycle_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(stage6_valid),
    .kind (stage6_op.kind),
    .good (stage6_good),
    .write(write6),
    .fail (stage6_fail)
);
