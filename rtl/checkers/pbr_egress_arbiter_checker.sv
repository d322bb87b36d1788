// =============================================================================
// pbr_egress_arbiter_checker.sv : session arbiter grant assertions
// =============================================================================

module pbr_egress_arbiter_checker #(
    parameter int unsigned N = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic [N-1:0] request,
    input logic [N-1:0] grant
);

  // Grant shape
  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> grant == '0);

endmodule

bind pbr_egress_arbiter pbr_egress_arbiter_checker #(
    .N(N)
) u_pbr_egress_arbiter_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .enable (enable),
    .request(request),
    .grant  (grant)
);
