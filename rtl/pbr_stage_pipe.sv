// =============================================================================
// pbr_stage_pipe.sv : op record and valid carried through stages
// =============================================================================

module pbr_stage_pipe #(
    parameter type         T     = logic,
    parameter int unsigned FIRST = 4,
    parameter int unsigned LAST  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input T     in_data,

    // Stage FIRST is the input itself
    output logic valid[FIRST:LAST],
    output T     data [FIRST:LAST]
);

  logic valid_q[FIRST+1:LAST];
  T     data_q [FIRST+1:LAST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = FIRST + 1; s <= LAST; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[FIRST+1] <= in_valid;
      for (int s = FIRST + 2; s <= LAST; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    data_q[FIRST+1] <= in_data;
    for (int s = FIRST + 2; s <= LAST; s++) data_q[s] <= data_q[s-1];
  end

  always_comb begin
    valid[FIRST] = in_valid;
    data[FIRST]  = in_data;
    for (int s = FIRST + 1; s <= LAST; s++) begin
      valid[s] = valid_q[s];
      data[s]  = data_q[s];
    end
  end

endmodule
