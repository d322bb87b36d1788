// =============================================================================
// pbr_tb_if.sv : testbench stream, register and system interfaces
// =============================================================================

// 64-bit AXI4-Stream with keep, last and id
interface pbr_tb_axis_if (
    input logic clk
);
  logic        valid;
  logic        ready;
  logic [63:0] data;
  logic [ 7:0] keep;
  logic        last;
  logic [ 3:0] id;
endinterface

// One record per beat, up to 512 bits
interface pbr_tb_record_if (
    input logic clk
);
  logic         valid;
  logic         ready;
  logic [511:0] data;
endinterface

// AXI4-Lite master side
interface pbr_tb_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

// Reset, cycle count, time of day and kill pin
interface pbr_tb_sys_if (
    input logic clk
);
  logic          rst_n;
  longint        cycle;
  logic   [63:0] tod;
  logic   [63:0] tod_jump;
  logic          tod_jump_valid;
  logic          kill;
  logic          init_done;
endinterface
