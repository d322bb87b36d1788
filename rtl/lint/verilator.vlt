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

// A bound checker takes whole records and handshakes of the unit it watches
// and reads only the fields and signals that its properties need
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/*"

// Shadow owner vectors hold one bit per order slot or index way, so their
// clear values replicate past the default limit at the larger builds
lint_off -rule WIDTHCONCAT -file "*rtl/checkers/pbr_book_free_list_checker.sv"
lint_off -rule WIDTHCONCAT -file "*rtl/checkers/pbr_order_book_checker.sv"

// Without the pair table the exposure side of its stage bus is neither
// driven nor read
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbr_pair_if.sv"
