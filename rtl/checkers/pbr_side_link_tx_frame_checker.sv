// =============================================================================
// pbr_side_link_tx_frame_checker.sv : frame to flits handshake assertions
// =============================================================================

module pbr_side_link_tx_frame_checker #(
    parameter int unsigned FLIT_W = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              frame_valid,
    input logic              frame_ready,
    input logic              flit_valid,
    input logic              flit_ready,
    input logic [FLIT_W-1:0] flit,
    input logic              head_valid,
    input logic              tail_valid
);

  // Flit held with its data until taken, unless flushed
  a_flit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_valid && !flit_ready && !flush |=> flit_valid && $stable(
      flit
  ));

  // The first flit of a frame leaves before its second
  a_head_then_tail :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> tail_valid);

  a_start_bit :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid |-> flit[FLIT_W-1] == head_valid);

  a_no_frame_in_reset :
  assert property (@(posedge clk) !rst_n |-> !frame_ready);

  a_frame_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready |-> !head_valid);

endmodule

bind pbr_side_link_tx_frame pbr_side_link_tx_frame_checker #(
    .FLIT_W(pbr_link_pkg::FLIT_W)
) u_pbr_side_link_tx_frame_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .frame_valid(frame_valid),
    .frame_ready(frame_ready),
    .flit_valid (flit_valid),
    .flit_ready (flit_ready),
    .flit       (flit),
    .head_valid (head_valid),
    .tail_valid (tail_valid)
);
