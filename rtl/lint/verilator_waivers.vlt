// =============================================================================
// verilator_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package defines sizes for every build; each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pmt_pkg.sv"
