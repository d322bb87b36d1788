`verilator_config

// H3 hashes are built at their widest and cut to each table's index width
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbr_pkg.sv" -match "*function variable*'h'*"

// Stage numbers and field codes of the package are shared with testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/pbr_pkg.sv"

// A channel's record carries fields that some consumers or builds do not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbr_chan_if.sv"

// Shadow words above 255 feed only tables that a build may leave out
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbr_cfg_if.sv" -match "*'data'*"

// Without the audit stream its ready input has no load
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbr_top.sv" -match "*'m_audit_tready'*"
