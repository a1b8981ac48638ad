// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package defines sizes for every build; each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pmt_pkg.sv"

// Status outputs of wrappers (FIFO counts and the like) are left open where
// a unit does not need them
lint_off -rule PINCONNECTEMPTY
