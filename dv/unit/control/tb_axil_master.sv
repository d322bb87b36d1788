// =============================================================================
// tb_axil_master.sv : AXI4-Lite master for unit testbenches
// =============================================================================

interface tb_axil_master (
    input logic clk
);

  logic               awvalid;
  logic               awready;
  logic        [15:0] awaddr;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [15:0] araddr;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;

  // Cycle of the last write's address and data handshakes and response
  longint             cycle;
  longint             aw_cycle;
  longint             w_cycle;
  longint             b_cycle;

  // Order of AW and W: 0 together, 1 address first, 2 data first, 3 random
  int unsigned        order_mode;
  int unsigned        max_gap;
  int unsigned        ready_percent;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic idle();
    awvalid <= 1'b0;
    awaddr  <= '0;
    wvalid  <= 1'b0;
    wdata   <= '0;
    wstrb   <= '0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    araddr  <= '0;
    rready  <= 1'b0;
    order_mode    = 0;
    max_gap       = 0;
    ready_percent = 100;
  endtask

  task automatic gap();
    if (max_gap > 0) repeat ($urandom_range(max_gap)) @(posedge clk);
  endtask

  task automatic send_aw(input logic [15:0] addr);
    awvalid <= 1'b1;
    awaddr  <= addr;
    do @(posedge clk); while (!awready);
    aw_cycle = cycle;
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    w_cycle = cycle;
    wvalid <= 1'b0;
  endtask

  // Response wait with a random ready, which must not change the outcome
  task automatic take_b(output logic [1:0] resp);
    forever begin
      bready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (bvalid && bready) break;
    end
    resp    = bresp;
    b_cycle = cycle;
    bready <= 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    int unsigned mode;
    mode = (order_mode == 3) ? $urandom_range(2) : order_mode;
    gap();
    case (mode)
      1: begin
        send_aw(addr);
        gap();
        send_w(data, strb);
      end
      2: begin
        send_w(data, strb);
        gap();
        send_aw(addr);
      end
      default: begin
        fork
          send_aw(addr);
          send_w(data, strb);
        join
      end
    endcase
    take_b(resp);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    gap();
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    forever begin
      rready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (rvalid && rready) break;
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

endinterface
