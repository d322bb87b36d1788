// =============================================================================
// tb_ram_contract.sv : RAM wrapper proof harness under random traffic
// =============================================================================

module tb_ram_contract;

  localparam int unsigned DEPTH = `PBR_RAM_PROOF_DEPTH;
  localparam int unsigned WIDTH = `PBR_RAM_PROOF_WIDTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORDS32 = (WIDTH + 31) / 32;
  localparam int unsigned CYCLES = 20000;

  logic              clk = 1'b0;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] watch;

  // The harness holds the contract assertions and covers
  pbr_ram_1r1w_formal u_harness (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask),
      .re   (re),
      .raddr(raddr),
      .watch(watch)
  );

  always #5 clk = ~clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] bits;
    for (int i = 0; i < WORDS32; i++) bits[i*32+:32] = $urandom;
    return WIDTH'(bits);
  endfunction

  function automatic logic [ADDR_W-1:0] pick_address();
    return ($urandom_range(2) == 0) ? watch : ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Reads of the watched word once every bit of it has been written
  int unsigned full_reads;
  int unsigned old_word_reads;

  always_ff @(posedge clk) begin
    if (u_harness.read_watched && u_harness.read_known == '1) begin
      full_reads <= full_reads + 1;
      if (u_harness.read_written && u_harness.shadow != u_harness.read_shadow) begin
        old_word_reads <= old_word_reads + 1;
      end
    end
  end

  initial begin
    full_reads     = 0;
    old_word_reads = 0;
    watch          = ADDR_W'($urandom_range(DEPTH - 1));
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;
    wmask          = '1;

    // Random traffic, a third of it on the watched word
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      we    = $urandom_range(1);
      re    = $urandom_range(3) != 0;
      waddr = pick_address();
      raddr = pick_address();
      wdata = random_word();
      wmask = ($urandom_range(3) == 0) ? '1 : random_word();
    end
    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    @(negedge clk);

    if (full_reads < 1000 || old_word_reads < 100) begin
      $error("watched word %0d: %0d full reads, %0d reads of the old word", watch, full_reads,
             old_word_reads);
    end else begin
      $display("TEST PASSED tb_ram_contract: word %0d, %0d full reads, %0d reads of the old word",
               watch, full_reads, old_word_reads);
    end
    $finish;
  end

endmodule
