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
          cpd_loop_if.fe    loop
);

  logic                      rate_valid;
  in_sample_t                rate_i;
  in_sample_t                rate_q;
  logic                      rate_drop;

  logic                      dc_valid;
  fe_sample_t                dc_i;
  fe_sample_t                dc_q;
  fe_sample_t                dc_offset_i;
  fe_sample_t                dc_offset_q;

  logic                      iq_valid;
  fe_sample_t                iq_i;
  fe_sample_t                iq_q;
  logic signed  [  IQ_W-1:0] iq_gain;
  logic signed  [  IQ_W-1:0] iq_phase;

  logic signed  [ NCO_W-1:0] nco_word_next;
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
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rate_valid),
      .in_i     (rate_i),
      .in_q     (rate_q),
      .freeze   (cfg_bus.cfg.dc_freeze),
      .override (cfg_bus.cfg.dc_override),
      .shift    (cfg_bus.cfg.dc_shift),
      .value_i  (cfg_bus.cfg.dc_i_value),
      .value_q  (cfg_bus.cfg.dc_q_value),
      .out_valid(dc_valid),
      .out_i    (dc_i),
      .out_q    (dc_q),
      .offset_i (dc_offset_i),
      .offset_q (dc_offset_q)
  );

  cpd_fe_iq u_iq (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dc_valid),
      .in_i       (dc_i),
      .in_q       (dc_q),
      .freeze     (cfg_bus.cfg.iq_freeze),
      .override   (cfg_bus.cfg.iq_override),
      .shift      (cfg_bus.cfg.iq_shift),
      .gain_value (cfg_bus.cfg.iq_gain_value),
      .phase_value(cfg_bus.cfg.iq_phase_value),
      .out_valid  (iq_valid),
      .out_i      (iq_i),
      .out_q      (iq_q),
      .gain       (iq_gain),
      .phase      (iq_phase)
  );

  // ---------------------------------------------------------------------------
  // Carrier NCO and mixer
  // ---------------------------------------------------------------------------
  assign nco_word_next = cfg_bus.loops_open ? cfg_bus.cfg.man_nco : loop.nco_word;

  cpd_fe_nco u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (rate_valid),
      .boundary  (loop.boundary),
      .word_next (nco_word_next),
      .trig_valid(trig_valid),
      .cosine    (cosine),
      .sine      (sine)
  );

  cpd_fe_mixer u_mixer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iq_valid),
      .in_i     (iq_i),
      .in_q     (iq_q),
      .cosine   (cosine),
      .sine     (sine),
      .out_valid(mix_valid),
      .out_i    (mix_i),
      .out_q    (mix_q)
  );

  // ---------------------------------------------------------------------------
  // Resampler
  // ---------------------------------------------------------------------------
  cpd_fe_timing u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .loops_open(cfg_bus.loops_open),
      .bw6       (cfg_bus.cfg.bw6),
      .man_step  (cfg_bus.cfg.man_step),
      .step_corr (loop.step_corr),
      .boundary  (loop.boundary),
      .in_valid  (mix_valid),
      .fire      (fire),
      .mu_offset (mu_offset)
  );

  cpd_fe_farrow u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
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
      .rst_n     (rst_n),
      .in_valid  (interp_valid),
      .in_i      (interp_i),
      .in_q      (interp_q),
      .freeze    (cfg_bus.cfg.agc_freeze),
      .override  (cfg_bus.cfg.agc_override),
      .shift     (cfg_bus.cfg.agc_shift),
      .gain_value(cfg_bus.cfg.agc_gain_value),
      .target    (cfg_bus.cfg.agc_target),
      .out_valid (out.valid),
      .out_i     (agc_i),
      .out_q     (agc_q),
      .clip      (agc_clip),
      .gain      (agc_gain),
      .settled   (agc_settled)
  );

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
  end

  always_comb begin
    cfg_bus.fe_events                = '0;
    cfg_bus.fe_events[EV_INPUT_RATE] = rate_drop;
    cfg_bus.fe_events[EV_CLIP]       = agc_clip;
  end

endmodule
