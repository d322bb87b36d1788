// =============================================================================
// pbr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module pbr_ram_1r1w #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter bit          MASKED      = 1'b0,
    parameter int unsigned MACRO_DEPTH = 64,
`ifdef PBR_RAM_MACROS
    parameter bit          MACROS      = 1'b1
`else
    parameter bit          MACROS      = 1'b0
`endif
) (
    input logic clk,

    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] wmask = '1,

    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Registered read, and a read in the cycle of a write to the same address
  // returns the old word. Contents are not reset; the init sweep clears them.
  // With MASKED set a write changes only the bits set in wmask. Other
  // instances write whole words, which keeps the flop array a plain memory
  // for the proofs that read it.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  localparam bit USE_MACROS = MACROS && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        if (MASKED) begin
          for (int i = 0; i < WIDTH; i++) begin
            if (wmask[i]) mem[waddr][i] <= wdata[i];
          end
        end else begin
          mem[waddr] <= wdata;
        end
      end
    end

  end else begin : g_macros

    // Register-file macros of MACRO_DEPTH words by 64 bits, tiled in depth
    // and width
    if (MACRO_DEPTH != 64 && MACRO_DEPTH != 128) begin : g_bad_macro
      $error("pbr_ram_1r1w: MACRO_DEPTH must be 64 or 128");
    end

    localparam int unsigned TILE_DEPTH = MACRO_DEPTH;
    localparam int unsigned TILE_WIDTH = 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_WIDTH = COLUMNS * TILE_WIDTH;

    logic [PAD_WIDTH-1:0]                wdata_pad;
    logic [PAD_WIDTH-1:0]                wmask_pad;
    logic [     ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [    ROW_W-1:0]                read_row;
    logic [    ROW_W-1:0]                write_row;
    logic [PAD_WIDTH-1:0]                rdata_pad;

    assign wdata_pad = PAD_WIDTH'(wdata);
    assign wmask_pad = PAD_WIDTH'(MASKED ? wmask : '1);

    if (ROWS > 1) begin : g_rows
      assign read_row  = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // In tables of up to GATED_WORDS words, each row takes its addresses
    // through its own enable gate, so no address net drives more than one
    // row of macros. Synthesis leaves a gate that drives a few dozen macro
    // address pins without buffers. That missed the clock by up to 660 ps on
    // the account tables, and by 244 ps on the slot owners on 64-word macros.
    // Larger tables skip the gates, which would cost about 40,000 cells over
    // the design.
    localparam int unsigned GATED_WORDS = 4096;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic                   row_re;
      logic                   row_we;
      logic [TILE_ADDR_W-1:0] row_raddr;
      logic [TILE_ADDR_W-1:0] row_waddr;

      assign row_re = re && read_row == ROW_W'(row);
      assign row_we = we && write_row == ROW_W'(row);

      if (ROWS * TILE_DEPTH <= GATED_WORDS) begin : g_gated
        assign row_raddr = TILE_ADDR_W'(raddr) & {TILE_ADDR_W{row_re}};
        assign row_waddr = TILE_ADDR_W'(waddr) & {TILE_ADDR_W{row_we}};
      end else begin : g_shared
        assign row_raddr = TILE_ADDR_W'(raddr);
        assign row_waddr = TILE_ADDR_W'(waddr);
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (TILE_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (row_raddr),
              .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (row_waddr),
              .wdata_in (wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask_pad[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (row_raddr),
              .rdata_out(row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (row_waddr),
              .wdata_in (wdata_pad[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask_pad[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // The read row is registered as two one-hot halves, so each row's select
    // is one AND gate behind the registers. With a binary row number its
    // decoder came ahead of the read-data multiplexer, and the pair ways
    // missed the clock on 128 rows of 64-word macros.
    if (ROWS > 1) begin : g_row_select
      localparam int unsigned LOW_W = ROW_W - ROW_W / 2;
      localparam int unsigned LOW_ROWS = 1 << LOW_W;
      localparam int unsigned HIGH_ROWS = 1 << (ROW_W / 2);

      logic [HIGH_ROWS-1:0] read_high;
      logic [ LOW_ROWS-1:0] read_low;
      logic [HIGH_ROWS-1:0] read_high_q;
      logic [ LOW_ROWS-1:0] read_low_q;
      logic [     ROWS-1:0] row_hit;

      assign read_high = HIGH_ROWS'(1) << (read_row >> LOW_W);
      assign read_low  = LOW_ROWS'(1) << read_row[LOW_W-1:0];

      always_ff @(posedge clk) begin
        if (re) begin
          read_high_q <= read_high;
          read_low_q  <= read_low;
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_hit
        assign row_hit[row] = read_high_q[row/LOW_ROWS] & read_low_q[row%LOW_ROWS];
      end

      always_comb begin
        rdata_pad = '0;
        for (int row = 0; row < ROWS; row++) begin
          rdata_pad |= row_rdata[row] & {PAD_WIDTH{row_hit[row]}};
        end
      end

    end else begin : g_single_row
      assign rdata_pad = row_rdata[0];
    end
    assign rdata = rdata_pad[WIDTH-1:0];

  end

endmodule
