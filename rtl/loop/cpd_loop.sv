// =============================================================================
// cpd_loop.sv : tracking loops, pilot phase per symbol and corrections
// =============================================================================

module cpd_loop
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cpd_cfg_if.loop  cfg_bus,
          cpd_cp_if.loop   cp,
          cpd_loop_if.loop loop,
          cpd_dc_if.loop   dc
);

  logic run_rst_n;

  assign run_rst_n = rst_n && !loop.restart;

  // ---------------------------------------------------------------------------
  // Window offset of each framed symbol
  // ---------------------------------------------------------------------------

  localparam int unsigned WOFF_ENTRIES = 4;
  localparam int unsigned WOFF_SEL_W = $clog2(WOFF_ENTRIES);

  woff_t woff_entry[WOFF_ENTRIES];

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      for (int entry = 0; entry < WOFF_ENTRIES; entry++) begin
        woff_entry[entry] <= '0;
      end
    end else if (loop.boundary && loop.bnd_framed) begin
      woff_entry[loop.bnd_seq[WOFF_SEL_W-1:0]] <= loop.bnd_woff;
    end
  end

  // ---------------------------------------------------------------------------
  // Ramp removal
  // ---------------------------------------------------------------------------
  woff_t pass_woff;
  woff_t pass_frame_woff;
  woff_t beat_woff;
  woff_t beat_frame_woff;
  woff_t track_frame_woff;
  woff_t beat_step_woff;
  woff_t pass_step_woff;

  assign beat_woff       = cp.first ? woff_entry[cp.seq[WOFF_SEL_W-1:0]] : pass_woff;
  assign beat_frame_woff = cp.first ? track_frame_woff : pass_frame_woff;
  assign beat_step_woff  = beat_woff - beat_frame_woff;

  always_ff @(posedge clk) begin
    if (cp.valid && cp.first) begin
      pass_woff       <= beat_woff;
      pass_frame_woff <= beat_frame_woff;
    end
  end

  logic        rot_valid;
  logic        rot_first;
  logic        rot_last;
  logic        rot_sign;
  logic        rot_low;
  span_t       rot_span;
  fft_sample_t rot_i;
  fft_sample_t rot_q;
  fft_sample_t rot_frame_i;
  fft_sample_t rot_frame_q;

  cpd_loop_derotate u_derotate (
      .clk       (clk),
      .rst_n     (run_rst_n),
      .in_valid  (cp.valid),
      .in_first  (cp.first),
      .in_last   (cp.last),
      .in_sign   (cp.sign),
      .in_low    (cp.span < SPAN_W'(SPAN_HALF)),
      .in_span   (cp.span),
      .in_i      (cp.i),
      .in_q      (cp.q),
      .step_woff (beat_step_woff),
      .out_valid (rot_valid),
      .out_first (rot_first),
      .out_last  (rot_last),
      .out_sign  (rot_sign),
      .out_low   (rot_low),
      .out_span  (rot_span),
      .out_i     (rot_i),
      .out_q     (rot_q),
      .frame_i   (rot_frame_i),
      .frame_q   (rot_frame_q)
  );

  // ---------------------------------------------------------------------------
  // Phasor sums and phases
  // ---------------------------------------------------------------------------
  logic sum_valid;
  sum_t low_i;
  sum_t low_q;
  sum_t high_i;
  sum_t high_q;
  sum_t frame_low_i;
  sum_t frame_low_q;
  sum_t frame_high_i;
  sum_t frame_high_q;
  logic low_kept;
  logic high_kept;
  sum_t drift_low_i;
  sum_t drift_low_q;
  sum_t drift_high_i;
  sum_t drift_high_q;
  logic drift_low_used;
  logic drift_high_used;
  logic frame_load_ahead;
  logic frame_load;
  coarse_a_t coarse_a;
  coarse_b_t coarse_b;
  logic half_done;
  logic ramp_apply;
  phase_t frame_slope;
  logic cpe_sum_valid;
  sum_t cpe_sum_i;
  sum_t cpe_sum_q;
  logic cpe_commit;
  phase_t cpe_value;
  phase_t low_angle;
  phase_t high_angle;
  phase_t frame_low_angle;
  phase_t frame_high_angle;
  phase_t drift_low_angle;
  phase_t drift_high_angle;

  // The held carrier near tuner 0 Hz carries the tuner DC that the front end
  // has not yet removed, so its beat is left out of every pass sum. The first
  // and last beats mark the pass and are always kept.
  carrier_t held_offset;
  logic     held_ahead;
  span_t    held_ahead_span;
  logic     held_active;
  span_t    held_span;
  logic     rot_held;

  assign held_offset = dc.held_carrier - (cfg_bus.cfg.window_start - CARRIER_W'(SPAN_MARGIN));
  assign rot_held    = held_active && rot_span == held_span && !rot_first && !rot_last;

  // Two registers, so that every beat is tested against the flag and span of
  // the fourth clock after it arrives on cp
  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      held_ahead  <= 1'b0;
      held_active <= 1'b0;
    end else begin
      held_ahead  <= dc.held && held_offset < CARRIER_W'(SPAN_CELLS);
      held_active <= held_ahead;
    end
  end

  always_ff @(posedge clk) begin
    held_ahead_span <= span_t'(held_offset);
    held_span       <= held_ahead_span;
  end

  // The pass of a preamble never serves as the previous pass of the
  // consistency test. Its release comes after its CPE and before the next
  // pass, and the flag is sampled as that pass opens.
  seq_t open_seq;
  logic open_preamble;
  logic previous_serves;

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      open_preamble   <= 1'b0;
      previous_serves <= 1'b1;
    end else if (cp.valid && cp.first) begin
      open_preamble   <= 1'b0;
      previous_serves <= !open_preamble;
    end else if (loop.rel_valid && loop.rel_preamble && (loop.rel_seq == open_seq)) begin
      open_preamble <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cp.valid && cp.first) begin
      open_seq <= cp.seq;
    end
  end

  cpd_loop_cpe u_cpe (
      .clk      (clk),
      .rst_n    (run_rst_n),
      .manual   (cfg_bus.cfg.manual),
      .previous_serves(previous_serves),
      .cp_valid    (rot_valid && !rot_held),
      .cp_first    (rot_first),
      .cp_last     (rot_last),
      .cp_i        (rot_i),
      .cp_q        (rot_q),
      .frame_i     (rot_frame_i),
      .frame_q     (rot_frame_q),
      .cp_sign     (rot_sign),
      .cp_low      (rot_low),
      .cp_span     (rot_span),
      .frame_load_ahead(frame_load_ahead),
      .frame_load  (frame_load),
      .ramp_start  (half_done),
      .ramp_apply  (ramp_apply),
      .ramp_high_angle(frame_high_angle),
      .ramp_low_angle (frame_low_angle),
      .ramp_step_woff(pass_step_woff),
      .sum_valid   (sum_valid),
      .low_i       (low_i),
      .low_q       (low_q),
      .high_i      (high_i),
      .high_q      (high_q),
      .frame_low_i (frame_low_i),
      .frame_low_q (frame_low_q),
      .frame_high_i(frame_high_i),
      .frame_high_q(frame_high_q),
      .low_kept    (low_kept),
      .high_kept   (high_kept),
      .drift_low_i (drift_low_i),
      .drift_low_q (drift_low_q),
      .drift_high_i(drift_high_i),
      .drift_high_q(drift_high_q),
      .drift_low_used (drift_low_used),
      .drift_high_used(drift_high_used),
      .coarse_a    (coarse_a),
      .coarse_b    (coarse_b),
      .cpe_sum_valid(cpe_sum_valid),
      .cpe_sum_i   (cpe_sum_i),
      .cpe_sum_q   (cpe_sum_q)
  );

  // The six half phases finish together, so only one done strobe is used
  cpd_loop_atan u_atan_low (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (low_i),
      .y    (low_q),
      .done (half_done),
      .angle(low_angle)
  );

  /* verilator lint_off PINCONNECTEMPTY */

  cpd_loop_atan u_atan_high (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (high_i),
      .y    (high_q),
      .done (),
      .angle(high_angle)
  );

  cpd_loop_atan u_atan_frame_low (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (frame_low_i),
      .y    (frame_low_q),
      .done (),
      .angle(frame_low_angle)
  );

  cpd_loop_atan u_atan_frame_high (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (frame_high_i),
      .y    (frame_high_q),
      .done (),
      .angle(frame_high_angle)
  );

  cpd_loop_atan u_atan_drift_low (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (drift_low_i),
      .y    (drift_low_q),
      .done (),
      .angle(drift_low_angle)
  );

  cpd_loop_atan u_atan_drift_high (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(sum_valid),
      .x    (drift_high_i),
      .y    (drift_high_q),
      .done (),
      .angle(drift_high_angle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Phase of the ramp-free sum
  cpd_loop_atan u_atan (
      .clk  (clk),
      .rst_n(run_rst_n),
      .start(cpe_sum_valid),
      .x    (cpe_sum_i),
      .y    (cpe_sum_q),
      .done (cpe_commit),
      .angle(cpe_value)
  );

  // Hold the results until the next pass opens. The release samples the CPE
  // later after a data symbol than after a preamble, so a pulse would be missed.
  seq_t pass_seq;
  seq_t held_seq;
  woff_t held_woff;
  logic slope_ok;
  logic drift_ok;
  logic held_drift_valid;
  phase_t held_drift;
  logic held_slope_valid;
  phase_t held_slope;
  phase_t held_frame_slope;
  coarse_a_t held_coarse_a;
  coarse_b_t held_coarse_b;

  always_ff @(posedge clk) begin
    if (cp.valid && cp.first) begin
      pass_seq <= cp.seq;
    end
    if (sum_valid) begin
      slope_ok <= low_kept && high_kept;
      drift_ok <= drift_low_used && drift_high_used;
    end
  end

  assign frame_slope    = frame_high_angle - frame_low_angle;
  assign pass_step_woff = pass_woff - pass_frame_woff;
  assign ramp_apply  = slope_ok && !cfg_bus.cfg.manual;

  // The other results are taken when the half phases end, while cpe_valid is
  // still low, and the CPE follows after the ramp removal.
  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      loop.cpe_valid   <= 1'b0;
      loop.cpe         <= '0;
      held_seq         <= '0;
      held_woff        <= '0;
      held_slope_valid <= 1'b0;
      held_slope       <= '0;
      held_frame_slope <= '0;
      held_drift_valid <= 1'b0;
      held_drift       <= '0;
      held_coarse_a    <= '0;
      held_coarse_b    <= '0;
    end else begin
      if (half_done) begin
        held_seq         <= pass_seq;
        held_woff        <= pass_woff;
        held_slope_valid <= slope_ok;
        held_slope       <= high_angle - low_angle;
        held_frame_slope <= frame_slope;
        held_drift_valid <= drift_ok;
        held_drift       <= drift_low_angle - drift_high_angle;
        held_coarse_a    <= coarse_a;
        held_coarse_b    <= coarse_b;
      end
      if (cpe_commit) begin
        loop.cpe_valid <= 1'b1;
        loop.cpe       <= cpe_value;
      end else if (cp.valid && cp.first) begin
        loop.cpe_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier and clock loops
  // ---------------------------------------------------------------------------
  logic signed   [ NCO_W-1:0] status_cfo;
  logic signed   [STEP_W-1:0] status_sco;
  logic                       carrier_lock;
  logic                       clock_lock;
  logic                       pull_in_done;
  // Only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       post_missed;
  logic                       post_stopped;
  logic                       phase_in_bound;
  logic                       track_valid;
  seq_t                       track_seq;
  track_phase_t               track_phase;
  track_timing_t              track_timing;
  /* verilator lint_on UNUSEDSIGNAL */

  // The raw CPE is the CPE itself, so the track's frame phase stays 0
  /* verilator lint_off PINCONNECTEMPTY */
  cpd_loop_track u_track (
      .clk             (clk),
      .rst_n           (run_rst_n),
      .manual          (cfg_bus.cfg.manual),
      .loops_open      (cfg_bus.loops_open),
      .bw6             (cfg_bus.cfg.bw6),
      .window_start    (cfg_bus.cfg.window_start),
      .lock_threshold  (cfg_bus.cfg.lock_threshold),
      .cl_kp_shift     (cfg_bus.cfg.cl_kp_shift),
      .cl_ki_shift     (cfg_bus.cfg.cl_ki_shift),
      .sl_kp_shift     (cfg_bus.cfg.sl_kp_shift),
      .sl_ki_shift     (cfg_bus.cfg.sl_ki_shift),
      .boundary        (loop.boundary),
      .bnd_framed      (loop.bnd_framed),
      .bnd_seq         (loop.bnd_seq),
      .bnd_index       (loop.bnd_index),
      .bnd_next        (loop.bnd_next),
      .bnd_gi128       (loop.bnd_gi128),
      .bnd_frac        (loop.bnd_frac),
      .int_valid       (loop.int_valid),
      .int_cfo         (loop.int_cfo),
      .rel_valid       (loop.rel_valid),
      .rel_seq         (loop.rel_seq),
      .rel_preamble    (loop.rel_preamble),
      .meas_valid      (loop.cpe_valid),
      .meas_seq        (held_seq),
      .meas_cpe        (loop.cpe),
      .meas_raw_cpe    (loop.cpe),
      .meas_slope_valid(held_slope_valid),
      .meas_slope      (held_slope),
      .meas_frame_slope(held_frame_slope),
      .meas_drift_valid(held_drift_valid),
      .meas_drift      (held_drift),
      .meas_woff       (held_woff),
      .meas_coarse_a   (held_coarse_a),
      .meas_coarse_b   (held_coarse_b),
      .apply_valid     (loop.apply_valid),
      .apply_index     (loop.apply_index),
      .nco_word        (loop.nco_word),
      .step_corr       (loop.step_corr),
      .step_jump       (loop.step_jump),
      .slip_valid      (loop.slip_valid),
      .slip_late       (loop.slip_late),
      .slip_count      (loop.slip_count),
      .frame_woff      (track_frame_woff),
      .frame_phase     (),
      .frame_load_ahead(frame_load_ahead),
      .frame_load      (frame_load),
      .track_valid     (track_valid),
      .track_seq       (track_seq),
      .track_phase     (track_phase),
      .track_timing    (track_timing),
      .status_cfo      (status_cfo),
      .status_sco      (status_sco),
      .carrier_lock    (carrier_lock),
      .clock_lock      (clock_lock),
      .pull_in_done    (pull_in_done),
      .post_missed     (post_missed),
      .post_stopped    (post_stopped),
      .phase_in_bound  (phase_in_bound)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      cfg_bus.loop_status.cpe <= '0;
    end else if (cpe_commit) begin
      cfg_bus.loop_status.cpe <= cpe_value;
    end
  end

  assign cfg_bus.loop_status.cfo          = status_cfo;
  assign cfg_bus.loop_status.sco          = status_sco;
  assign cfg_bus.loop_status.carrier_lock = carrier_lock;
  assign cfg_bus.loop_status.clock_lock   = clock_lock;
  assign cfg_bus.loop_status.settled      = pull_in_done;
  assign cfg_bus.loop_events              = '0;

endmodule
