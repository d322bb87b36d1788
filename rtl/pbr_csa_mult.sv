// =============================================================================
// pbr_csa_mult.sv : unsigned multiplier with a carry-save result
// =============================================================================

module pbr_csa_mult #(
    parameter int unsigned A_W   = 64,
    parameter int unsigned B_W   = 32,
    parameter int unsigned OUT_W = A_W + B_W
) (
    input  logic [  A_W-1:0] a,
    input  logic [  B_W-1:0] b,
    output logic [OUT_W-1:0] sum,
    output logic [OUT_W-1:0] carry
);

  // One shifted copy of a for each bit of b
  logic [B_W-1:0][OUT_W-1:0] rows;

  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      rows[j] = (OUT_W'(a) & {OUT_W{b[j]}}) << j;
    end
  end

  pbr_csa_tree #(
      .COUNT(B_W),
      .WIDTH(OUT_W)
  ) u_tree (
      .operands(rows),
      .sum     (sum),
      .carry   (carry)
  );

endmodule
