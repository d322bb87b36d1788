// =============================================================================
// pbr_async_fifo_checker.sv : two-clock FIFO handshake and pointer assertions
// =============================================================================

module pbr_async_fifo_checker #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 1,
    parameter int unsigned PTR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             wr_running,
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] write_gray,
    input logic [PTR_W-1:0] write_sees_read_gray,
    input logic [      1:0] write_phase,
    input logic [      1:0] write_sees_phase,
    input logic [      1:0] write_sees_echo,

    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             rd_running,
    input logic [PTR_W-1:0] read_bin,
    input logic [PTR_W-1:0] read_gray,
    input logic [PTR_W-1:0] read_sees_write_gray,
    input logic [      1:0] read_phase,
    input logic [      1:0] read_sees_phase,
    input logic [      1:0] read_sees_echo
);

  localparam logic [1:0] PHASE_DONE = 2'b00;

  function automatic logic [PTR_W-1:0] from_gray(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int position = PTR_W - 2; position >= 0; position--) begin
      value[position] = value[position+1] ^ gray[position];
    end
    return value;
  endfunction

  logic [PTR_W-1:0] write_fill;
  logic [PTR_W-1:0] read_fill;

  assign write_fill = write_bin - from_gray(write_sees_read_gray);
  assign read_fill  = from_gray(read_sees_write_gray) - read_bin;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  // No transfer in reset or while a handshake is open
  a_write_idle_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !in_ready);

  a_write_only_running :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) in_ready |-> wr_running);

  // Reset handshakes
  // A phase steps only on its own echo, and is never left once done
  a_write_phase_held :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      write_sees_echo != write_phase || write_phase == PHASE_DONE |=> $stable(
      write_phase
  ));

  a_write_closed_when_ready :
  assert property (@(posedge wr_clk) in_ready |->
      write_phase == PHASE_DONE && write_sees_phase == PHASE_DONE &&
      write_sees_echo == PHASE_DONE);

  // Occupancy bound while running
  a_write_fill_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_running |-> 32'(write_fill) <= DEPTH);

  // Exported pointer follows the binary one
  a_write_gray_match :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_running |-> write_gray == (write_bin ^ (write_bin >> 1)));

  // One bit moves at a time while running
  a_write_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_running && $past(
      wr_running
  ) |-> $countones(
      write_gray ^ $past(write_gray)
  ) <= 1);

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  a_read_idle_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !out_valid);

  a_read_phase_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      read_sees_echo != read_phase || read_phase == PHASE_DONE |=> $stable(
      read_phase
  ));

  a_read_closed_when_valid :
  assert property (@(posedge rd_clk) out_valid |->
      read_phase == PHASE_DONE && read_sees_phase == PHASE_DONE &&
      read_sees_echo == PHASE_DONE);

  a_read_only_running :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) out_valid |-> rd_running);

  a_read_fill_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_running |-> 32'(read_fill) <= DEPTH);

  a_read_gray_match :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_running |-> read_gray == (read_bin ^ (read_bin >> 1)));

  a_read_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_running && $past(
      rd_running
  ) |-> $countones(
      read_gray ^ $past(read_gray)
  ) <= 1);

  // Output held with its data until taken, unless a reset is seen
  a_out_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      out_valid && !out_ready |=> out_valid || !rd_running);

  a_out_data_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      out_valid && !out_ready ##1 out_valid |-> $stable(
      out_data
  ));

endmodule

bind pbr_async_fifo pbr_async_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH($bits(T)),
    .PTR_W(PTR_W)
) u_pbr_async_fifo_checker (
    .wr_clk              (wr_clk),
    .wr_rst_n            (wr_rst_n),
    .in_valid            (in_valid),
    .in_ready            (in_ready),
    .wr_running          (wr_running),
    .write_bin           (write_bin),
    .write_gray          (write_gray),
    .write_sees_read_gray(write_sees_read_gray),
    .write_phase         (write_phase),
    .write_sees_phase    (write_sees_phase),
    .write_sees_echo     (write_sees_echo),
    .rd_clk              (rd_clk),
    .rd_rst_n            (rd_rst_n),
    .out_valid           (out_valid),
    .out_ready           (out_ready),
    .out_data            (out_data),
    .rd_running          (rd_running),
    .read_bin            (read_bin),
    .read_gray           (read_gray),
    .read_sees_write_gray(read_sees_write_gray),
    .read_phase          (read_phase),
    .read_sees_phase     (read_sees_phase),
    .read_sees_echo      (read_sees_echo)
);
