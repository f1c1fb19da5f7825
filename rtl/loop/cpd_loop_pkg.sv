// =============================================================================
// cpd_loop_pkg.sv : tracking loop widths and constants
// =============================================================================

package cpd_loop_pkg;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Pilot store and rejection scan
  // ---------------------------------------------------------------------------
  localparam int unsigned CP_SLOTS = NUM_CP + 2;
  localparam int unsigned COUNT_W = $clog2(CP_SLOTS + 1);
  localparam int unsigned SLOT_W = $clog2(CP_SLOTS);
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUPS = CP_SLOTS / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Reject a pilot whose power exceeds REJECT_RATIO times the mean of the others
  localparam int unsigned REJECT_RATIO = 4;
  localparam int unsigned RATIO_SHIFT = $clog2(REJECT_RATIO);

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int unsigned VALUE_W = FFT_W + 1;  // pilot after the reference sign
  localparam int unsigned POWER_W = 2 * FFT_W;
  localparam int unsigned TOTAL_W = POWER_W + SLOT_W;
  localparam int unsigned BOUND_W = TOTAL_W + RATIO_SHIFT;
  localparam int unsigned FACTOR_W = COUNT_W;
  localparam int unsigned SCALED_W = POWER_W + FACTOR_W;
  localparam int unsigned GROUP_SUM_W = VALUE_W + $clog2(LANES);
  localparam int unsigned SUM_W = VALUE_W + SLOT_W;

  // ---------------------------------------------------------------------------
  // Arctangent
  // ---------------------------------------------------------------------------
  localparam int unsigned ANGLE_W = 22;  // turns * 2^22
  localparam int unsigned ROTATIONS = 18;
  localparam int unsigned ROTATIONS_PER_CLOCK = 2;
  localparam int unsigned ATAN_STEPS = ROTATIONS / ROTATIONS_PER_CLOCK;
  localparam int unsigned WORK_W = SUM_W + 2;

  localparam int unsigned DEROTATE_LATENCY = 5;  // ramp phase and rotator
  localparam int unsigned ROTATOR_LATENCY = 4;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Drift products, framed value times the conjugate of the frame value
  localparam int unsigned DRIFT_PRODUCT_W = 2 * VALUE_W;
  localparam int unsigned DRIFT_SHIFT = 17;
  localparam int unsigned DRIFT_W = DRIFT_PRODUCT_W - DRIFT_SHIFT;
  localparam int unsigned DRIFT_GROUP_W = DRIFT_W + LANE_W;

  typedef logic signed [DRIFT_PRODUCT_W-1:0] drift_product_t;
  typedef logic signed [DRIFT_W-1:0] drift_t;
  typedef logic signed [DRIFT_GROUP_W-1:0] drift_group_t;

  // Clocks from a last pilot beat to cpe_valid with every slot in use. The
  // release wait at the top and the bound checker read it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CPE_LATENCY = DEROTATE_LATENCY + 2 + GROUPS + 4 + 2 * (2 + ATAN_STEPS)
      + 2 + GROUPS + 1 + ROTATOR_LATENCY + 2 + 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ramp of the framed slope or the coarse timing on every pilot's bin
  // ---------------------------------------------------------------------------
  localparam int unsigned RAMP_GAIN = 39383;  // round(2^26 / 1704)
  localparam int unsigned RAMP_GAIN_W = 34;
  localparam int unsigned TURN_GAP_W = 50;
  localparam int unsigned RAMP_PRODUCT_W = RAMP_GAIN_W + BIN_W;
  localparam int unsigned RAMP_SHIFT = 26;

  // ---------------------------------------------------------------------------
  // Coarse timing from adjacent pilots
  // ---------------------------------------------------------------------------
  localparam int unsigned PILOT_ANGLE_W = 14;  // turns * 2^14
  localparam int unsigned PILOT_PHASE_W = 10;  // turns * 2^10
  localparam int unsigned PILOT_ROTATIONS = 10;
  localparam int unsigned PILOT_NORM_MSB = 17;
  localparam int unsigned PILOT_WORK_W = 21;
  localparam int unsigned PILOT_LATENCY = 7;  // beat register to phase
  localparam int unsigned SPACING_W = 8;
  localparam int unsigned PAIR_SPACING = 224;  // widest pair, in carriers
  localparam int unsigned COARSE_A_W = 24;
  localparam int unsigned COARSE_B_W = 21;

  typedef logic [PILOT_PHASE_W-1:0] pilot_phase_t;
  typedef logic signed [COARSE_A_W-1:0] coarse_a_t;
  typedef logic [COARSE_B_W-1:0] coarse_b_t;

  // ---------------------------------------------------------------------------
  // Carrier and clock loops
  // ---------------------------------------------------------------------------
  localparam int unsigned THETA_W = TRACK_PHASE_W;
  localparam int unsigned CL_ACC_W = 40;  // carrier integrator, 16 fraction bits
  localparam int unsigned CL_FRAC = 16;
  localparam int unsigned CL_P_LIFT = 13;  // theta scaled before the shifts
  localparam int unsigned CL_I_LIFT = 16;
  localparam int unsigned TAU_W = 24;
  localparam int unsigned RHO_W = PHASE_W + 1;
  localparam int unsigned ERROR_W = TRACK_TIMING_W;
  localparam int unsigned SL_ACC_W = 28;  // clock integrator and step correction
  localparam int unsigned SL_RATE_LIFT = 12;  // drift rate into the integrator
  localparam int unsigned SL_POSITION_LIFT = 9;  // window error into the integrator
  localparam int unsigned SL_ERROR_LIFT = 4;  // window error into the step
  localparam int unsigned SHIFT_FIELD_W = 5;
  localparam int unsigned LOCK_COUNT = 4;  // consecutive updates to set or clear a flag
  localparam int unsigned LOCK_COUNT_W = $clog2(LOCK_COUNT + 1);
  localparam int unsigned CARRIER_LSB_W = 12;  // NCO LSBs per carrier

  localparam int signed SLIP_UNIT = 27264;  // one sample of delay, 16 * 1704
  localparam int signed SLIP_THRESHOLD = 20448;  // three quarters of a sample
  localparam int signed CLOCK_ERROR_BOUND = 6816;  // a quarter sample
  localparam int signed CLOCK_RATE_BOUND = 852;
  localparam int signed JUMP_LIMIT = CLOCK_RATE_BOUND;  // a locked loop never sees more
  localparam int signed EARLY_START_LIMIT = 4096;  // drift up to which the carrier starts early
  localparam int signed SETTLE_STEP = 128;  // carrier phase step that ends the pull-in
  localparam int unsigned WALK_MAX = 8;  // samples of one walk slip
  localparam int unsigned POSITION_GAIN_W = 23;
  localparam logic [POSITION_GAIN_W-1:0] POSITION_GAIN_8M = 23'd5041041;  // 2^8 * N / U
  localparam logic [POSITION_GAIN_W-1:0] POSITION_GAIN_6M = 23'd6721389;
  localparam logic [CARRIER_LSB_W-1:0] CARRIER_LSB_8M = 12'd2048;
  localparam logic [CARRIER_LSB_W-1:0] CARRIER_LSB_6M = 12'd1536;
  localparam int unsigned WINDOW_CENTRE = KL1 / 2;

  // ---------------------------------------------------------------------------
  // Tracking pass
  // ---------------------------------------------------------------------------
  localparam int unsigned TRACK_STAGES = 8;

  // Full-rate gain of the first clock update, step LSBs per slope unit * 2^8
  localparam int unsigned FAST_GAIN_W = 12;
  localparam int unsigned FAST_CLOCK_FRAC = 8;
  localparam int unsigned FAST_HOLD = 2;  // updates before the fast step is in force

endpackage
