// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// CTRL.ENABLE acts through the datapath reset, and the sequencer takes the
// state timeouts and release hold from TIMEOUT_A and TIMEOUT_B directly, so no
// unit reads these fields of cfg.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_cfg_if.sv" -match "*'cfg'[760,100:49]"

// The equalizer passes the descriptor on whole. The formatter reads only its
// sequence number and preamble flag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_eqc_if.sv" -match "*'desc'[45:37,35:0]"

// The estimator counts span positions itself, so neither class stream's span
// nor last is read. The pilot checker asserts both against the span order.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_class_if.sv" -match "*'span'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_class_if.sv" -match "*'last'"

// The framer's period marks duplicate the sequencer's own period count, which
// the sequencer keeps because it runs before the framer starts.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_loop_if.sv" -match "*'period_mark'"

// The framer reports each symbol's correlation-peak offset for telling a timing
// jump from a clock drift. The clock loop does not read it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cpd_loop_if.sv" -match "*'ratio_offset'"
