// =============================================================================
// pbr_ram_1r1w_checker.sv : RAM wrapper access assertions
// =============================================================================

module pbr_ram_1r1w_checker #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic              re,
    input logic [ADDR_W-1:0] raddr
);

  // Addresses stay inside the array
  a_write_in_range : assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);
  a_read_in_range : assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);

endmodule

bind pbr_ram_1r1w pbr_ram_1r1w_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_pbr_ram_1r1w_checker (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
