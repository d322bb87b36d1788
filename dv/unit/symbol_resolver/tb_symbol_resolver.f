dv/unit/symbol_resolver/sym_tb_pkg.sv
dv/unit/symbol_resolver/tb_symbol_resolver.sv
