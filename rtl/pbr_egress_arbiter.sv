// =============================================================================
// pbr_egress_arbiter.sv : round-robin arbiter of one session
// =============================================================================

module pbr_egress_arbiter #(
    parameter int unsigned N = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         enable,
    input  logic [N-1:0] request,
    output logic [N-1:0] grant
);

  // Ports above the last winner go first
  logic [N-1:0] above_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_any;

  // Lowest set bit by prefix OR, which keeps the carry chain of an
  // increment off this path
  function automatic logic [N-1:0] lowest(input logic [N-1:0] bits);
    logic [N-1:0] below;
    below = '0;
    for (int i = 1; i < N; i++) begin
      below[i] = below[i-1] | bits[i-1];
    end
    return bits & ~below;
  endfunction

  assign masked      = request & above_q;
  assign pick_masked = lowest(masked);
  assign pick_any    = lowest(request);

  assign grant       = !enable ? '0 : (masked != '0) ? pick_masked : pick_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (grant != '0) begin
      above_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
