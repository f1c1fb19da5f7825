// =============================================================================
// cpd_fe_pkg.sv : front-end word formats and constants
// =============================================================================

package cpd_fe_pkg;

  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sample word
  // ---------------------------------------------------------------------------
  localparam int unsigned FE_W = 16;  // input * 8, one bit of headroom
  localparam int unsigned IN_SHIFT = 3;
  localparam int unsigned WIDE_W = 48;  // saturation and rounding operand

  typedef logic signed [FE_W-1:0] fe_sample_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // ---------------------------------------------------------------------------
  // DC and IQ loops
  // ---------------------------------------------------------------------------
  localparam int unsigned DC_FRAC = 24;
  localparam int unsigned DC_ACC_W = FE_W + DC_FRAC;
  localparam int unsigned DC_SHIFT_BASE = 8;  // last gear dc_shift + 8
  localparam int unsigned DC_GEAR_LAST = 23;
  localparam int unsigned DC_GEAR_TAKEN = 13;  // correction takes the estimate from sample 2^13
  localparam int unsigned DC_AGE_W = 5;  // age q of the latched correction, 0 to 23
  localparam int unsigned DC_COUNT_W = DC_GEAR_LAST + 1;
  localparam logic [DC_COUNT_W-1:0] DC_COUNT_MAX = DC_COUNT_W'(1) << DC_GEAR_LAST;
  localparam int unsigned DC_MEAN_LIFT = 10;  // input mean, gain 2^-14
  localparam int unsigned DC_Q_W = 20;  // report ratio, signed
  localparam int unsigned DC_Q_FRAC = 16;
  localparam int unsigned DC_STEP_SHIFT = 8;  // ratio product to 2^-8 LSB
  localparam int unsigned DC_STEP_LIFT = DC_FRAC - DC_STEP_SHIFT;
  localparam int unsigned DC_POWER_MIN_LOG2 = 22;  // smallest usable |V|^2
  localparam int unsigned DC_OFFSET_W = 24;  // report step offset K0 and pilot estimate, 2^-8 LSB
  localparam int unsigned DC_DIFF_W = FE_W + 1;  // M - D at the apply sample
  localparam int unsigned DC_REPORT_LEAD = 4;  // symbols from report to apply
  localparam int unsigned DC_REPORT_LEAD_2D = 8;
  localparam int unsigned IQ_W = 16;  // Q1.15 gain and phase corrections
  localparam int unsigned IQ_FRAC = 23;
  localparam int unsigned IQ_ACC_W = IQ_W + IQ_FRAC;
  localparam int unsigned IQ_ERR_W = 2 * FE_W;
  localparam int unsigned SHIFT4_W = 4;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  localparam int unsigned PHASE_USED_W = 18;  // phase bits into the sine path
  localparam int unsigned QUAD_W = 2;
  localparam int unsigned SINE_ADDR_W = 8;
  localparam int unsigned FINE_W = 8;
  localparam int unsigned SINE_W = 16;
  localparam int unsigned TRIG_W = 18;  // signed cosine and sine, 2^16 = 1
  localparam int unsigned DELTA_W = 24;  // fine phase times PI_Q
  localparam int unsigned PI_Q_W = 17;
  localparam int unsigned TAYLOR_SHIFT = 31;
  localparam int unsigned MIX_SHIFT = 16;

  localparam logic [PI_Q_W-1:0] PI_Q = 17'd51472;  // round(pi * 2^14)

  typedef logic signed [TRIG_W-1:0] trig_t;

  // ---------------------------------------------------------------------------
  // Farrow resampler
  // ---------------------------------------------------------------------------
  localparam int unsigned TAPS = 8;
  localparam int unsigned HALF_TAPS = TAPS / 2;
  localparam int unsigned BRANCHES = 4;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned COEF_FRAC = 16;
  localparam int unsigned PAIR_W = FE_W + 1;
  localparam int unsigned BRANCH_W = 22;
  localparam int unsigned BRANCH_FRAC = 4;
  localparam int unsigned BRANCH_SHIFT = COEF_FRAC - BRANCH_FRAC;
  localparam int unsigned MU_W = 16;
  localparam int unsigned POWER_W = 18;  // mu' powers, 2^16 = 1
  localparam int unsigned POWER_SHIFT = 16;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned INTERP_W = 22;
  localparam int unsigned INTERP_FRAC = BRANCH_FRAC;
  localparam int unsigned WAIT_W = STEP_W - STEP_FRAC + 1;
  localparam int unsigned NCO_LEAD = 16;  // input samples from an output's base to its word
  localparam int unsigned INPUT_INDEX_W = 16;  // input-sample index near an apply point

  typedef logic [INPUT_INDEX_W-1:0] input_index_t;

  localparam logic [STEP_W-1:0] STEP_NOM_8 = 32'h2000_0000;  // 2.0
  localparam logic [STEP_W-1:0] STEP_NOM_6 = 32'd715827883;  // 8/3, rounded
  localparam logic [STEP_W-1:0] STEP_MIN = 32'h1000_0000;  // 1.0

  typedef logic signed [INTERP_W-1:0] interp_t;

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  localparam int unsigned GAIN_W = 16;  // Q4.12
  localparam int unsigned GAIN_FRAC = 12;
  localparam int unsigned AGC_FRAC = 16;  // accumulator bits below the gain
  localparam int unsigned AGC_ACC_W = GAIN_W + AGC_FRAC;
  localparam int unsigned OUT_SHIFT = INTERP_FRAC + GAIN_FRAC;
  localparam int unsigned POWER_SUM_W = 2 * ELEM_W;
  localparam int unsigned AGC_ERR_W = 16;  // normalized error, Q3.12
  localparam int unsigned AGC_ERR_FRAC = 12;
  localparam int unsigned BLOCK_LOG2 = 10;  // settle check block, outputs
  localparam int unsigned AGC_GEAR_SHIFT = 4;  // shift of the first gear
  localparam int unsigned AGC_GEAR_STEP = 2;  // shift added per gear
  localparam int unsigned AGC_GEAR_LOG2 = 10;  // outputs per gear
  localparam int unsigned AGC_GEARS_LOG2 = 2;  // four gears

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic fe_sample_t saturate(input wide_t value);
    if (value > wide_t'(2 ** (FE_W - 1) - 1)) begin
      return fe_sample_t'(2 ** (FE_W - 1) - 1);
    end
    if (value < -wide_t'(2 ** (FE_W - 1))) begin
      return fe_sample_t'(-(2 ** (FE_W - 1)));
    end
    return fe_sample_t'(value);
  endfunction

  // Round half up, then drop the shifted bits
  function automatic wide_t round_shift(input wide_t value, input int unsigned shift);
    return (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

endpackage
