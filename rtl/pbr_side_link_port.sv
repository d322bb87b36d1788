// =============================================================================
// pbr_side_link_port.sv : flit FIFOs and PHY registers of the side link
// =============================================================================

module pbr_side_link_port
  import pbr_link_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Core clock side
    input  logic              tx_flit_valid,
    output logic              tx_flit_ready,
    input  logic [FLIT_W-1:0] tx_flit,
    output logic              rx_flit_valid,
    output logic [FLIT_W-1:0] rx_flit,
    output logic              phy_up,
    output logic              link_up,
    output logic              link_reset_seen,

    // Link clock side
    input  logic              link_clk,
    input  logic              link_rst_n,
    input  logic              phy_link_up,
    output logic              phy_tx_valid,
    input  logic              phy_tx_ready,
    output logic [FLIT_W-1:0] phy_tx_flit,
    input  logic              phy_rx_valid,
    input  logic [FLIT_W-1:0] phy_rx_flit
);

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------
  logic              tx_running;
  logic              tx_out_valid;
  logic              tx_out_ready;
  logic [FLIT_W-1:0] tx_out_flit;

  pbr_async_fifo #(
      .T    (logic [FLIT_W-1:0]),
      .DEPTH(FLIT_FIFO_DEPTH)
  ) u_tx_fifo (
      .wr_clk       (clk),
      .wr_rst_n     (rst_n),
      .in_valid     (tx_flit_valid),
      .in_ready     (tx_flit_ready),
      .in_data      (tx_flit),
      .wr_running   (tx_running),
      .wr_peer_reset(link_reset_seen),
      .rd_clk       (link_clk),
      .rd_rst_n     (link_rst_n),
      .out_valid    (tx_out_valid),
      .out_ready    (tx_out_ready),
      .out_data     (tx_out_flit),
      // The link side has no state to flush
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_running   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // PHY-facing register, silent in reset
  logic phy_tx_offer;

  pbr_eb2 #(
      .T(logic [FLIT_W-1:0])
  ) u_tx_register (
      .clk      (link_clk),
      .rst_n    (link_rst_n),
      .in_valid (tx_out_valid),
      .in_ready (tx_out_ready),
      .in_data  (tx_out_flit),
      .out_valid(phy_tx_offer),
      .out_ready(phy_tx_ready && link_rst_n),
      .out_data (phy_tx_flit)
  );

  assign phy_tx_valid = phy_tx_offer && link_rst_n;

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------
  // The PHY cannot be stalled. The core clock is never slower than the link
  // clock and the link layer takes a flit every cycle, so the FIFO fills only
  // while its read side is in reset, and a flit that finds it full is lost.
  logic              rx_in_valid;
  logic [FLIT_W-1:0] rx_in_flit;
  logic              rx_running;

  always_ff @(posedge link_clk) begin
    if (!link_rst_n) begin
      rx_in_valid <= 1'b0;
    end else begin
      rx_in_valid <= phy_rx_valid && phy_link_up;
    end
  end

  always_ff @(posedge link_clk) begin
    if (phy_rx_valid) begin
      rx_in_flit <= phy_rx_flit;
    end
  end

  pbr_async_fifo #(
      .T    (logic [FLIT_W-1:0]),
      .DEPTH(FLIT_FIFO_DEPTH)
  ) u_rx_fifo (
      .wr_clk       (link_clk),
      .wr_rst_n     (link_rst_n),
      .in_valid     (rx_in_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data      (rx_in_flit),
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_running   (),
      .wr_peer_reset(),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .out_valid    (rx_flit_valid),
      .out_ready    (1'b1),
      .out_data     (rx_flit),
      .rd_running   (rx_running)
  );

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  // A link-domain reset stops both FIFOs on the core side until their reset
  // handshakes end, which the link layer sees as a link-down and a link-up.
  // The transmit FIFO's core side shows the link side in its handshake
  // (link_reset_seen) for at least one cycle out of core reset, before the
  // link can come up again.
  pbr_sync #(
      .WIDTH(1)
  ) u_phy_up_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(phy_link_up),
      .sync_out(phy_up)
  );

  assign link_up = phy_up && tx_running && rx_running;

endmodule
