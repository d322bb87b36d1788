// =============================================================================
// pbr_side_link_queue.sv : frame queue that empties at a new epoch
// =============================================================================

module pbr_side_link_queue #(
    parameter type         T       = logic,
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic             in_fire;
  logic             out_fire;

  // Nothing moves in reset or in the cycle that empties the queue
  assign in_ready  = rst_n && !clear && count != COUNT_W'(DEPTH);
  assign out_valid = rst_n && !clear && count != '0;
  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (in_fire) tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + 1'b1;
      if (out_fire) head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + 1'b1;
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
