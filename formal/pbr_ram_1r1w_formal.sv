// =============================================================================
// pbr_ram_1r1w_formal.sv : RAM wrapper contract proof harness
// =============================================================================

`ifndef PBR_RAM_PROOF_DEPTH
`define PBR_RAM_PROOF_DEPTH 150
`endif
`ifndef PBR_RAM_PROOF_WIDTH
`define PBR_RAM_PROOF_WIDTH 100
`endif
`ifndef PBR_RAM_PROOF_MASKED
`define PBR_RAM_PROOF_MASKED 1
`endif
`ifndef PBR_RAM_PROOF_MACROS
`define PBR_RAM_PROOF_MACROS 1
`endif
`ifndef PBR_RAM_PROOF_MACRO_DEPTH
`define PBR_RAM_PROOF_MACRO_DEPTH 64
`endif

module pbr_ram_1r1w_formal #(
    parameter int unsigned DEPTH       = `PBR_RAM_PROOF_DEPTH,
    parameter int unsigned WIDTH       = `PBR_RAM_PROOF_WIDTH,
    parameter bit          MASKED      = 1'(`PBR_RAM_PROOF_MASKED),
    parameter bit          MACROS      = 1'(`PBR_RAM_PROOF_MACROS),
    parameter int unsigned MACRO_DEPTH = `PBR_RAM_PROOF_MACRO_DEPTH,
    parameter int unsigned ADDR_W      = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] wmask,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic [ADDR_W-1:0] watch
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] rdata;

  // An unmasked instance still gets a free mask, which it must ignore
  pbr_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .MASKED     (MASKED),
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

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  logic              started = 1'b0;
  logic [ADDR_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
  end

  always_comb begin
    assume (32'(watch) < DEPTH);
    assume (!started || watch == watch_q);
    assume (!we || 32'(waddr) < DEPTH);
    assume (!re || 32'(raddr) < DEPTH);
  end

  // ---------------------------------------------------------------------------
  // Shadow of the watched word
  // ---------------------------------------------------------------------------
  // Contents are not reset, so a bit is only compared once it has been written.
  logic [WIDTH-1:0] write_bits;
  logic [WIDTH-1:0] shadow = '0;
  logic [WIDTH-1:0] known = '0;

  assign write_bits = (we && waddr == watch) ? (MASKED ? wmask : '1) : '0;

  always_ff @(posedge clk) begin
    shadow <= (shadow & ~write_bits) | (wdata & write_bits);
    known  <= known | write_bits;
  end

  // Expected read data, taken before the cycle's write
  logic             read_watched = 1'b0;
  logic             read_written;
  logic [WIDTH-1:0] read_shadow;
  logic [WIDTH-1:0] read_known;

  always_ff @(posedge clk) begin
    read_watched <= re && raddr == watch;
    read_written <= we && waddr == watch;
    read_shadow  <= shadow;
    read_known   <= known;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (started) begin
      a_read_data : assert (!read_watched || ((rdata ^ read_shadow) & read_known) == '0);
    end
  end
`else
  a_read_data :
  assert property (@(posedge clk) read_watched |-> ((rdata ^ read_shadow) & read_known) == '0);
`endif

  // ---------------------------------------------------------------------------
  // Stored word matches the shadow, for induction
  // ---------------------------------------------------------------------------
  // Words lie in rows of MACRO_DEPTH words and columns of 64 bits, as the
  // architecture gives the tiling. Written only for the proof, because the
  // names reach into the wrapper.
`ifdef FORMAL
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned TILE_ADDR_W = $clog2(MACRO_DEPTH);

  if (MACROS && DEPTH * WIDTH > 4096) begin : g_macro_words
    logic [COLUMNS*TILE_WIDTH-1:0] shadow_pad;
    logic [COLUMNS*TILE_WIDTH-1:0] known_pad;
    logic [       TILE_ADDR_W-1:0] tile_word;

    assign shadow_pad = (COLUMNS * TILE_WIDTH)'(shadow);
    assign known_pad  = (COLUMNS * TILE_WIDTH)'(known);
    assign tile_word  = TILE_ADDR_W'(32'(watch) % MACRO_DEPTH);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] stored;

        if (MACRO_DEPTH == 128) begin : g_128
          assign stored = dut.g_macros.g_row[r].g_column[c].g_128.u_macro.mem[tile_word];
        end else begin : g_64
          assign stored = dut.g_macros.g_row[r].g_column[c].g_64.u_macro.mem[tile_word];
        end

        always_ff @(posedge clk) begin
          if (started) begin
            h_stored :
            assert (32'(watch) / MACRO_DEPTH != r ||
                    ((stored ^ shadow_pad[c*TILE_WIDTH+:TILE_WIDTH])
                     & known_pad[c*TILE_WIDTH+:TILE_WIDTH]) == '0);
          end
        end
      end
    end
  end else begin : g_flop_words
    always_ff @(posedge clk) begin
      if (started) begin
        h_stored : assert (((dut.g_flops.mem[watch] ^ shadow) & known) == '0);
      end
    end
  end
`endif

  // Last word read back whole, and read in the cycle of a write that changes it
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (started) begin
      c_read_back : cover (read_watched && read_known == '1 && 32'(watch) == DEPTH - 1);
      c_old_word :
      cover (read_watched && read_known == '1 && read_written && shadow != read_shadow);
    end
  end
`else
  c_read_back :
  cover property (@(posedge clk) read_watched && read_known == '1 && 32'(watch) == DEPTH - 1);
  c_old_word :
  cover property (@(posedge clk) read_watched && read_known == '1 && read_written && shadow != read_shadow);
`endif

endmodule
