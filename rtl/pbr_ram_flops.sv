// =============================================================================
// pbr_ram_flops.sv : flop-array RAM wrapper with several read ports
// =============================================================================

module pbr_ram_flops #(
    parameter int unsigned DEPTH           = 64,
    parameter int unsigned WIDTH           = 64,
    parameter int unsigned READ_PORTS      = 2,
    parameter bit          READ_REGISTERED = 1'b0,
    parameter int unsigned ADDR_W          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,

    // Read enables load registered ports. On combinational ports they only
    // mark the reads whose address the checker holds in range.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [READ_PORTS-1:0]             re,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [READ_PORTS-1:0][ADDR_W-1:0] raddr,
    output logic [READ_PORTS-1:0][ WIDTH-1:0] rdata
);

  // Arrays past the flop limit belong in register-file macros, which have
  // one read port, so a wider or deeper array here is refused
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_too_large
    $error("a flop-array RAM holds at most 4,096 bits");
  end

  // Contents are not reset
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // A read of the word being written returns the old word
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    if (READ_REGISTERED) begin : g_registered
      always_ff @(posedge clk) begin
        if (re[port]) begin
          rdata[port] <= mem[raddr[port]];
        end
      end
    end else begin : g_combinational
      assign rdata[port] = mem[raddr[port]];
    end
  end

endmodule
