// =============================================================================
// pbr_side_link_crc.sv : one-cycle CRC of a side link frame
// =============================================================================

module pbr_side_link_crc
  import pbr_link_pkg::*;
(
    input  logic [CRC_DATA_W-1:0] data,
    output logic [     CRC_W-1:0] crc
);

  for (genvar crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin : g_bit
    assign crc[crc_bit] = ^(data & CRC_MASKS[crc_bit]) ^ CRC_OFFSET[crc_bit];
  end

endmodule
