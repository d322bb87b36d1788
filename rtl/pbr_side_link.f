rtl/pbr_link_pkg.sv
rtl/pbr_async_fifo.sv
rtl/pbr_side_link_crc.sv
rtl/pbr_side_link_tx_frame.sv
rtl/pbr_side_link_rx_frame.sv
rtl/pbr_side_link_queue.sv
rtl/pbr_side_link_port.sv
rtl/pbr_side_link_init.sv
rtl/pbr_side_link_rx.sv
rtl/pbr_side_link_tx.sv
rtl/pbr_side_link.sv
