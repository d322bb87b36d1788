// =============================================================================
// tb_ram.sv : RAM wrapper read-during-write and random access test
// =============================================================================

module tb_ram;

`ifndef TB_RAM_MACRO_DEPTH
  `define TB_RAM_MACRO_DEPTH 64
`endif
`ifdef TB_RAM_TILED
  localparam int unsigned DEPTH = 300;
  localparam int unsigned WIDTH = 100;
  localparam bit MACROS = 1'b1;
`else
  localparam int unsigned DEPTH = 32;
  localparam int unsigned WIDTH = 24;
  localparam bit MACROS = 1'b0;
`endif
  localparam int unsigned MACRO_DEPTH = `TB_RAM_MACRO_DEPTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OPS = 20000;

  logic              clk = 1'b0;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  pbr_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .MASKED     (1'b1),
      .MACRO_DEPTH(MACRO_DEPTH),
      .MACROS     (MACROS)
  ) dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  always #5 clk = ~clk;

  // Random word
  // Each 32-bit slice is drawn separately, because a replication such as
  // {4{$urandom}} repeats one draw.
  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH + 31) / 32) * 32 - 1:0] word;
    for (int unsigned slice = 0; slice < (WIDTH + 31) / 32; slice++) begin
      word[slice*32+:32] = $urandom;
    end
    return WIDTH'(word);
  endfunction

  logic        [WIDTH-1:0] model        [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  logic                    expect_valid;
  int unsigned             errors;
  int unsigned             checked;
  int unsigned             same_address;
  int unsigned             masked;

  initial begin
    errors       = 0;
    checked      = 0;
    same_address = 0;
    masked       = 0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    wmask        = '1;

    // Fill every word
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we       = 1'b1;
      waddr    = ADDR_W'(a);
      wdata    = random_word();
      model[a] = wdata;
    end
    @(negedge clk);
    we = 1'b0;

    // Random traffic, one read and one write per cycle at most
    expect_valid = 1'b0;
    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expect_valid) begin
        checked++;
        if (rdata !== expect_data) begin
          $error("read %0d: got %h expected %h", op, rdata, expect_data);
          errors++;
        end
      end
      we    = $urandom_range(1);
      re    = $urandom_range(3) != 0;
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      wmask = ($urandom_range(1) == 0) ? '1 : random_word();
      if (re && we && raddr == waddr) same_address++;
      if (we && wmask != '1) masked++;

      // Read-during-write returns the old word
      expect_valid = re;
      expect_data  = model[raddr];
      if (we) model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end
    @(negedge clk);
    if (expect_valid && rdata !== expect_data) begin
      $error("last read: got %h expected %h", rdata, expect_data);
      errors++;
    end

    if (same_address < 100) begin
      $error("only %0d read-during-write cycles were exercised", same_address);
      errors++;
    end
    if (masked < 100) begin
      $error("only %0d masked writes were exercised", masked);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_ram: %0d reads, %0d on the written address, %0d masked writes",
               checked, same_address, masked);
    end
    $finish;
  end

endmodule
