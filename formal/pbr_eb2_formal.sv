// =============================================================================
// pbr_eb2_formal.sv : elastic buffer proof harness
// =============================================================================

module pbr_eb2_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready,
    input logic       pick
);

  logic       in_ready;
  logic       out_valid;
  logic [7:0] out_data;

  pbr_eb2 #(
      .T(logic [7:0])
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // Occupancy
  logic [2:0] count;
  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else count <= count + 3'(in_valid && in_ready) - 3'(out_valid && out_ready);
  end

  // Watched beat: one arbitrary input beat is followed through the buffer
  logic       watching;
  logic       watched_out;
  logic [2:0] ahead;
  logic [7:0] watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching    <= 1'b0;
      watched_out <= 1'b0;
      ahead       <= '0;
      watched     <= '0;
    end else if (!watching && !watched_out && pick && in_valid && in_ready) begin
      watching <= 1'b1;
      watched  <= in_data;
      ahead    <= count - 3'(out_valid && out_ready);
    end else if (watching && out_valid && out_ready) begin
      if (ahead == 0) begin
        watching    <= 1'b0;
        watched_out <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_capacity : assert (count <= 3'd2);
      a_valid_iff_held : assert (out_valid == (count != 0));
      a_ready_iff_room : assert (in_ready == (count != 3'd2));
      a_watched_in_order : assert (!(watching && ahead == 0 && out_valid) || out_data == watched);
      a_watched_held : assert (!watching || ahead < count);
    end
  end

endmodule
