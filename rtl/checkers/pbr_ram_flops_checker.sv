// =============================================================================
// pbr_ram_flops_checker.sv : flop-array RAM access assertions
// =============================================================================

module pbr_ram_flops_checker #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned READ_PORTS = 2,
    parameter int unsigned ADDR_W     = 6
) (
    input logic                              clk,
    input logic                              we,
    input logic [    ADDR_W-1:0]             waddr,
    input logic [READ_PORTS-1:0]             re,
    input logic [READ_PORTS-1:0][ADDR_W-1:0] raddr
);

  // Addresses stay inside the array
  a_write_in_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    a_read_in_range :
    assert property (@(posedge clk) re[port] |-> 32'(raddr[port]) < DEPTH);
  end

endmodule

bind pbr_ram_flops pbr_ram_flops_checker #(
    .DEPTH     (DEPTH),
    .READ_PORTS(READ_PORTS),
    .ADDR_W    (ADDR_W)
) u_pbr_ram_flops_checker (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
