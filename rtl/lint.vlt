// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// The package keeps widths and constants that only some builds use
lint_off -rule UNUSEDPARAM -file "*/rbd_pkg.sv"
