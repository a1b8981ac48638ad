// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Packages define whole maps and every size; each build uses only some
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// pmt_coi takes its trigger offers only to check them against the records,
// and the build without it drops offers and marks and leaves the trigger
// port idle
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pmt_offer_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pmt_top.sv" -match "*m_axis_trigger_tready*"

// The occupancy bound is constant when a FIFO depth is one below a power of two
lint_off -rule CMPCONST -file "*rtl/checkers/pmt_sync_fifo_checker.sv"

// Without the macros the behavioural array reads its macro size only in an
// attribute, which synthesis uses to find the arrays placed on macros
lint_off -rule UNUSEDPARAM -file "*rtl/common/pmt_ram_1r1w.sv" -match "*MACRO_MIN_BITS*"
