// =============================================================================
// cpd_cfg_if.sv : configuration, status and events between registers and units
// =============================================================================

interface cpd_cfg_if;
  import cpd_pkg::*;

  // Register file outputs
  cfg_t                      cfg;
  seq_state_e                seq_state;
  logic                      loops_open;  // manual mode or acquisition: loops hold register values

  // Sequencer actions, see the automatic acquisition section
  logic                      restart;  // one clock after the action clock
  logic          [     31:0] restart_index;  // elementary index of the action sample
  logic                      run_framed;  // a symbol framed since the last restart
  logic                      release_open;  // FRAME entered since the last restart
  seq_t                      release_from;  // first judged sequence number
  logic                      drain_open;  // FILL entered since the last restart
  seq_t                      drain_from;  // first drained sequence number

  // Last symbol released without a drop, for the estimator's flush at a restart.
  // Only the two-dimensional timeline reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  seq_t                      released_seq;
  logic                      released_any;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit status
  fe_status_t                fe_status;
  ts_status_t                ts_status;
  fft_status_t               fft_status;
  pilot_status_t             pilot_status;
  acq_status_t               acq_status;
  loop_status_t              loop_status;
  est_status_t               est_status;
  meas_status_t              meas_status;
  fmt_status_t               fmt_status;
  lock_status_t              lock_status;

  // Single-cycle event pulses, bit positions EV_*
  logic          [IRQ_W-1:0] fe_events;
  logic          [IRQ_W-1:0] ts_events;
  logic          [IRQ_W-1:0] fft_events;
  logic          [IRQ_W-1:0] pilot_events;
  logic          [IRQ_W-1:0] acq_events;
  logic          [IRQ_W-1:0] loop_events;
  logic          [IRQ_W-1:0] est_events;
  logic          [IRQ_W-1:0] meas_events;
  logic          [IRQ_W-1:0] fmt_events;

  modport regs(
      output cfg,
      output seq_state,
      output loops_open,
      output restart,
      output restart_index,
      output run_framed,
      output release_open,
      output release_from,
      output drain_open,
      output drain_from,
      input fe_status,
      input ts_status,
      input fft_status,
      input pilot_status,
      input acq_status,
      input loop_status,
      input est_status,
      input meas_status,
      input fmt_status,
      input lock_status,
      input fe_events,
      input ts_events,
      input fft_events,
      input pilot_events,
      input acq_events,
      input loop_events,
      input est_events,
      input meas_events,
      input fmt_events
  );
  modport fe(
      input cfg,
      input seq_state,
      input loops_open,
      input restart,
      input restart_index,
      output fe_status,
      output fe_events
  );
  modport ts(
      input cfg,
      input seq_state,
      input loops_open,
      input restart,
      output ts_status,
      output ts_events
  );
  modport fft(input cfg, output fft_status, output fft_events);
  modport pilot(input cfg, output pilot_status, output pilot_events);
  modport acq(
      input cfg,
      input fe_status,
      input seq_state,
      input loops_open,
      input restart,
      input run_framed,
      input release_open,
      input release_from,
      input drain_open,
      input drain_from,
      output released_seq,
      output released_any,
      output acq_status,
      output acq_events
  );
  modport loop(
      input cfg,
      input seq_state,
      input loops_open,
      input restart,
      input acq_status,
      output loop_status,
      output loop_events
  );
  modport est(
      input cfg,
      input restart,
      input released_seq,
      input released_any,
      input meas_status,
      output est_status,
      output est_events
  );
  modport meas(input cfg, output meas_status, output meas_events);
  modport fmt(input cfg, output fmt_status, output fmt_events);
  modport lock(input cfg, input seq_state, input restart, output lock_status);

endinterface
