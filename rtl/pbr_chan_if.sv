// =============================================================================
// pbr_chan_if.sv : ready/valid channel between units
// =============================================================================

interface pbr_chan_if #(
    parameter type T = logic
);

  logic valid;
  logic ready;
  T     data;

  // Producer
  modport src(output valid, output data, input ready);

  // Consumer that drives ready
  modport dst(input valid, input data, output ready);

  // Consumer that must take every transfer
  modport tap(input valid, input data, input ready);

endinterface
