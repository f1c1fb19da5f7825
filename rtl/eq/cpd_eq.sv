// =============================================================================
// cpd_eq.sv : zero-forcing equalizer with channel-state weights
// =============================================================================

module cpd_eq
  import cpd_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          cpd_est_if.snk in,
          cpd_eqc_if.src out
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned POWER_W = 2 * EST_W;  // |H|^2
  localparam int unsigned MSB_W = $clog2(POWER_W);
  localparam int unsigned CROSS_W = FFT_W + EST_W + 1;  // Y conj(H)
  localparam int unsigned MANT_W = 18;  // normalized |H|^2, Q1.17
  localparam int unsigned RECIP_W = 18;  // reciprocal, Q1.17
  localparam int unsigned RECIP_FRAC = 17;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned PRODUCT_W = CROSS_W + RECIP_W;
  localparam int unsigned RECIP_SPLIT = 9;
  localparam int unsigned PARTIAL_W = CROSS_W + RECIP_W - RECIP_SPLIT + 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SHIFT_BASE = RECIP_FRAC - 11;  // output at 2^11
  localparam int unsigned LOG_W = 13;  // 1/64 octave steps
  localparam int unsigned LOG_FRAC_W = 6;
  localparam int unsigned LOG_TABLE_W = LOG_FRAC_W + 1;
  localparam int unsigned DB_SCALE = 3083;  // 40 log10(2) / 64 * 2^14
  localparam int unsigned DB_FRAC = 14;
  localparam int unsigned PIPE_STAGES = 8;
  localparam int unsigned FIFO_DEPTH = 10;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [LOG_W-1:0] log_t;
  typedef logic [PRODUCT_W-1:0] magnitude_t;

  typedef struct packed {
    cell_class_e cls;
    span_t       span;
    logic        first;
    logic        last;
    sym_desc_t   desc;
  } side_t;

  typedef struct packed {
    out_sample_t         i;
    out_sample_t         q;
    logic [WEIGHT_W-1:0] weight;
    logic                erased;
    side_t               side;
  } result_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [MSB_W-1:0] leading_one(input logic [POWER_W-1:0] value);
    leading_one = '0;
    for (int b = 0; b < POWER_W; b++) begin
      if (value[b]) begin
        leading_one = MSB_W'(b);
      end
    end
  endfunction

  function automatic logic [SEED_INDEX_W-1:0] fraction_bits(input logic [POWER_W-1:0] value,
                                                            input logic [MSB_W-1:0] msb);
    fraction_bits = SEED_INDEX_W'((value << (MSB_W'(POWER_W - 1) - msb)) >>
                                  (POWER_W - 1 - SEED_INDEX_W));
  endfunction

  function automatic out_sample_t round_quarter(input fft_sample_t value);
    logic signed [FFT_W:0] biased;
    logic signed [FFT_W:0] magnitude;
    logic signed [FFT_W:0] scaled;
    magnitude = (value < 0) ? -(FFT_W + 1)'(value) : (FFT_W + 1)'(value);
    biased    = magnitude + (FFT_W + 1)'(2);
    scaled    = biased >>> 2;
    if (value < 0) begin
      scaled = -scaled;
    end
    if (scaled > (FFT_W + 1)'(32767)) begin
      round_quarter = 16'sd32767;
    end else if (scaled < -(FFT_W + 1)'(32768)) begin
      round_quarter = -16'sd32768;
    end else begin
      round_quarter = OUT_W'(scaled);
    end
  endfunction

  // |upper 2^RECIP_SPLIT + lower| + 2^(shift - 1), both signs summed at once
  function automatic magnitude_t biased_magnitude(input partial_t upper, input partial_t lower,
                                                  input logic negative,
                                                  input logic [SHIFT_W-1:0] shift);
    magnitude_t half;
    magnitude_t high;
    magnitude_t low;
    half = (PRODUCT_W'(1) << shift) >> 1;
    high = PRODUCT_W'(upper) << RECIP_SPLIT;
    low  = PRODUCT_W'(lower);
    if (negative) begin
      biased_magnitude = half - high - low;
    end else begin
      biased_magnitude = half + high + low;
    end
  endfunction

  function automatic out_sample_t scale_product(input magnitude_t biased, input logic negative,
                                                input logic [SHIFT_W-1:0] shift);
    magnitude_t scaled;
    scaled = biased >> shift;
    if (negative) begin
      scale_product = (scaled > PRODUCT_W'(32768)) ? -16'sd32768 : -OUT_W'(scaled);
    end else begin
      scale_product = (scaled > PRODUCT_W'(32767)) ? 16'sd32767 : OUT_W'(scaled);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input credit
  // ---------------------------------------------------------------------------
  logic [ PIPE_STAGES-1:0] stage_valid;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [  FIFO_COUNT_W:0] committed;
  logic                    take;

  always_comb begin
    committed = (FIFO_COUNT_W + 1)'(fifo_count);
    for (int s = 0; s < PIPE_STAGES; s++) begin
      committed = committed + (FIFO_COUNT_W + 1)'(stage_valid[s]);
    end
  end

  assign in.ready = rst_n && (committed < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));
  assign take     = in.valid && in.ready;

  // ---------------------------------------------------------------------------
  // Stage 0: input register
  // ---------------------------------------------------------------------------
  est_sample_t                  s0_h_i;
  est_sample_t                  s0_h_q;
  fft_sample_t                  s0_i;
  fft_sample_t                  s0_q;
  logic        [    NVAR_W-1:0] s0_nvar;
  logic        [NVAR_EXP_W-1:0] s0_nvar_exp;
  side_t                        s0_side;

  // Each square takes its two operands from two copies of the estimate,
  // apart from the cross products, so that no estimate register drives a
  // whole square.
  est_sample_t power_h_i[2];
  est_sample_t power_h_q[2];

  for (genvar copy = 0; copy < 2; copy++) begin : g_power_estimate
    est_sample_t h_i;
    est_sample_t h_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (take) begin
        h_i <= in.h_i;
        h_q <= in.h_q;
      end
    end

    assign power_h_i[copy] = h_i;
    assign power_h_q[copy] = h_q;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s0_h_i      <= in.h_i;
      s0_h_q      <= in.h_q;
      s0_i        <= in.i;
      s0_q        <= in.q;
      s0_nvar     <= in.nvar;
      s0_nvar_exp <= in.nvar_exp;
      s0_side     <= '{cls: in.cls, span: in.span, first: in.first, last: in.last, desc: in.desc};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: power, cross products, preamble rounding
  // ---------------------------------------------------------------------------
  logic        [   POWER_W-1:0] s1_power;
  cross_t                       s1_cross_ii;
  cross_t                       s1_cross_qq;
  cross_t                       s1_cross_qi;
  cross_t                       s1_cross_iq;
  logic        [    NVAR_W-1:0] s1_nvar;
  logic        [NVAR_EXP_W-1:0] s1_nvar_exp;
  out_sample_t                  s1_raw_i;
  out_sample_t                  s1_raw_q;
  side_t                        s1_side;

  // The products, the check and the reciprocal load in every clock, because
  // the next stage reads them only in the clock after a valid load.
  always_ff @(posedge clk) begin
    s1_power    <= POWER_W'(power_h_i[0] * power_h_i[1]) + POWER_W'(power_h_q[0] * power_h_q[1]);
    s1_cross_ii <= CROSS_W'(s0_i * s0_h_i);
    s1_cross_qq <= CROSS_W'(s0_q * s0_h_q);
    s1_cross_qi <= CROSS_W'(s0_q * s0_h_i);
    s1_cross_iq <= CROSS_W'(s0_i * s0_h_q);
  end

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      s1_nvar     <= s0_nvar;
      s1_nvar_exp <= s0_nvar_exp;
      s1_raw_i    <= round_quarter(s0_i);
      s1_raw_q    <= round_quarter(s0_q);
      s1_side     <= s0_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalization and logarithms
  // ---------------------------------------------------------------------------
  logic [       MSB_W-1:0] power_msb;
  logic [     POWER_W-1:0] power_aligned;
  logic [SEED_INDEX_W-1:0] power_fraction;
  logic [SEED_INDEX_W-1:0] nvar_fraction;
  logic [       MSB_W-1:0] nvar_msb;
  logic [ LOG_TABLE_W-1:0] power_log_fraction;
  logic [ LOG_TABLE_W-1:0] nvar_log_fraction;
  log_t                    power_log;
  log_t                    nvar_log;

  assign power_msb      = leading_one(s1_power);
  assign power_aligned  = s1_power << (MSB_W'(POWER_W - 1) - power_msb);
  assign power_fraction = fraction_bits(s1_power, power_msb);
  assign nvar_msb       = leading_one(POWER_W'(s1_nvar));
  assign nvar_fraction  = fraction_bits(POWER_W'(s1_nvar), nvar_msb);

  cpd_eq_log_rom u_power_log (
      .index(power_fraction),
      .value(power_log_fraction)
  );

  cpd_eq_log_rom u_nvar_log (
      .index(nvar_fraction),
      .value(nvar_log_fraction)
  );

  assign power_log = log_t'({power_msb, LOG_FRAC_W'(0)}) + log_t'(power_log_fraction);
  assign nvar_log  = log_t'({nvar_msb, LOG_FRAC_W'(0)}) + log_t'(nvar_log_fraction) +
                     log_t'({s1_nvar_exp, LOG_FRAC_W'(0)});

  logic        [MANT_W-1:0] s2_mant;
  logic        [ MSB_W-1:0] s2_msb;
  log_t                     s2_log_ratio;
  logic                     s2_zero;
  logic                     s2_noise_zero;
  cross_t                   s2_cross_i;
  cross_t                   s2_cross_q;
  out_sample_t              s2_raw_i;
  out_sample_t              s2_raw_q;
  side_t                    s2_side;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      s2_mant       <= MANT_W'(power_aligned >> (POWER_W - MANT_W));
      s2_msb        <= power_msb;
      s2_log_ratio  <= power_log - nvar_log;
      s2_zero       <= (s1_power == '0);
      s2_noise_zero <= (s1_nvar == '0);
      s2_cross_i    <= s1_cross_ii + s1_cross_qq;
      s2_cross_q    <= s1_cross_qi - s1_cross_iq;
      s2_raw_i      <= s1_raw_i;
      s2_raw_q      <= s1_raw_q;
      s2_side       <= s1_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: reciprocal seed and weight
  // ---------------------------------------------------------------------------
  logic        [    RECIP_W-1:0] seed;
  logic signed [LOG_W+DB_FRAC:0] weight_scaled;
  logic signed [        LOG_W:0] weight_raw;
  logic        [   WEIGHT_W-1:0] weight;

  cpd_eq_recip_rom u_seed (
      .index(s2_mant[MANT_W-2-:SEED_INDEX_W]),
      .value(seed)
  );

  assign weight_scaled = (LOG_W + DB_FRAC + 1)'(s2_log_ratio) * (LOG_W + DB_FRAC + 1)'(DB_SCALE) +
                         (LOG_W + DB_FRAC + 1)'(1 << (DB_FRAC - 1));
  assign weight_raw = (LOG_W + 1)'(weight_scaled >>> DB_FRAC);

  always_comb begin
    // A noise variance of 0 means no measurement yet, so the cell is an erasure
    if (s2_zero || s2_noise_zero) begin
      weight = '0;
    end else if (weight_raw > (LOG_W + 1)'(255)) begin
      weight = 8'd255;
    end else if (weight_raw < 0) begin
      weight = '0;
    end else begin
      weight = WEIGHT_W'(weight_raw);
    end
  end

  logic        [2*RECIP_FRAC:0] s3_check;
  logic        [   RECIP_W-1:0] s3_seed;
  logic        [     MSB_W-1:0] s3_msb;
  logic                         s3_zero;
  logic        [  WEIGHT_W-1:0] s3_weight;
  logic                         s3_erased;
  cross_t                       s3_cross_i;
  cross_t                       s3_cross_q;
  out_sample_t                  s3_raw_i;
  out_sample_t                  s3_raw_q;
  side_t                        s3_side;

  always_ff @(posedge clk) begin
    s3_check <= s2_mant * seed;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      s3_seed    <= seed;
      s3_msb     <= s2_msb;
      s3_zero    <= s2_zero;
      s3_weight  <= weight;
      s3_erased  <= s2_noise_zero;
      s3_cross_i <= s2_cross_i;
      s3_cross_q <= s2_cross_q;
      s3_raw_i   <= s2_raw_i;
      s3_raw_q   <= s2_raw_q;
      s3_side    <= s2_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: Newton step
  // ---------------------------------------------------------------------------
  // The correction 2 - m s, rounded to 17 fraction bits, is the inverted middle
  // bits of the check plus one unless its low bits pass the rounding point, so
  // the step is one product sum and no subtraction waits in front of the
  // multiplier. Only a zero mantissa wraps differently, and its cell is zeroed.
  logic [  RECIP_W-1:0] check_inverted;
  logic                 check_round;
  logic [2*RECIP_W-1:0] refined_wide;

  assign check_inverted = ~s3_check[2*RECIP_FRAC:RECIP_FRAC];
  assign check_round = s3_check[RECIP_FRAC-1:0] <= RECIP_FRAC'(1 << (RECIP_FRAC - 1));
  assign refined_wide = s3_seed * check_inverted + (check_round ? (2 * RECIP_W)'(s3_seed) : '0) +
                        (2 * RECIP_W)'(1 << (RECIP_FRAC - 1));

  logic        [ RECIP_W-1:0] s4_recip       [2];
  logic        [   MSB_W-1:0] s4_msb;
  logic                       s4_zero;
  logic        [WEIGHT_W-1:0] s4_weight;
  logic                       s4_erased;
  cross_t                     s4_cross_i;
  cross_t                     s4_cross_q;
  out_sample_t                s4_raw_i;
  out_sample_t                s4_raw_q;
  side_t                      s4_side;

  // One copy of the reciprocal per product, I first
  for (genvar part = 0; part < 2; part++) begin : g_recip
    logic [RECIP_W-1:0] recip;

    (* keep *)
    always_ff @(posedge clk) begin
      recip <= RECIP_W'(refined_wide >> RECIP_FRAC);
    end

    assign s4_recip[part] = recip;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      s4_msb     <= s3_msb;
      s4_zero    <= s3_zero;
      s4_weight  <= s3_weight;
      s4_erased  <= s3_erased;
      s4_cross_i <= s3_cross_i;
      s4_cross_q <= s3_cross_q;
      s4_raw_i   <= s3_raw_i;
      s4_raw_q   <= s3_raw_q;
      s4_side    <= s3_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: equalized products
  // ---------------------------------------------------------------------------
  // Each product is registered as two partial products, split at RECIP_SPLIT
  // of the reciprocal, and summed in stage 6. The reciprocal is never
  // negative, so a product has the sign of its cross term unless the
  // reciprocal is zero.
  partial_t                   s5_upper      [2];
  partial_t                   s5_lower      [2];
  logic                       s5_negative_i;
  logic                       s5_negative_q;
  logic        [ SHIFT_W-1:0] s5_shift;
  logic                       s5_zero;
  logic        [WEIGHT_W-1:0] s5_weight;
  logic                       s5_erased;
  out_sample_t                s5_raw_i;
  out_sample_t                s5_raw_q;
  side_t                      s5_side;

  always_ff @(posedge clk) begin
    s5_upper[0] <= s4_cross_i * $signed({1'b0, s4_recip[0][RECIP_W-1:RECIP_SPLIT]});
    s5_lower[0] <= s4_cross_i * $signed({1'b0, s4_recip[0][RECIP_SPLIT-1:0]});
    s5_upper[1] <= s4_cross_q * $signed({1'b0, s4_recip[1][RECIP_W-1:RECIP_SPLIT]});
    s5_lower[1] <= s4_cross_q * $signed({1'b0, s4_recip[1][RECIP_SPLIT-1:0]});
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      s5_negative_i <= (s4_cross_i < 0) && (s4_recip[0] != '0);
      s5_negative_q <= (s4_cross_q < 0) && (s4_recip[1] != '0);
      s5_shift      <= SHIFT_W'(s4_msb) + SHIFT_W'(SHIFT_BASE);
      s5_zero       <= s4_zero;
      s5_weight     <= s4_weight;
      s5_erased     <= s4_erased;
      s5_raw_i      <= s4_raw_i;
      s5_raw_q      <= s4_raw_q;
      s5_side       <= s4_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rounding bias
  // ---------------------------------------------------------------------------
  magnitude_t                 s6_biased_i;
  magnitude_t                 s6_biased_q;
  logic                       s6_negative_i;
  logic                       s6_negative_q;
  logic        [ SHIFT_W-1:0] s6_shift;
  logic                       s6_zero;
  logic        [WEIGHT_W-1:0] s6_weight;
  logic                       s6_erased;
  out_sample_t                s6_raw_i;
  out_sample_t                s6_raw_q;
  side_t                      s6_side;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      s6_biased_i   <= biased_magnitude(s5_upper[0], s5_lower[0], s5_negative_i, s5_shift);
      s6_biased_q   <= biased_magnitude(s5_upper[1], s5_lower[1], s5_negative_q, s5_shift);
      s6_negative_i <= s5_negative_i;
      s6_negative_q <= s5_negative_q;
      s6_shift      <= s5_shift;
      s6_zero       <= s5_zero;
      s6_weight     <= s5_weight;
      s6_erased     <= s5_erased;
      s6_raw_i      <= s5_raw_i;
      s6_raw_q      <= s5_raw_q;
      s6_side       <= s5_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: shift, saturation, preamble selection
  // ---------------------------------------------------------------------------
  result_t s7_result;

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      s7_result.side   <= s6_side;
      s7_result.erased <= s6_erased && !s6_side.desc.preamble;
      if (s6_side.desc.preamble) begin
        s7_result.i      <= s6_raw_i;
        s7_result.q      <= s6_raw_q;
        s7_result.weight <= WEIGHT_W'(s6_side.desc.exponent);
      end else if (s6_zero) begin
        s7_result.i      <= '0;
        s7_result.q      <= '0;
        s7_result.weight <= '0;
      end else begin
        s7_result.i      <= scale_product(s6_biased_i, s6_negative_i, s6_shift);
        s7_result.q      <= scale_product(s6_biased_q, s6_negative_q, s6_shift);
        s7_result.weight <= s6_weight;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[PIPE_STAGES-2:0], take};
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  result_t head;
  logic    pop;

  assign pop = out.valid && out.ready;

  cpd_eq_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(result_t))
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_valid[PIPE_STAGES-1]),
      .push_data(s7_result),
      .pop      (pop),
      .pop_data (head),
      .count    (fifo_count)
  );

  assign out.valid  = (fifo_count != '0);
  assign out.i      = head.i;
  assign out.q      = head.q;
  assign out.weight = head.weight;
  assign out.erased = head.erased;
  assign out.cls    = head.side.cls;
  assign out.span   = head.side.span;
  assign out.first  = head.side.first;
  assign out.last   = head.side.last;
  assign out.desc   = head.side.desc;

endmodule
