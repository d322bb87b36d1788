-f rtl/pbr_side_link.f
rtl/checkers/pbr_async_fifo_checker.sv
dv/unit/side_link/tb_async_fifo.sv
