rtl/checkers/pbr_eb2_checker.sv
rtl/checkers/pbr_fifo_checker.sv
rtl/checkers/pbr_symbol_resolver_checker.sv
rtl/checkers/pbr_control_checker.sv
rtl/checkers/pbr_static_check_checker.sv
