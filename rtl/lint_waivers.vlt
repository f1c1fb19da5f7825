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


// The framer's period marks duplicate the sequencer's own period count, which
// the sequencer keeps because it runs before the framer starts.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_loop_if.sv" -match "*'period_mark'*"

// The framer reports each symbol's correlation-peak offset for telling a timing
// jump from a clock drift. The clock loop does not read it yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_loop_if.sv" -match "*'ratio_offset'*"

// The estimator core takes the time-interpolated pilots of the timeline once
// its grid on Dx carriers is in place.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_est2d_if.sv" -match "*'two_d'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_est2d_if.sv" -match "*'pilot_*'*"

// The register file maps the timeline's flush count and mode after this status
// record gained them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cfg_if.sv" -match "*'est_status'*"
