`verilator_config

// Frame constants of the side link are shared with testbenches and with the
// units that will issue its ops
lint_off -rule UNUSEDPARAM -file "*rtl/pbr_link_pkg.sv"
