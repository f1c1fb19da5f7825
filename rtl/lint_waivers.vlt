// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared package carries the constants of every unit, some used only by
// units of later releases.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cpd_pkg.sv"
