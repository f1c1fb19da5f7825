// =============================================================================
// cpd_est_held_cell.sv : DC correction of the held data cell
// =============================================================================

module cpd_est_held_cell
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // symbol start, with the descriptor registered a clock later
    input  logic                        symbol_start,
    input  logic                        start_flush,
    input  seq_t                        seq,
    input  phase_t                      cpe,
    input  logic        [    EXP_W-1:0] exponent,
    input  logic                        gi128,
    input  logic                        two_d_mode,
    input  span_t                       held_span,
    input  logic        [    TAU_W-1:0] tau,
    input  logic                        held_sign,
    input  logic        [          6:0] centre_low,
    // report as sent
    input  logic                        report_valid,
    input  est_sample_t                 report_raw_i,
    input  est_sample_t                 report_raw_q,
    input  est_sample_t                 report_fill_i,
    input  est_sample_t                 report_fill_q,
    input  seq_t                        report_seq,
    input  logic        [DC_TURN_W-1:0] report_turn,
    // correction of the symbol started
    output logic                        correct,
    output fft_sample_t                 correct_i,
    output fft_sample_t                 correct_q
);

  localparam int unsigned RESIDUE_W = EST_W + 1;
  localparam int unsigned CENTRE_W = 12;
  localparam int unsigned SCALE = 38229;  // 7/3 scaled by 2^14
  localparam int unsigned SCALE_FRAC = 14;
  localparam int unsigned SCALE_W = 17;
  localparam int unsigned PRODUCT_W = EST_W + SCALE_W + 1;
  localparam int unsigned PIPE = ROT_LATENCY + 4;
  localparam int unsigned EXPONENT_STEPS = NOISE_ALIGN_LIMIT;
  localparam int unsigned DC_LEAD = 4;  // symbols from a report to its apply point
  localparam int unsigned DC_LEAD_2D = 8;

  typedef logic signed [RESIDUE_W-1:0] residue_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [EXP_W:0] step_t;

  function automatic est_sample_t sat_residue(input residue_t value);
    if (value > residue_t'(131071)) begin
      sat_residue = 18'sd131071;
    end else if (value < -residue_t'(131072)) begin
      sat_residue = -18'sd131072;
    end else begin
      sat_residue = est_sample_t'(value);
    end
  endfunction

  // Product rounded at 14 - d fraction bits
  function automatic fft_sample_t scale_back(input product_t product, input step_t step);
    product_t    magnitude;
    product_t    scaled;
    int unsigned frac;
    frac      = SCALE_FRAC - 32'(signed'(step));
    magnitude = (product < 0) ? -product : product;
    scaled    = (magnitude + (product_t'(1) <<< (frac - 1))) >>> frac;
    if (product < 0) begin
      scaled = -scaled;
    end
    if (scaled > product_t'(131071)) begin
      scale_back = 18'sd131071;
    end else if (scaled < -product_t'(131072)) begin
      scale_back = -18'sd131072;
    end else begin
      scale_back = fft_sample_t'(scaled);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Kept report
  // ---------------------------------------------------------------------------
  logic                        kept;
  logic                        earlier;
  seq_t                        earlier_gap;
  seq_t                        lead;
  est_sample_t                 kept_i;
  est_sample_t                 kept_q;
  seq_t                        kept_seq;
  logic        [DC_TURN_W-1:0] kept_turn;
  phase_t                      kept_phase;
  logic        [    EXP_W-1:0] kept_exponent;
  span_t                       kept_span;
  logic        [ CENTRE_W-1:0] centre_turn;
  phase_t                      report_phase;

  // The report's step less that of the centre carrier, -G k_c, leaves the
  // NCO offset's step, which a tuner DC follows against the bins
  logic        [DC_TURN_W-1:0] centre_turn_step;

  assign centre_turn_step = gi128 ? {centre_low, 11'd0} : {centre_low[5:0], 12'd0};

  // cpe - p_c(s_h) + half a turn for a negative pilot
  assign centre_turn = CENTRE_W'((signed'({1'b0, held_span}) - signed'({1'b0, span_t'(SPAN_CENTRE)})) * signed'({1'b0, tau}));
  assign report_phase = cpe - phase_t'({centre_turn, 4'd0}) + (held_sign ? phase_t'(16'h8000) : '0);

  // Reports sent before the kept one, newest first. Reports lie at least two
  // symbols apart, so three cover the lead of the two-dimensional mode.
  localparam int unsigned OLDER = 3;

  logic [OLDER-1:0] older_valid;
  seq_t             older_seq     [OLDER];
  logic [OLDER-1:0] older_near;
  seq_t             older_gap     [OLDER];
  seq_t             earliest_gap;
  logic             earliest_near;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept        <= 1'b0;
      older_valid <= '0;
    end else if (symbol_start && start_flush) begin
      kept        <= 1'b0;
      older_valid <= '0;
    end else if (report_valid) begin
      kept        <= 1'b1;
      older_valid <= {older_valid[OLDER-2:0], kept};
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      older_seq[0] <= kept_seq;
      for (int k = 1; k < OLDER; k++) begin
        older_seq[k] <= older_seq[k-1];
      end
    end
  end

  // Apply point of the earliest of them within the lead, counted from the new
  // report
  assign lead = two_d_mode ? seq_t'(DC_LEAD_2D) : seq_t'(DC_LEAD);

  always_comb begin
    for (int k = 0; k < OLDER; k++) begin
      older_gap[k] = (k == 0 ? kept_seq : older_seq[k-1]) + lead - report_seq;
      older_near[k] = (k == 0 ? kept : older_valid[k-1]) && older_gap[k] != '0 && older_gap[k] < lead;
    end
    earliest_near = 1'b0;
    earliest_gap  = '0;
    for (int k = 0; k < OLDER; k++) begin
      if (older_near[k]) begin
        earliest_near = 1'b1;
        earliest_gap  = older_gap[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (symbol_start && start_flush)) begin
      earlier <= 1'b0;
    end else if (report_valid) begin
      earlier <= earliest_near;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      earlier_gap <= earliest_gap;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      kept_i        <= sat_residue(residue_t'(report_raw_i) - residue_t'(report_fill_i));
      kept_q        <= sat_residue(residue_t'(report_raw_q) - residue_t'(report_fill_q));
      kept_seq      <= report_seq;
      kept_turn     <= report_turn + centre_turn_step;
      kept_phase    <= report_phase;
      kept_exponent <= exponent;
      kept_span     <= held_span;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase of the started symbol
  // ---------------------------------------------------------------------------
  logic        [     PIPE-1:0] stage;
  step_t                       exponent_step;
  step_t                       step;
  seq_t                        elapsed;
  logic        [DC_TURN_W-1:0] advance;
  phase_t                      phase;
  est_sample_t                 rotated_i;
  est_sample_t                 rotated_q;

  assign elapsed = seq - kept_seq;
  assign exponent_step = step_t'({1'b0, kept_exponent}) - step_t'({1'b0, exponent});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[PIPE-2:0], symbol_start};
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      advance <= DC_TURN_W'(elapsed * kept_turn);
      correct <= kept && elapsed < lead && !(earlier && earlier_gap <= elapsed) &&
                 exponent_step >= -step_t'(EXPONENT_STEPS) &&
                 exponent_step <= step_t'(EXPONENT_STEPS) && kept_span == held_span;
      step <= exponent_step;
    end
    if (stage[1]) begin
      phase <= kept_phase - cpe - phase_t'((advance + DC_TURN_W'(2)) >> 2);
    end
  end

  cpd_est_rotator u_rotate (
      .clk  (clk),
      .en   (1'b1),
      .in_i (kept_i),
      .in_q (kept_q),
      .phase(phase),
      .out_i(rotated_i),
      .out_q(rotated_q)
  );

  // 7/3 of the rotated residue
  product_t scaled_i;
  product_t scaled_q;

  always_ff @(posedge clk) begin
    if (stage[PIPE-2]) begin
      scaled_i <= product_t'(rotated_i) * product_t'(SCALE);
      scaled_q <= product_t'(rotated_q) * product_t'(SCALE);
    end
    if (stage[PIPE-1]) begin
      correct_i <= scale_back(scaled_i, step);
      correct_q <= scale_back(scaled_q, step);
    end
  end

endmodule
