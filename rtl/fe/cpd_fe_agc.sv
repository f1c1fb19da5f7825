// =============================================================================
// cpd_fe_agc.sv : digital AGC on the elementary-rate output
// =============================================================================

module cpd_fe_agc
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    in_valid,
    input interp_t in_i,
    input interp_t in_q,

    input logic                manual,
    input logic                gi128,
    input logic [TIMING_W-1:0] man_timing,
    input logic                freeze,
    input logic                override,
    input logic [SHIFT4_W-1:0] shift,
    input logic [  GAIN_W-1:0] gain_value,
    input logic [  GAIN_W-1:0] target,

    output logic                      out_valid,
    output elem_sample_t              out_i,
    output elem_sample_t              out_q,
    output logic                      clip,
    output logic         [GAIN_W-1:0] gain,
    output logic                      settled
);

  localparam int unsigned PRODUCT_W = INTERP_W + GAIN_W + 1;
  localparam int unsigned SQUARE_W = 2 * ELEM_W;
  localparam int unsigned ERROR_W = POWER_SUM_W + 2;
  localparam int unsigned SCALED_W = ERROR_W + AGC_ERR_FRAC;
  localparam int unsigned LIMIT_W = POWER_SUM_W + 2;
  localparam int unsigned STEP_PROD_W = GAIN_W + 1 + AGC_ERR_W;
  localparam int unsigned NSH_W = 5;
  localparam int unsigned BLOCK_SUM_W = POWER_SUM_W + 1 + BLOCK_LOG2;
  localparam int unsigned OVER_TOP = PRODUCT_W - OUT_SHIFT;  // above any rounded value
  localparam int unsigned OVER_W = OVER_TOP - ELEM_W + 2;  // output sign and the bits above
  localparam int unsigned GEAR_W = AGC_GEAR_LOG2 + AGC_GEARS_LOG2 + 1;

  localparam int unsigned CLAMP_LIFT = AGC_ERR_W - 1 - AGC_ERR_FRAC;

  localparam logic [TIMING_W-1:0] PERIOD_LAST_64 = TIMING_W'(FFT_N + NG_1_64 - 1);
  localparam logic [TIMING_W-1:0] PERIOD_LAST_128 = TIMING_W'(FFT_N + NG_1_128 - 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [AGC_ERR_W-1:0] norm_t;
  typedef logic signed [STEP_PROD_W-1:0] step_prod_t;
  typedef logic [AGC_ACC_W-1:0] agc_acc_t;
  typedef logic signed [AGC_ACC_W+1:0] agc_sum_t;
  typedef logic signed [INTERP_W-1:0] left_t;
  typedef logic signed [GAIN_W:0] right_t;

  localparam norm_t NORM_MIN = norm_t'(-(2 ** (AGC_ERR_W - 1)));
  localparam agc_sum_t ACC_FLOOR = agc_sum_t'(2 ** AGC_FRAC);
  localparam agc_sum_t ACC_CEILING = agc_sum_t'({AGC_ACC_W{1'b1}});

  // A part clips when its rounded value has bits above the output sign that
  // differ from it. The compare is left to the next stage to keep it off the
  // multiplier path.
  function automatic logic uniform(input logic [OVER_W-1:0] bits);
    return (bits == '0) || (bits == '1);
  endfunction

  agc_acc_t                       acc;
  logic         [     GAIN_W-1:0] loop_gain;
  logic         [POWER_SUM_W-1:0] target_square;
  logic         [      NSH_W-1:0] norm_shift;
  logic         [    LIMIT_W-1:0] power_limit;

  logic         [   TIMING_W-1:0] window_count;
  logic                           window_start;
  logic                           use_loop;
  logic         [     GAIN_W-1:0] hold_gain;

  product_t                       loop_product_i;
  product_t                       loop_product_q;
  wide_t                          loop_rounded_i;
  wide_t                          loop_rounded_q;
  wide_t                          hold_rounded_i;
  wide_t                          hold_rounded_q;

  logic                           level_valid;
  logic                           level_use_loop;
  logic         [     GAIN_W-1:0] level_gain;
  elem_sample_t                   loop_i;
  elem_sample_t                   loop_q;
  elem_sample_t                   hold_i;
  elem_sample_t                   hold_q;
  logic         [     OVER_W-1:0] loop_over_i;
  logic         [     OVER_W-1:0] loop_over_q;
  logic         [     OVER_W-1:0] hold_over_i;
  logic         [     OVER_W-1:0] hold_over_q;
  logic         [     OVER_W-1:0] level_over_i;
  logic         [     OVER_W-1:0] level_over_q;

  square_t                        square_i;
  square_t                        square_q;
  logic         [  POWER_SUM_W:0] power_sum;
  logic         [     GAIN_W-1:0] error_gain;
  error_t                         error;
  logic                           error_low;
  logic         [  POWER_SUM_W:0] power;
  norm_t                          scaled;
  norm_t                          norm;

  logic                           step_valid;
  step_prod_t                     step_full;
  step_prod_t                     step_prod;
  agc_sum_t                       acc_sum;
  logic         [     GEAR_W-1:0] gear_count;
  logic         [   SHIFT4_W-1:0] gear_shift;
  logic         [   SHIFT4_W-1:0] step_shift;

  product_t                       hold_product_i;
  product_t                       hold_product_q;

  logic         [ BLOCK_LOG2-1:0] block_count;
  logic         [BLOCK_SUM_W-1:0] block_sum;
  logic         [BLOCK_SUM_W-1:0] block_total;
  logic         [BLOCK_SUM_W-1:0] block_mean;
  logic         [BLOCK_SUM_W-1:0] target_block;

  // ---------------------------------------------------------------------------
  // Target power, normalization shift and clamp limit
  // ---------------------------------------------------------------------------

  // The normalized error falls below its negative bound exactly when the power
  // exceeds T^2 + 2^(h+3). T^2 is below 2^(h+2), so the sum is an OR. The
  // positive bound is never reached, because the error never exceeds T^2.
  always_ff @(posedge clk) begin
    target_square <= target * target;
    norm_shift    <= '0;
    power_limit   <= LIMIT_W'(target * target) | (LIMIT_W'(1) << CLAMP_LIFT);
    for (int bit_index = 1; bit_index < GAIN_W; bit_index++) begin
      if (target[bit_index]) begin
        norm_shift  <= NSH_W'(2 * bit_index);
        power_limit <= LIMIT_W'(target * target) | (LIMIT_W'(1) << (2 * bit_index + CLAMP_LIFT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop gain and manual window starts
  // ---------------------------------------------------------------------------
  assign loop_gain    = override ? gain_value : acc[AGC_ACC_W-1-:GAIN_W];
  assign gain         = manual ? hold_gain : loop_gain;

  // In manual mode the output keeps one gain from one FFT window start to the
  // next. The output that starts a window takes the loop product, whose gain
  // is the one being held from there on.
  assign window_start = (window_count == '0);
  assign use_loop     = !manual || window_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_count <= man_timing;
      hold_gain    <= gain_value;
    end else if (in_valid) begin
      if (window_start) begin
        window_count <= gi128 ? PERIOD_LAST_128 : PERIOD_LAST_64;
        hold_gain    <= loop_gain;
      end else begin
        window_count <= window_count - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop and held-gain products
  // ---------------------------------------------------------------------------
  assign loop_product_i = left_t'(in_i) * right_t'($signed({1'b0, loop_gain}));
  assign loop_product_q = left_t'(in_q) * right_t'($signed({1'b0, loop_gain}));
  assign loop_rounded_i = round_shift(wide_t'(loop_product_i), OUT_SHIFT);
  assign loop_rounded_q = round_shift(wide_t'(loop_product_q), OUT_SHIFT);

  assign hold_product_i = left_t'(in_i) * right_t'($signed({1'b0, hold_gain}));
  assign hold_product_q = left_t'(in_q) * right_t'($signed({1'b0, hold_gain}));
  assign hold_rounded_i = round_shift(wide_t'(hold_product_i), OUT_SHIFT);
  assign hold_rounded_q = round_shift(wide_t'(hold_product_q), OUT_SHIFT);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      level_use_loop <= use_loop;
      level_gain     <= loop_gain;
      loop_i         <= saturate(loop_rounded_i);
      loop_q         <= saturate(loop_rounded_q);
      loop_over_i    <= loop_rounded_i[OVER_TOP-:OVER_W];
      loop_over_q    <= loop_rounded_q[OVER_TOP-:OVER_W];
      hold_i         <= saturate(hold_rounded_i);
      hold_q         <= saturate(hold_rounded_q);
      hold_over_i    <= hold_rounded_i[OVER_TOP-:OVER_W];
      hold_over_q    <= hold_rounded_q[OVER_TOP-:OVER_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Output and power error
  // ---------------------------------------------------------------------------

  // The loop closes in four clocks. The squares are taken from the loop
  // product while the output moves to its register, which frees a clock for
  // the step multiply. They have multipliers of their own, because a shared
  // 22 x 17 pair with its operand select does not close this stage.
  assign square_i     = loop_i * loop_i;
  assign square_q     = loop_q * loop_q;
  assign power_sum    = {1'b0, square_i[POWER_SUM_W-1:0]} + {1'b0, square_q[POWER_SUM_W-1:0]};
  assign level_over_i = level_use_loop ? loop_over_i : hold_over_i;
  assign level_over_q = level_use_loop ? loop_over_q : hold_over_q;

  always_ff @(posedge clk) begin
    if (level_valid) begin
      out_i      <= level_use_loop ? loop_i : hold_i;
      out_q      <= level_use_loop ? loop_q : hold_q;
      error_gain <= level_gain;
      error      <= error_t'({1'b0, target_square}) - error_t'({1'b0, power_sum});
      error_low  <= LIMIT_W'(power_sum) > power_limit;
      power      <= power_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop step and update
  // ---------------------------------------------------------------------------

  // Only the low bits of the shifted error reach the multiplier, because the
  // clamp was decided from the power in the stage before.
  assign scaled    = norm_t'((scaled_t'(error) <<< AGC_ERR_FRAC) >>> norm_shift);
  assign norm      = error_low ? NORM_MIN : scaled;
  assign step_full = left_t'($signed({1'b0, error_gain})) * right_t'(norm);

  always_ff @(posedge clk) begin
    if (out_valid) begin
      step_prod <= step_full;
    end
  end

  // ---------------------------------------------------------------------------
  // Gear
  // ---------------------------------------------------------------------------

  // The count saturates at its top bit, which ends the gears after the first
  // four blocks of updates in the run. The shift is registered with the step
  // product to keep the compare off the accumulator path.
  assign gear_shift = SHIFT4_W'(AGC_GEAR_SHIFT)
                    + SHIFT4_W'(AGC_GEAR_STEP) * SHIFT4_W'(gear_count[GEAR_W-2:AGC_GEAR_LOG2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear_count <= '0;
    end else if (step_valid && !gear_count[GEAR_W-1]) begin
      gear_count <= gear_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      if (!gear_count[GEAR_W-1] && (shift > gear_shift)) begin
        step_shift <= gear_shift;
      end else begin
        step_shift <= shift;
      end
    end
  end

  assign acc_sum = agc_sum_t'({2'b00, acc}) + (agc_sum_t'(step_prod) >>> step_shift);

  always_ff @(posedge clk) begin
    if (!rst_n || override) begin
      acc <= agc_acc_t'(gain_value) << AGC_FRAC;
    end else if (step_valid && !freeze) begin
      if (acc_sum < ACC_FLOOR) begin
        acc <= agc_acc_t'(ACC_FLOOR);
      end else if (acc_sum > ACC_CEILING) begin
        acc <= agc_acc_t'(ACC_CEILING);
      end else begin
        acc <= agc_acc_t'(acc_sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settle check over blocks of 2^BLOCK_LOG2 outputs
  // ---------------------------------------------------------------------------
  assign target_block = BLOCK_SUM_W'(target_square);
  assign block_total  = block_sum + BLOCK_SUM_W'(power);
  assign block_mean   = block_total >> BLOCK_LOG2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_count <= '0;
      block_sum   <= '0;
      settled     <= 1'b0;
    end else if (step_valid) begin
      block_count <= block_count + 1'b1;
      if (block_count == '1) begin
        block_sum <= '0;
        settled   <= (block_mean >= target_block - (target_block >> 2))
                  && (block_mean <= target_block + (target_block >> 2));
      end else begin
        block_sum <= block_total;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
      out_valid   <= 1'b0;
      step_valid  <= 1'b0;
      clip        <= 1'b0;
    end else begin
      level_valid <= in_valid;
      out_valid   <= level_valid;
      step_valid  <= out_valid;
      clip        <= level_valid && (!uniform(level_over_i) || !uniform(level_over_q));
    end
  end

endmodule
