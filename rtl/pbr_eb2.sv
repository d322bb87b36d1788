// =============================================================================
// pbr_eb2.sv : two-slot elastic buffer
// =============================================================================

module pbr_eb2 #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  // Main slot drives the output, the skid slot catches the beat in flight
  // when the consumer stalls. Ready is the registered emptiness of the skid.
  logic main_valid;
  logic skid_valid;
  T     main_data;
  T     skid_data;

  logic in_fire;
  logic out_fire;

  assign in_ready  = ~skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

  assign in_fire   = in_valid & in_ready;
  assign out_fire  = main_valid & out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_fire || !main_valid) begin
        main_valid <= skid_valid | in_fire;
        skid_valid <= 1'b0;
      end else if (in_fire) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // Data slots
  always_ff @(posedge clk) begin
    if (out_fire || !main_valid) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (in_fire && main_valid && !out_fire) begin
      skid_data <= in_data;
    end
  end

endmodule
