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
    output logic                      settled,
    output logic                      geared
);

  localparam int unsigned PRODUCT_W = INTERP_W + GAIN_W + 1;
  localparam int unsigned SQUARE_W = 2 * ELEM_W;
  localparam int unsigned ERROR_W = POWER_SUM_W + 2;
  localparam int unsigned SCALED_W = ERROR_W + AGC_ERR_FRAC;
  localparam int unsigned STEP_PROD_W = GAIN_W + 1 + AGC_ERR_W;
  localparam int unsigned NSH_W = 5;
  localparam int unsigned BLOCK_SUM_W = POWER_SUM_W + 1 + BLOCK_LOG2;
  localparam int unsigned OVER_TOP = PRODUCT_W - OUT_SHIFT;  // above any rounded value
  localparam int unsigned OVER_W = OVER_TOP - ELEM_W + 2;  // output sign and the bits above
  localparam int unsigned GEAR_W = AGC_GEAR_LOG2 + AGC_GEARS_LOG2 + 1;
  localparam int unsigned OPERANDS = 4;  // multiplier inputs, one select copy each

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

  localparam scaled_t NORM_MIN = -scaled_t'(2 ** (AGC_ERR_W - 1));
  localparam agc_sum_t ACC_FLOOR = agc_sum_t'(2 ** AGC_FRAC);
  localparam agc_sum_t ACC_CEILING = agc_sum_t'({AGC_ACC_W{1'b1}});

  // A part clips when its rounded value has bits above the output sign that
  // differ from it. The compare is left to the next stage to keep it off the
  // multiplier path.
  function automatic logic uniform(input logic [OVER_W-1:0] bits);
    return (bits == '0) || (bits == '1);
  endfunction

  agc_acc_t                       acc;
  logic         [POWER_SUM_W-1:0] target_square;
  logic         [      NSH_W-1:0] norm_shift;
  logic         [  ERROR_W-1:0] under_limit;

  product_t                       product_i;
  product_t                       product_q;
  wide_t                          rounded_i;
  wide_t                          rounded_q;
  elem_sample_t                   limited_i;
  elem_sample_t                   limited_q;

  logic                           level_valid;
  logic         [     GAIN_W-1:0] level_gain;
  elem_sample_t                   level_i;
  elem_sample_t                   level_q;
  logic         [     OVER_W-1:0] level_over_i;
  logic         [     OVER_W-1:0] level_over_q;

  square_t                        square_i;
  square_t                        square_q;
  logic         [  POWER_SUM_W:0] power_sum;
  logic         [     GAIN_W-1:0] error_gain;
  error_t                         error;
  logic         [  POWER_SUM_W:0] power;
  norm_t                          window;
  logic                           error_under;
  norm_t                          norm;

  logic                           step_valid;
  step_prod_t                     step_full;
  step_prod_t                     step_prod;
  agc_sum_t                       acc_sum;
  logic                           acc_low;
  logic                           acc_high;
  logic         [     GEAR_W-1:0] gear_count;
  logic                           gear_on;
  logic                           first_block;
  logic                           gear_fast;
  logic         [   SHIFT4_W-1:0] gear_shift;
  logic         [   SHIFT4_W-1:0] step_shift;

  // Gain and square products take turns on two multipliers. Samples are at
  // least four clocks apart, so in_valid and level_valid never meet. Each
  // operand selects on a register copy of level_valid of its own, because the
  // single flop with all these loads was left as a long buffer chain.
  logic                           operand_select[OPERANDS];
  left_t                          left_i;
  right_t                         right_i;
  left_t                          left_q;
  right_t                         right_q;
  product_t                       shared_i;
  product_t                       shared_q;

  logic         [ BLOCK_LOG2-1:0] block_count;
  logic         [BLOCK_SUM_W-1:0] block_sum;
  logic         [BLOCK_SUM_W-1:0] block_total;
  logic         [BLOCK_SUM_W-1:0] block_mean;
  logic         [BLOCK_SUM_W-1:0] target_block;
  logic                           block_in_band;

  // ---------------------------------------------------------------------------
  // Target power and normalization shift
  // ---------------------------------------------------------------------------
  // The error falls below the normalized range when the power exceeds
  // T^2 + 2^(h+3). T^2 is below 2^(h+2), so the sum is T^2 with bit h + 3 set.
  always_ff @(posedge clk) begin
    target_square <= target * target;
    norm_shift    <= '0;
    under_limit   <= ERROR_W'(target * target) | ERROR_W'(8);
    for (int bit_index = 1; bit_index < GAIN_W; bit_index++) begin
      if (target[bit_index]) begin
        norm_shift  <= NSH_W'(2 * bit_index);
        under_limit <= ERROR_W'(target * target) | (ERROR_W'(1) << (2 * bit_index + 3));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain
  // ---------------------------------------------------------------------------
  // The accumulator holds the preset gain in every clock after one with the
  // override set, so the gain is taken from it alone. This keeps the override
  // and preset ports off the multipliers, and a change reaches the gain a
  // clock later.
  assign gain = acc[AGC_ACC_W-1-:GAIN_W];

  for (genvar operand = 0; operand < OPERANDS; operand++) begin : g_select
    logic level_copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_copy <= 1'b0;
      end else begin
        level_copy <= in_valid;
      end
    end

    assign operand_select[operand] = level_copy;
  end

  assign left_i  = operand_select[0] ? left_t'(level_i) : in_i;
  assign right_i = operand_select[1] ? right_t'(level_i) : $signed({1'b0, gain});
  assign left_q  = operand_select[2] ? left_t'(level_q) : in_q;
  assign right_q = operand_select[3] ? right_t'(level_q) : $signed({1'b0, gain});

  assign shared_i  = left_i * right_i;
  assign shared_q  = left_q * right_q;
  assign product_i = shared_i;
  assign product_q = shared_q;
  assign rounded_i = round_shift(wide_t'(product_i), OUT_SHIFT);
  assign rounded_q = round_shift(wide_t'(product_q), OUT_SHIFT);
  assign limited_i = saturate(rounded_i);
  assign limited_q = saturate(rounded_q);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      level_gain <= gain;
      level_i    <= limited_i;
      level_q    <= limited_q;
      level_over_i <= rounded_i[OVER_TOP-:OVER_W];
      level_over_q <= rounded_q[OVER_TOP-:OVER_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Output and power error
  // ---------------------------------------------------------------------------

  // The gain loop closes in four clocks. The squares are taken from the limited
  // product while it moves to the output register, which frees a clock for the
  // step multiply.
  assign square_i  = square_t'(shared_i);
  assign square_q  = square_t'(shared_q);
  assign power_sum = {1'b0, square_i[POWER_SUM_W-1:0]} + {1'b0, square_q[POWER_SUM_W-1:0]};

  always_ff @(posedge clk) begin
    if (level_valid) begin
      out_i      <= level_i;
      out_q      <= level_q;
      error_gain <= level_gain;
      power      <= power_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop step and update
  // ---------------------------------------------------------------------------

  // The error is formed here from the registered power to keep the subtract
  // off the squares' path. It never reaches the upper clamp, because it is at
  // most T^2, below 2^(h+2). The lower clamp is decided on the power against
  // the registered limit, in parallel with the subtract and the shift, so only
  // the low bits of the shifted error reach the multiplier.
  assign error       = error_t'({1'b0, target_square}) - error_t'({1'b0, power});
  assign window      = norm_t'((scaled_t'(error) <<< AGC_ERR_FRAC) >>> norm_shift);
  assign error_under = ERROR_W'(power) > under_limit;
  assign norm        = error_under ? norm_t'(NORM_MIN) : window;

  // The step product has its own multiplier to keep the normalization shift and
  // clamp off the shared multipliers' paths into the level and error registers.
  assign step_full = left_t'($signed({1'b0, error_gain})) * right_t'(norm);

  always_ff @(posedge clk) begin
    if (out_valid) begin
      step_prod <= step_full;
    end
  end

  // ---------------------------------------------------------------------------
  // Gear
  // ---------------------------------------------------------------------------

  // The count saturates at its top bit, which ends the gears four blocks after
  // they start. An automatic run starts them at its first output. Manual mode
  // starts them after the first block only when that block is unsettled,
  // because the gears modulate the symbols framed while they run. The shift is
  // registered with the step product to keep the compare off the accumulator
  // path.
  assign gear_fast = gear_on && !gear_count[GEAR_W-1];
  assign gear_shift = SHIFT4_W'(AGC_GEAR_SHIFT)
                    + SHIFT4_W'(AGC_GEAR_STEP) * SHIFT4_W'(gear_count[GEAR_W-2:AGC_GEAR_LOG2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear_count <= '0;
    end else if (step_valid && gear_fast) begin
      gear_count <= gear_count + 1'b1;
    end
  end

  // The flag has its own flop rather than manual && gear_on, because the
  // static manual bit can change in a reset clock before gear_on follows it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear_on     <= !manual;
      geared      <= 1'b0;
      first_block <= 1'b1;
    end else if (step_valid && (block_count == '1) && first_block) begin
      first_block <= 1'b0;
      if (manual && !block_in_band && !freeze && !override) begin
        gear_on <= 1'b1;
        geared  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      if (gear_fast && (shift > gear_shift)) begin
        step_shift <= gear_shift;
      end else begin
        step_shift <= shift;
      end
    end
  end

  // The limits are bit tests. The sum is below 2^16 when it is negative or has
  // no bit set from 16 to 32, and above 2^32 - 1 when it is positive with bit 32 set.
  assign acc_sum  = agc_sum_t'({2'b00, acc}) + (agc_sum_t'(step_prod) >>> step_shift);
  assign acc_low  = acc_sum[AGC_ACC_W+1] || (acc_sum[AGC_ACC_W:AGC_FRAC] == '0);
  assign acc_high = !acc_sum[AGC_ACC_W+1] && acc_sum[AGC_ACC_W];

  always_ff @(posedge clk) begin
    if (!rst_n || override) begin
      acc <= agc_acc_t'(gain_value) << AGC_FRAC;
    end else if (step_valid && !freeze) begin
      if (acc_low) begin
        acc <= agc_acc_t'(ACC_FLOOR);
      end else if (acc_high) begin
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
  assign block_in_band = (block_mean >= target_block - (target_block >> 2))
                      && (block_mean <= target_block + (target_block >> 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_count <= '0;
      block_sum   <= '0;
      settled     <= 1'b0;
    end else if (step_valid) begin
      block_count <= block_count + 1'b1;
      if (block_count == '1) begin
        block_sum <= '0;
        settled   <= block_in_band;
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
