-f rtl/pbr_side_link.f
rtl/checkers/pbr_side_link_tx_frame_checker.sv
rtl/checkers/pbr_side_link_rx_frame_checker.sv
dv/unit/side_link/tb_frame.sv
