// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared package carries the constants of every unit, some used only by
// units of later releases.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cpd_pkg.sv"

// The read windows have no measurement memory behind them in this release.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_rdwin_if.sv"

// Configuration fields of the acquisition, tracking and measurement units are
// mapped in the register file before those units exist.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cfg_if.sv" -match "*'cfg'*"

// The formatter reads the sequence number and preamble flag of the descriptor.
// The rest travels with the cells for the units that need it upstream.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_eqc_if.sv" -match "*'desc'*"

// The estimator counts span positions itself. The class stream's span and
// last fields are checked against that count in its bound assertions.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_class_if.sv"

// The pilot span and sequence number on the CP stream are for the carrier and
// clock loops, which are held open in this release.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cp_if.sv" -match "*'span'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cp_if.sv" -match "*'seq'*"

// The grid export drop count waits for its register field, and the CIR slot of
// the FFT engine is not connected to the estimator's grid export in this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cfg_if.sv" -match "*'est_status'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cir_if.sv"
