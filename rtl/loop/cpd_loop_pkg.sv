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

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Clocks from a last pilot beat to cpe_valid with every slot in use. The
  // release wait at the top and the bound checker read it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CPE_LATENCY = 2 + GROUPS + 3 + 2 + ATAN_STEPS + 1;
  /* verilator lint_on UNUSEDPARAM */

endpackage
