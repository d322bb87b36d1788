// =============================================================================
// pbr_async_fifo_formal.sv : two-clock FIFO proof harness
// =============================================================================

module pbr_async_fifo_formal (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic in_valid,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic out_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 3;
  localparam int unsigned RUN_W = 3;

  typedef struct packed {
    logic [RUN_W-1:0] run;
    logic [PTR_W-1:0] position;
  } word_t;

  logic  in_ready;
  word_t in_data;
  logic  wr_running;
  logic  out_valid;
  word_t out_data;
  logic  rd_running;

  pbr_async_fifo #(
      .T    (word_t),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .wr_running(wr_running),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .rd_running(rd_running)
  );

  // Both sides start in reset together, held for three edges of each clock,
  // as at power-up. Later resets of either side are free.
  logic [1:0] write_edges = '0;
  logic [1:0] read_edges = '0;
  logic       write_started;
  logic       read_started;

  always_ff @(posedge wr_clk) if (!write_started) write_edges <= write_edges + 1'b1;
  always_ff @(posedge rd_clk) if (!read_started) read_edges <= read_edges + 1'b1;

  assign write_started = write_edges == 2'd3;
  assign read_started  = read_edges == 2'd3;

  always_comb assume (write_started && read_started || !wr_rst_n && !rd_rst_n);

  // Each word names its run of the write side, which starts when the read
  // side has flushed, and its position in the run
  logic [RUN_W-1:0] write_run;

  initial write_run = '0;

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && dut.flushed) write_run <= write_run + 1'b1;
  end

  assign in_data.run      = write_run;
  assign in_data.position = dut.write_bin;

  // Every word read is the one written at its position in the current run,
  // so none is invented, repeated, stale or out of order
  always_ff @(posedge rd_clk) begin
    if (read_started && rd_rst_n && write_started && out_valid) begin
      a_position : assert (out_data.position == dut.read_bin);
      a_current_run : assert (out_data.run == write_run);
    end
  end

  // Reader never runs ahead of the writer
  always_ff @(posedge rd_clk) begin
    if (read_started && rd_rst_n && write_started && rd_running && wr_running) begin
      a_read_behind : assert (PTR_W'(dut.write_bin - dut.read_bin) <= PTR_W'(DEPTH));
    end
  end

endmodule
