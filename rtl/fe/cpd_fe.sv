// =============================================================================
// cpd_fe.sv : front end, input rate to elementary rate
// =============================================================================

module cpd_fe
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cpd_cfg_if.fe     cfg_bus,
          cpd_sample_if.snk in,
          cpd_sample_if.src out,
          cpd_loop_if.fe    loop,
          cpd_dc_if.fe      dc
);

  logic                      chain_rst_n;
  logic                      restart_now;
  logic                      restart_pulse;

  logic                      rate_valid;
  in_sample_t                rate_i;
  in_sample_t                rate_q;
  logic                      rate_drop;

  logic                      dc_valid;
  fe_sample_t                dc_i;
  fe_sample_t                dc_q;
  fe_sample_t                dc_offset_i;
  fe_sample_t                dc_offset_q;
  logic                      dc_apply;
  logic signed  [DC_Q_W-1:0] dc_ratio_i;
  logic signed  [DC_Q_W-1:0] dc_ratio_q;
  elem_index_t               dc_lookup_index;
  input_index_t              dc_lookup_base;
  logic         [DC_ZONE_W-1:0] dc_held_zone;
  // Drops go to the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      dc_ratio_busy;
  logic                      dc_update_pending;
  logic                      dc_step_taken;
  logic signed [  DC_DIFF_W-1:0] dc_step_distance_i;
  logic signed [  DC_DIFF_W-1:0] dc_step_distance_q;
  logic signed [DC_OFFSET_W-1:0] dc_offset_step_i;
  logic signed [DC_OFFSET_W-1:0] dc_offset_step_q;
  logic                      dc_drop_busy;
  logic                      dc_drop_full;
  logic                      dc_drop_late;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                      iq_valid;
  logic                      iq_early_valid;
  fe_sample_t                iq_serial;
  // The mixer takes both parts from the serial port
  /* verilator lint_off UNUSEDSIGNAL */
  fe_sample_t                iq_i;
  fe_sample_t                iq_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed  [  IQ_W-1:0] iq_gain;
  logic signed  [  IQ_W-1:0] iq_phase;

  logic signed  [ NCO_W-1:0] nco_word_next;
  logic signed  [ NCO_W-1:0] nco_word_in_use;
  logic                      word_take;

  logic                      word_load;
  logic signed  [ NCO_W-1:0] word_value;
  logic                      restart_load;
  input_index_t              word_load_index;
  input_index_t              restart_load_index;
  logic                      restart_active;
  elem_index_t               restart_at;
  logic                      agc_valid;
  elem_index_t               leave_count;
  elem_index_t               leave_after;
  logic                      leave_blocked;
  // Only the bound checker reads the NCO strobe, which must match iq_valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      trig_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  trig_t                     cosine;
  trig_t                     sine;

  logic                      mix_valid;
  fe_sample_t                mix_i;
  fe_sample_t                mix_q;

  logic                      fire;
  logic signed  [  MU_W-1:0] mu_offset;

  logic                      interp_valid;
  interp_t                   interp_i;
  interp_t                   interp_q;

  // Upper bits go unused where a unit lint gives the port its default width
  /* verilator lint_off UNUSEDSIGNAL */
  elem_sample_t              agc_i;
  elem_sample_t              agc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      agc_clip;
  logic         [GAIN_W-1:0] agc_gain;
  logic                      agc_settled;
  logic                      agc_geared;
  input_index_t              accept_count;

  // ---------------------------------------------------------------------------
  // Input rate check
  // ---------------------------------------------------------------------------
  cpd_fe_rate u_rate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in.valid),
      .in_i     (in.i),
      .in_q     (in.q),
      .out_valid(rate_valid),
      .out_i    (rate_i),
      .out_q    (rate_q),
      .drop     (rate_drop)
  );

  // ---------------------------------------------------------------------------
  // DC and IQ correction
  // ---------------------------------------------------------------------------
  cpd_fe_dc u_dc (
      .clk         (clk),
      .rst_n       (chain_rst_n),
      .in_valid    (rate_valid),
      .in_i        (rate_i),
      .in_q        (rate_q),
      .freeze      (cfg_bus.cfg.dc_freeze),
      .override    (cfg_bus.cfg.dc_override),
      .shift       (cfg_bus.cfg.dc_shift),
      .value_i     (cfg_bus.cfg.dc_i_value),
      .value_q     (cfg_bus.cfg.dc_q_value),
      .bw6         (cfg_bus.cfg.bw6),
      .window_start(cfg_bus.cfg.window_start),
      .word        (nco_word_in_use),
      .sample_index(accept_count),
      .guard_set   (cfg_bus.cfg.manual || !cfg_bus.cfg.guard_auto),
      .guard_gi128 (cfg_bus.cfg.gi128),
      .boundary_framed(loop.boundary && loop.bnd_framed),
      .boundary_gi128(loop.bnd_gi128),
      .boundary_base(dc_lookup_base),
      .held        (dc.held),
      .held_carrier(dc.held_carrier),
      .held_distance(dc.held_distance),
      .held_turn_64(dc.held_turn_64),
      .held_turn_32(dc.held_turn_32),
      .held_zone   (dc_held_zone),
      .report_apply(dc_apply),
      .report_offset_i(dc_offset_step_i),
      .report_offset_q(dc_offset_step_q),
      .report_i    (dc_ratio_i),
      .report_q    (dc_ratio_q),
      .step_taken  (dc_step_taken),
      .step_distance_i(dc_step_distance_i),
      .step_distance_q(dc_step_distance_q),
      .out_valid   (dc_valid),
      .out_i       (dc_i),
      .out_q       (dc_q),
      .offset_i    (dc_offset_i),
      .offset_q    (dc_offset_q)
  );

  // ---------------------------------------------------------------------------
  // Hold terms of the symbol that ends at each framed boundary
  // ---------------------------------------------------------------------------
  // The word changes only at sample J of a boundary, which comes after the
  // report, so the last decision formed is that of the ending symbol's word.
  logic term_take;

  assign term_take = loop.boundary && loop.bnd_framed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc.term_valid <= 1'b0;
    end else begin
      dc.term_valid <= term_take;
    end
  end

  always_ff @(posedge clk) begin
    if (term_take) begin
      dc.term_seq      <= loop.bnd_seq - 1'b1;
      dc.term_held     <= dc.held;
      dc.term_carrier  <= dc.held_carrier;
      dc.term_distance <= dc.held_distance;
      dc.term_turn_64  <= dc.held_turn_64;
      dc.term_turn_32  <= dc.held_turn_32;
      dc.term_zone     <= dc_held_zone;
    end
  end

  cpd_fe_iq u_iq (
      .clk        (clk),
      .rst_n      (chain_rst_n),
      .in_valid   (dc_valid),
      .in_i       (dc_i),
      .in_q       (dc_q),
      .freeze     (cfg_bus.cfg.iq_freeze),
      .override   (cfg_bus.cfg.iq_override),
      .shift      (cfg_bus.cfg.iq_shift),
      .gain_value (cfg_bus.cfg.iq_gain_value),
      .phase_value(cfg_bus.cfg.iq_phase_value),
      .early_valid(iq_early_valid),
      .serial     (iq_serial),
      .out_valid  (iq_valid),
      .out_i      (iq_i),
      .out_q      (iq_q),
      .gain       (iq_gain),
      .phase      (iq_phase)
  );

  // ---------------------------------------------------------------------------
  // Carrier NCO and mixer
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!cfg_bus.cfg.manual) begin
      nco_word_next = '0;
    end else if (cfg_bus.loops_open) begin
      nco_word_next = cfg_bus.cfg.man_nco;
    end else begin
      nco_word_next = loop.nco_word;
    end
  end

  cpd_fe_nco u_nco (
      .clk        (clk),
      .rst_n      (chain_rst_n),
      .advance    (rate_valid),
      .boundary   (cfg_bus.cfg.manual && loop.boundary),
      .word_next  (nco_word_next),
      .word_take  (word_take),
      .word_taken (word_value),
      .word_in_use(nco_word_in_use),
      .trig_valid (trig_valid),
      .cosine     (cosine),
      .sine       (sine)
  );

  cpd_fe_mixer u_mixer (
      .clk        (clk),
      .rst_n      (chain_rst_n),
      .early_valid(iq_early_valid),
      .in_valid   (iq_valid),
      .serial     (iq_serial),
      .cosine     (cosine),
      .sine       (sine),
      .out_valid  (mix_valid),
      .out_i      (mix_i),
      .out_q      (mix_q)
  );

  // ---------------------------------------------------------------------------
  // Resampler
  // ---------------------------------------------------------------------------
  cpd_fe_timing u_timing (
      .clk               (clk),
      .rst_n             (chain_rst_n),
      .manual            (cfg_bus.cfg.manual),
      .loops_open        (cfg_bus.loops_open),
      .bw6               (cfg_bus.cfg.bw6),
      .man_step          (cfg_bus.cfg.man_step),
      .step_corr         (loop.step_corr),
      .step_jump         (loop.step_jump),
      .boundary          (loop.boundary),
      .apply_valid       (loop.apply_valid),
      .apply_index       (loop.apply_index),
      .apply_word        (loop.nco_word),
      .restart_req       (loop.restart_req),
      .restart_index     (loop.restart_index),
      .in_valid          (mix_valid),
      .fire              (fire),
      .mu_offset         (mu_offset),
      .word_load         (word_load),
      .word_value        (word_value),
      .restart_load      (restart_load),
      .word_load_index   (word_load_index),
      .restart_load_index(restart_load_index),
      .restart_active    (restart_active),
      .restart_at        (restart_at),
      .lookup_index      (dc_lookup_index),
      .lookup_base       (dc_lookup_base)
  );

  // ---------------------------------------------------------------------------
  // Word and restart at their input samples
  // ---------------------------------------------------------------------------
  logic         word_pending;
  logic         restart_pending;
  input_index_t word_index;
  input_index_t restart_index;

  assign word_take = word_pending && rate_valid && (accept_count == word_index);

  always_ff @(posedge clk) begin
    if (!chain_rst_n) begin
      accept_count    <= '0;
      word_pending    <= 1'b0;
      restart_pending <= 1'b0;
    end else begin
      if (rate_valid) begin
        accept_count <= accept_count + 1'b1;
      end
      if (word_load) begin
        word_pending <= 1'b1;
      end else if (word_take) begin
        word_pending <= 1'b0;
      end
      if (restart_load) begin
        restart_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_load) begin
      word_index <= word_load_index;
    end
    if (restart_load) begin
      restart_index <= restart_load_index;
    end
  end

  // The whole chain behind the rate check restarts in the clock after sample
  // J - 1 is accepted, so sample J enters it as sample 0. The chain reset is a
  // register of its own, which follows rst_n a clock late, so that neither
  // the reset port nor the restart compare drives the chain's reset tree.
  assign restart_now = restart_pending && rate_valid && (accept_count == restart_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_pulse <= 1'b0;
      chain_rst_n   <= 1'b0;
    end else begin
      restart_pulse <= restart_now;
      chain_rst_n   <= !restart_now;
    end
  end

  assign loop.restart = restart_pulse;

  // ---------------------------------------------------------------------------
  // DC reports of the held pilot
  // ---------------------------------------------------------------------------
  cpd_fe_dc_ratio u_dc_ratio (
      .clk            (clk),
      .rst_n          (chain_rst_n),
      .bw6            (cfg_bus.cfg.bw6),
      .two_d          (cfg_bus.cfg.est_2d),
      .report_valid   (dc.report_valid),
      .report_seq     (dc.report_seq),
      .report_raw_i   (dc.report_raw_i),
      .report_raw_q   (dc.report_raw_q),
      .report_fill_i  (dc.report_fill_i),
      .report_fill_q  (dc.report_fill_q),
      .report_continual(dc.report_continual),
      .report_distance(dc.report_distance),
      .report_turn    (dc.report_turn),
      .boundary       (loop.boundary),
      .boundary_framed(loop.bnd_framed),
      .boundary_seq   (loop.bnd_seq),
      .boundary_index (loop.bnd_index),
      .lookup_index   (dc_lookup_index),
      .lookup_base    (dc_lookup_base),
      .sample_valid   (rate_valid),
      .sample_index   (accept_count),
      .apply          (dc_apply),
      .apply_offset_i (dc_offset_step_i),
      .apply_offset_q (dc_offset_step_q),
      .apply_i        (dc_ratio_i),
      .apply_q        (dc_ratio_q),
      .step_taken     (dc_step_taken),
      .step_distance_i(dc_step_distance_i),
      .step_distance_q(dc_step_distance_q),
      .busy           (dc_ratio_busy),
      .update_pending (dc_update_pending),
      .drop_busy      (dc_drop_busy),
      .drop_full      (dc_drop_full),
      .drop_late      (dc_drop_late)
  );

  cpd_fe_farrow u_farrow (
      .clk      (clk),
      .rst_n    (chain_rst_n),
      .in_valid (mix_valid),
      .in_i     (mix_i),
      .in_q     (mix_q),
      .fire     (fire),
      .mu_offset(mu_offset),
      .out_valid(interp_valid),
      .out_i    (interp_i),
      .out_q    (interp_q)
  );

  // ---------------------------------------------------------------------------
  // AGC and output
  // ---------------------------------------------------------------------------
  cpd_fe_agc u_agc (
      .clk       (clk),
      .rst_n     (chain_rst_n),
      .in_valid  (interp_valid),
      .in_i      (interp_i),
      .in_q      (interp_q),
      .manual    (cfg_bus.cfg.manual),
      .freeze    (cfg_bus.cfg.agc_freeze),
      .override  (cfg_bus.cfg.agc_override),
      .shift     (cfg_bus.cfg.agc_shift),
      .gain_value(cfg_bus.cfg.agc_gain_value),
      .target    (cfg_bus.cfg.agc_target),
      .out_valid (agc_valid),
      .out_i     (agc_i),
      .out_q     (agc_q),
      .clip      (agc_clip),
      .gain      (agc_gain),
      .settled   (agc_settled),
      .geared    (agc_geared)
  );

  // Once a restart is requested, no output after its action point leaves.
  // Outputs are at least four clocks apart, so the registered compare is
  // current at every output.
  assign leave_after = leave_count - restart_at - 1'b1;
  assign out.valid   = agc_valid && !leave_blocked;

  always_ff @(posedge clk) begin
    if (!chain_rst_n) begin
      leave_blocked <= 1'b0;
    end else begin
      leave_blocked <= restart_active && !leave_after[ELEM_IDX_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!chain_rst_n) begin
      leave_count <= '0;
    end else if (agc_valid) begin
      leave_count <= leave_count + 1'b1;
    end
  end

  // A unit lint elaborates the port interface at its default width (IN_W)
  /* verilator lint_off WIDTHTRUNC */
  assign out.i = agc_i;
  assign out.q = agc_q;
  /* verilator lint_on WIDTHTRUNC */

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_bus.fe_status             = '0;
    cfg_bus.fe_status.dc_i        = dc_offset_i;
    cfg_bus.fe_status.dc_q        = dc_offset_q;
    cfg_bus.fe_status.iq_gain     = iq_gain;
    cfg_bus.fe_status.iq_phase    = iq_phase;
    cfg_bus.fe_status.agc_gain    = agc_gain;
    cfg_bus.fe_status.agc_settled = agc_settled;
    cfg_bus.fe_status.agc_geared  = agc_geared;
  end

  always_comb begin
    cfg_bus.fe_events                = '0;
    cfg_bus.fe_events[EV_INPUT_RATE] = rate_drop;
    cfg_bus.fe_events[EV_CLIP]       = agc_clip && !leave_blocked;
  end

endmodule
