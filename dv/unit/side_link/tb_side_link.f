-f rtl/pbr_side_link.f
rtl/checkers/pbr_async_fifo_checker.sv
rtl/checkers/pbr_side_link_tx_frame_checker.sv
rtl/checkers/pbr_side_link_rx_frame_checker.sv
rtl/checkers/pbr_side_link_queue_checker.sv
rtl/checkers/pbr_side_link_init_checker.sv
rtl/checkers/pbr_side_link_rx_checker.sv
rtl/checkers/pbr_side_link_tx_checker.sv
dv/unit/side_link/tb_side_link.sv
