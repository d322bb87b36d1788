// =============================================================================
// pbr_side_link_rx_frame_checker.sv : frame alignment and CRC outcome assertions
// =============================================================================

module pbr_side_link_rx_frame_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic complete,
    input logic frame_valid,
    input logic crc_error,
    input logic flit_dropped
);

  // A completed frame is passed on or flagged, never both
  a_frame_or_error :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      complete && !flush |=> frame_valid != crc_error);

  a_nothing_without_frame :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !complete |=> !frame_valid && !crc_error);

  a_drop_not_frame :
  assert property (@(posedge clk) disable iff (!rst_n) flit_dropped |-> !frame_valid);

endmodule

bind pbr_side_link_rx_frame pbr_side_link_rx_frame_checker u_pbr_side_link_rx_frame_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .complete    (complete),
    .frame_valid (frame_valid),
    .crc_error   (crc_error),
    .flit_dropped(flit_dropped)
);
