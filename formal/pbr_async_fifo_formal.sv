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
  logic  wr_peer_reset;
  logic  out_valid;
  word_t out_data;
  logic  rd_running;

  pbr_async_fifo #(
      .T    (word_t),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .wr_running   (wr_running),
      .wr_peer_reset(wr_peer_reset),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .rd_running   (rd_running)
  );

  // Every flop of the FIFO starts at any value. Each side is in reset at its
  // own first edge, whatever the other side is doing, and free after that.
  logic write_started = 1'b0;
  logic read_started = 1'b0;

  always_ff @(posedge wr_clk) write_started <= 1'b1;
  always_ff @(posedge rd_clk) read_started <= 1'b1;

  always_comb assume (write_started || !wr_rst_n);
  always_comb assume (read_started || !rd_rst_n);

  // Each word names its run of the write side, which starts in the first
  // running cycle after a stop, and its position in the run
  logic             write_was_running = 1'b0;
  logic [RUN_W-1:0] write_run = '0;
  logic [RUN_W-1:0] current_run;

  assign current_run = write_run + RUN_W'(wr_running && !write_was_running);

  always_ff @(posedge wr_clk) begin
    write_was_running <= wr_running;
    write_run         <= current_run;
  end

  assign in_data.run      = current_run;
  assign in_data.position = dut.write_bin;

  // Every word read is the one written at its position in the current run,
  // so none is invented, repeated, stale or out of order
  always_ff @(posedge rd_clk) begin
    if (read_started && rd_rst_n && write_started && out_valid) begin
      a_position : assert (out_data.position == dut.read_bin);
      a_current_run : assert (out_data.run == current_run);
    end
  end

  // After a read-side reset no word is delivered until the write side has
  // started a new run, so none that came out before the reset comes out
  // again. A parity of the write side's runs is enough, because a second
  // new run needs a read-side edge after the first.
  logic write_run_parity = 1'b0;
  logic read_reset_parity = 1'b0;
  logic read_reset_stale = 1'b0;

  always_ff @(posedge wr_clk) begin
    if (wr_running && !write_was_running) write_run_parity <= !write_run_parity;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      read_reset_stale  <= 1'b1;
      read_reset_parity <= write_run_parity;
    end else if (write_run_parity != read_reset_parity) begin
      read_reset_stale <= 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (read_started && rd_rst_n && write_started && out_valid) begin
      a_nothing_from_before_read_reset : assert (!read_reset_stale);
    end
  end

  // Reader never runs ahead of the writer
  always_ff @(posedge rd_clk) begin
    if (read_started && rd_rst_n && write_started && rd_running && wr_running) begin
      a_read_behind : assert (PTR_W'(dut.write_bin - dut.read_bin) <= PTR_W'(DEPTH));
    end
  end

endmodule
