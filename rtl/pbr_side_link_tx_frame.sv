// =============================================================================
// pbr_side_link_tx_frame.sv : frame to flits with start bit and CRC
// =============================================================================

module pbr_side_link_tx_frame
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic        frame_valid,
    output logic        frame_ready,
    input  link_frame_t frame,

    output logic              flit_valid,
    input  logic              flit_ready,
    output logic [FLIT_W-1:0] flit
);

  logic [    FLIT_W-1:0] head_flit;
  logic [    FLIT_W-1:0] tail_flit;
  logic                  head_valid;
  logic                  tail_valid;
  logic [CRC_DATA_W-1:0] crc_data;
  logic [     CRC_W-1:0] crc;
  logic                  frame_fire;
  logic                  flit_fire;

  assign frame_ready = rst_n && !flush && !head_valid && (!tail_valid || flit_ready);
  assign frame_fire  = frame_valid && frame_ready;
  assign flit_valid  = head_valid || tail_valid;
  assign flit        = head_valid ? head_flit : tail_flit;
  assign flit_fire   = flit_valid && flit_ready;

  // CRC over both flits
  assign crc_data    = {1'b1, frame[FRAME_W-1-:HEAD_W], 1'b0, frame[TAIL_W-1:0]};

  pbr_side_link_crc u_crc (
      .data(crc_data),
      .crc (crc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else if (frame_fire) begin
      head_valid <= 1'b1;
      tail_valid <= 1'b1;
    end else if (flit_fire) begin
      if (head_valid) head_valid <= 1'b0;
      else tail_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_fire) begin
      head_flit <= crc_data[CRC_DATA_W-1-:FLIT_W];
      tail_flit <= {crc_data[CRC_DATA_W-FLIT_W-1:0], crc};
    end
  end

endmodule
