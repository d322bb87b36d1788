// =============================================================================
// pbr_side_link_rx_frame.sv : flits to frames with alignment and CRC check
// =============================================================================

module pbr_side_link_rx_frame
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic              flit_valid,
    input logic [FLIT_W-1:0] flit,

    output logic        frame_valid,
    output link_frame_t frame,

    output logic crc_error,
    output logic flit_dropped
);

  logic                  held_valid;
  logic [    HEAD_W-1:0] held;
  logic                  flit_start;
  logic [CRC_DATA_W-1:0] crc_data;
  logic [     CRC_W-1:0] crc;
  logic                  complete;

  assign flit_start = flit[FLIT_START];
  assign complete   = flit_valid && !flit_start && held_valid;
  assign crc_data   = {1'b1, held, flit[FLIT_W-1:CRC_W]};

  pbr_side_link_crc u_crc (
      .data(crc_data),
      .crc (crc)
  );

  // Alignment
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
    end else if (flit_valid) begin
      held_valid <= flit_start;
    end
  end

  always_ff @(posedge clk) begin
    if (flit_valid && flit_start) begin
      held <= flit[HEAD_W-1:0];
    end
  end

  // Check and events
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      frame_valid  <= 1'b0;
      crc_error    <= 1'b0;
      flit_dropped <= 1'b0;
    end else begin
      frame_valid  <= complete && crc == flit[CRC_W-1:0];
      crc_error    <= complete && crc != flit[CRC_W-1:0];
      flit_dropped <= flit_valid && (flit_start ? held_valid : !held_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      frame <= {held, flit[FLIT_W-2:CRC_W]};
    end
  end

endmodule
