// =============================================================================
// pbr_top_checker.sv : assertions across units of the gate
// =============================================================================

module pbr_top_checker
  import pbr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [N_ACCOUNTS-1:0] static_account_kill,
    input logic [N_ACCOUNTS-1:0] scope_account_kill
);

  // Both account kill copies take the same commits
  a_account_kill_copies :
  assert property (@(posedge clk) disable iff (!rst_n) static_account_kill == scope_account_kill);

endmodule

bind pbr_top pbr_top_checker u_pbr_top_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .static_account_kill(u_static_check.account_kill),
    .scope_account_kill (u_commit_group.u_hierarchy.account_kill[N_ACCOUNTS-1:0])
);
