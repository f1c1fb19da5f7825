// =============================================================================
// cpd_meas_lock.sv : timing, frequency and frame phase lock detectors
// =============================================================================

module cpd_meas_lock
  import cpd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          cpd_cfg_if.lock  cfg_bus,
          cpd_lock_if.lock lock
);

  localparam phase_t CENTRE_OFFSET = PHASE_W'(KL1 / 2);
  localparam int unsigned RUN_W = 5;

  typedef logic [RUN_W-1:0] run_t;

  // Longest run of preamble votes taken as a real preamble
  localparam run_t PREAMBLE_RUN_MAX = RUN_W'(16);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic          clear;
  logic          ratio_known;
  seq_t          ratio_seq;
  logic   [15:0] ratio;

  logic          stage1_valid;
  logic          stage2_valid;
  logic          stage3_valid;
  logic          judge;
  logic          data_symbol;
  logic          ratio_match;
  run_t          preamble_run;
  run_t          preamble_run_next;
  logic          run_too_long;
  logic          timing_good;
  logic          timing_bad;
  logic          frame_good;
  logic          frame_bad;

  phase_t        centre;
  phase_t        phase_step;
  logic          previous_known;
  phase_t        previous_cpe;
  seq_t          previous_seq;
  logic          phase_judged;
  seq_t          seq_distance;
  phase_t        cpe_difference;
  phase_t        step_total;
  phase_t        phase_error;
  logic   [16:0] error_magnitude;
  logic          freq_good;
  logic          freq_bad;

  logic          timing_lock;
  logic          freq_lock;
  logic          frame_lock;

  assign clear = cfg_bus.restart;

  // ---------------------------------------------------------------------------
  // Ratio of the framed position, kept until its symbol is judged
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ratio_known <= 1'b0;
      ratio_seq   <= '0;
      ratio       <= '0;
    end else if (lock.ratio_valid) begin
      ratio_known <= 1'b1;
      ratio_seq   <= lock.ratio_seq;
      ratio       <= lock.ratio;
    end
  end

  // ---------------------------------------------------------------------------
  // Judgement of a released symbol
  // ---------------------------------------------------------------------------
  assign data_symbol = lock.sym_valid && !lock.sym_preamble;
  assign ratio_match = ratio_known && (ratio_seq == lock.sym_seq);

  // The window's phase step per symbol, -16 * k_c * Ng modulo 2^16
  assign centre = PHASE_W'(cfg_bus.cfg.window_start) + CENTRE_OFFSET;
  always_comb begin
    if (lock.sym_gi128) begin
      phase_step = -(centre <<< 9);
    end else begin
      phase_step = -(centre <<< 10);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage1_valid <= lock.sym_valid;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
    end
  end

  // Preamble run since the last data symbol
  assign preamble_run_next = (preamble_run == '1) ? preamble_run : preamble_run + 1'b1;
  assign run_too_long = preamble_run_next > PREAMBLE_RUN_MAX;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      preamble_run <= '0;
    end else if (data_symbol) begin
      preamble_run <= '0;
    end else if (lock.sym_valid) begin
      preamble_run <= preamble_run_next;
    end
  end

  // Timing judges preambles too, and a preamble run longer than any C2
  // preamble is a frame error. Otherwise a lost signal votes preamble on
  // every symbol and no detector would ever see it.
  always_ff @(posedge clk) begin
    if (lock.sym_valid) begin
      timing_good <= ratio_match && (ratio >= cfg_bus.cfg.guard_threshold);
      timing_bad <= ratio_match && (ratio < cfg_bus.cfg.guard_threshold);
      frame_good <= !lock.sym_preamble && lock.sym_comb_decided && lock.sym_comb_agree;
      frame_bad <= lock.sym_preamble ? run_too_long : lock.sym_comb_decided && !lock.sym_comb_agree;
      phase_judged <= !lock.sym_preamble && lock.sym_cpe_valid && previous_known;
      seq_distance <= lock.sym_seq - previous_seq;
      cpe_difference <= lock.sym_cpe - previous_cpe;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      previous_known <= 1'b0;
      previous_cpe   <= '0;
      previous_seq   <= '0;
    end else if (data_symbol && lock.sym_cpe_valid) begin
      previous_known <= 1'b1;
      previous_cpe   <= lock.sym_cpe;
      previous_seq   <= lock.sym_seq;
    end
  end

  // frequency, one multiply per stage
  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      step_total <= phase_t'(seq_distance * phase_step);
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      phase_error <= cpe_difference - step_total;
    end
  end

  assign error_magnitude = phase_error[PHASE_W-1] ? 17'(-{1'b1, phase_error})
                                                  : 17'({1'b0, phase_error});
  assign freq_good = phase_judged && (error_magnitude <= 17'(cfg_bus.cfg.lock_threshold));
  assign freq_bad = phase_judged && !freq_good;
  assign judge = stage3_valid;

  // ---------------------------------------------------------------------------
  // Hysteresis
  // ---------------------------------------------------------------------------
  cpd_meas_lock_hyst u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .judge     (judge),
      .good      (timing_good),
      .bad       (timing_bad),
      .lock_count(cfg_bus.cfg.lock_count),
      .loss_count(cfg_bus.cfg.loss_count),
      .locked    (timing_lock)
  );

  cpd_meas_lock_hyst u_freq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .judge     (judge),
      .good      (freq_good),
      .bad       (freq_bad),
      .lock_count(cfg_bus.cfg.lock_count),
      .loss_count(cfg_bus.cfg.loss_count),
      .locked    (freq_lock)
  );

  cpd_meas_lock_hyst u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .judge     (judge),
      .good      (frame_good),
      .bad       (frame_bad),
      .lock_count(cfg_bus.cfg.lock_count),
      .loss_count(cfg_bus.cfg.loss_count),
      .locked    (frame_lock)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cfg_bus.lock_status <= '0;
    end else begin
      cfg_bus.lock_status.timing_lock <= timing_lock;
      cfg_bus.lock_status.freq_lock   <= freq_lock;
      cfg_bus.lock_status.frame_lock  <= frame_lock;
      if (judge && phase_judged) begin
        cfg_bus.lock_status.phase_error <= phase_error;
      end
    end
  end

endmodule
