// =============================================================================
// pbr_fifo.sv : synchronous FIFO on the flop-array wrapper
// =============================================================================

module pbr_fifo #(
    parameter type         T       = logic,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;

  logic             in_fire;
  logic             out_fire;

  assign in_ready  = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);

  assign in_fire   = in_valid & in_ready;
  assign out_fire  = out_valid & out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (in_fire) tail <= next_ptr(tail);
      if (out_fire) head <= next_ptr(head);
      count <= count + COUNT_W'(in_fire) - COUNT_W'(out_fire);
    end
  end

  // Storage
  pbr_ram_flops #(
      .DEPTH          (DEPTH),
      .WIDTH          ($bits(T)),
      .READ_PORTS     (1),
      .READ_REGISTERED(1'b0),
      .ADDR_W         (PTR_W)
  ) u_storage (
      .clk  (clk),
      .we   (in_fire),
      .waddr(tail),
      .wdata(in_data),
      .re   (out_valid),
      .raddr(head),
      .rdata(out_data)
  );

endmodule
