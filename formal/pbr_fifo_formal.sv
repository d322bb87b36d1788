// =============================================================================
// pbr_fifo_formal.sv : FIFO proof harness
// =============================================================================

module pbr_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready,
    input logic       pick
);

  localparam int unsigned DEPTH = 3;

  logic       in_ready;
  logic       out_valid;
  logic [7:0] out_data;
  logic [1:0] count;

  pbr_fifo #(
      .T    (logic [7:0]),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // Shadow occupancy
  logic [2:0] held;
  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + 3'(in_valid && in_ready) - 3'(out_valid && out_ready);
  end

  // Watched entry
  logic       watching;
  logic [2:0] ahead;
  logic [7:0] watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      ahead    <= '0;
      watched  <= '0;
    end else if (!watching && pick && in_valid && in_ready) begin
      watching <= 1'b1;
      watched  <= in_data;
      ahead    <= held - 3'(out_valid && out_ready);
    end else if (watching && out_valid && out_ready) begin
      if (ahead == 0) watching <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_count_matches : assert (3'(count) == held);
      a_capacity : assert (held <= 3'(DEPTH));
      a_ready_iff_room : assert (in_ready == (held != 3'(DEPTH)));
      a_valid_iff_held : assert (out_valid == (held != 0));
      a_watched_in_order : assert (!(watching && ahead == 0) || out_data == watched);
      a_watched_held : assert (!watching || ahead < held);
    end
  end

endmodule
