// =============================================================================
// pbr_fifo_checker.sv : FIFO occupancy assertions
// =============================================================================

module pbr_fifo_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned WIDTH   = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // Occupancy bound
  property p_count_bound;
    @(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH);
  endproperty
  a_count_bound :
  assert property (p_count_bound);

  // Count follows the handshakes
  property p_count_step;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
        count
    ) + COUNT_W'($past(
        in_valid && in_ready
    )) - COUNT_W'($past(
        out_valid && out_ready
    ));
  endproperty
  a_count_step :
  assert property (p_count_step);

  // Output held until taken
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid;
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  // ---------------------------------------------------------------------------
  // Two entries behave as the elastic buffer
  // ---------------------------------------------------------------------------
  // A two-entry FIFO stands in for pbr_eb2, so the elastic buffer's main and
  // skid slots are modelled here on the same stream. The model is written out
  // because the simulator refuses an instance below a bound one. Output data
  // is compared only while valid, because the two hold different words when
  // empty.
  if (DEPTH == 2) begin : g_as_eb2
    logic             eb2_main_valid;
    logic             eb2_skid_valid;
    logic [WIDTH-1:0] eb2_main_data;
    logic [WIDTH-1:0] eb2_skid_data;
    logic             eb2_in_ready;
    logic             eb2_out_valid;
    logic [WIDTH-1:0] eb2_out_data;
    logic             eb2_push;
    logic             eb2_pop;

    assign eb2_in_ready  = !eb2_skid_valid;
    assign eb2_out_valid = eb2_main_valid;
    assign eb2_out_data  = eb2_main_data;
    assign eb2_push      = in_valid && eb2_in_ready;
    assign eb2_pop       = eb2_main_valid && out_ready;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        eb2_main_valid <= 1'b0;
        eb2_skid_valid <= 1'b0;
      end else if (eb2_pop || !eb2_main_valid) begin
        eb2_main_valid <= eb2_skid_valid || eb2_push;
        eb2_skid_valid <= 1'b0;
      end else if (eb2_push) begin
        eb2_skid_valid <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (eb2_pop || !eb2_main_valid) begin
        eb2_main_data <= eb2_skid_valid ? eb2_skid_data : in_data;
      end
      if (eb2_push && eb2_main_valid && !eb2_pop) begin
        eb2_skid_data <= in_data;
      end
    end

    property p_eb2_ready;
      @(posedge clk) disable iff (!rst_n) in_ready == eb2_in_ready;
    endproperty
    a_eb2_ready :
    assert property (p_eb2_ready);

    property p_eb2_valid;
      @(posedge clk) disable iff (!rst_n) out_valid == eb2_out_valid;
    endproperty
    a_eb2_valid :
    assert property (p_eb2_valid);

    property p_eb2_data;
      @(posedge clk) disable iff (!rst_n) out_valid |-> out_data == eb2_out_data;
    endproperty
    a_eb2_data :
    assert property (p_eb2_data);
  end

endmodule

bind pbr_fifo pbr_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .WIDTH  ($bits(T))
) u_pbr_fifo_checker (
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
