// =============================================================================
// lint.vlt : Verilator lint waivers of the testbench
// =============================================================================

`verilator_config

// Several classes share a file, and all of them are compiled into one package
lint_off -rule DECLFILENAME -file "*dv/*"

// Constructors and builders take arguments named after the members they set
lint_off -rule VARHIDDEN -file "*dv/*"

// Records and table entries are decoded field by field, so bits of them go
// unread. Class members set and read through handles, task outputs that a
// caller ignores, and the members Verilator adds to covergroups are reported
// as unused or undriven too.
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
lint_off -rule UNDRIVEN -file "*dv/*"

// The register map names every register, used by a test or not
lint_off -rule UNUSEDPARAM -file "*dv/env/pbr_tb_regs_pkg.sv"
