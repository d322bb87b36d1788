// =============================================================================
// pbr_eb2_checker.sv : elastic buffer handshake assertions
// =============================================================================

module pbr_eb2_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic main_valid,
    input logic skid_valid
);

  // Output held until taken
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid;
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  // Skid slot only fills behind a full main slot
  property p_skid_behind_main;
    @(posedge clk) disable iff (!rst_n) skid_valid |-> main_valid;
  endproperty
  a_skid_behind_main :
  assert property (p_skid_behind_main);

  // Ready is the emptiness of the skid slot
  property p_ready_when_skid_empty;
    @(posedge clk) disable iff (!rst_n) in_ready == !skid_valid;
  endproperty
  a_ready_when_skid_empty :
  assert property (p_ready_when_skid_empty);

endmodule

bind pbr_eb2 pbr_eb2_checker u_pbr_eb2_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .main_valid(main_valid),
    .skid_valid(skid_valid)
);
