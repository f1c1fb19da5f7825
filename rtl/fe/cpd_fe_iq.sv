// =============================================================================
// cpd_fe_iq.sv : blind IQ gain and phase imbalance correction
// =============================================================================

module cpd_fe_iq
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input fe_sample_t in_i,
    input fe_sample_t in_q,

    input logic                       freeze,
    input logic                       override,
    input logic        [SHIFT4_W-1:0] shift,
    input logic signed [    IQ_W-1:0] gain_value,
    input logic signed [    IQ_W-1:0] phase_value,

    output logic                   early_valid,
    output fe_sample_t             serial,
    output logic                   out_valid,
    output fe_sample_t             out_i,
    output fe_sample_t             out_q,
    output logic signed [IQ_W-1:0] gain,
    output logic signed [IQ_W-1:0] phase
);

  localparam int unsigned CORR_SHIFT = IQ_W - 1;
  localparam int unsigned SCALE_W = IQ_W + 1;
  localparam int unsigned PROD_W = FE_W + SCALE_W;

  typedef logic signed [IQ_ACC_W-1:0] iq_acc_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [IQ_ERR_W-1:0] error_t;

  localparam iq_acc_t ACC_MAX = {1'b0, {(IQ_ACC_W - 1) {1'b1}}};
  localparam iq_acc_t ACC_MIN = {1'b1, {(IQ_ACC_W - 1) {1'b0}}};

  logic signed [  IQ_ACC_W:0] gain_sum;
  logic signed [  IQ_ACC_W:0] phase_sum;
  logic signed [ SCALE_W-1:0] scale;
  iq_acc_t                    gain_acc;
  iq_acc_t                    phase_acc;
  logic                       product_valid;
  product_t                   product_q;
  product_t                   product_i;
  fe_sample_t                 delayed_i;
  fe_sample_t                 corrected_q;
  logic                       error_valid;
  error_t                     power_diff;
  error_t                     power_iq;
  logic        [SHIFT4_W-1:0] loop_shift;

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  // The accumulators hold the preset values in every clock after one with the
  // override set, so the corrections are taken from them alone. This keeps the
  // override and preset ports off the multipliers, and a change reaches the
  // corrections a clock later.
  assign gain = gain_acc[IQ_ACC_W-1-:IQ_W];
  assign phase = phase_acc[IQ_ACC_W-1-:IQ_W];
  assign early_valid = product_valid;
  // 2^15 + G, written as a bit pattern to keep the adder off the multiplier input
  assign scale = {1'b0, ~gain[IQ_W-1], gain[IQ_W-2:0]};

  // Every multiplier takes its operands straight from registers. The products
  // load in every clock, because they are read only in the clock after
  // in_valid.
  always_ff @(posedge clk) begin
    product_q <= in_q * scale;
    product_i <= in_i * phase;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      delayed_i <= in_i;
    end
  end

  assign corrected_q = saturate(round_shift(wide_t'(product_q) - wide_t'(product_i), CORR_SHIFT));

  always_ff @(posedge clk) begin
    if (product_valid) begin
      out_i <= delayed_i;
      out_q <= corrected_q;
    end
  end

  // Mixer operand, the in-phase part and then the quadrature part. It is a
  // register of its own to keep any select off the mixer multiplier inputs.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      serial <= in_i;
    end else if (product_valid) begin
      serial <= corrected_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimation
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (out_valid) begin
      power_diff <= out_i * out_i - out_q * out_q;
      power_iq   <= out_i * out_q;
    end
  end

  // The loop gain is registered here, so a new setting applies a clock later
  // and the configuration port stays off the accumulator sums.
  always_ff @(posedge clk) begin
    loop_shift <= shift;
  end

  assign gain_sum  = (IQ_ACC_W + 1)'(gain_acc) + ((IQ_ACC_W + 1)'(power_diff) >>> loop_shift);
  assign phase_sum = (IQ_ACC_W + 1)'(phase_acc) + ((IQ_ACC_W + 1)'(power_iq) >>> loop_shift);

  always_ff @(posedge clk) begin
    if (!rst_n || override) begin
      gain_acc  <= iq_acc_t'(gain_value) <<< IQ_FRAC;
      phase_acc <= iq_acc_t'(phase_value) <<< IQ_FRAC;
    end else if (error_valid && !freeze) begin
      gain_acc  <= limit(gain_sum);
      phase_acc <= limit(phase_sum);
    end
  end

  function automatic iq_acc_t limit(input logic signed [IQ_ACC_W:0] value);
    if (value > (IQ_ACC_W + 1)'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < (IQ_ACC_W + 1)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return iq_acc_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      out_valid     <= 1'b0;
      error_valid   <= 1'b0;
    end else begin
      product_valid <= in_valid;
      out_valid     <= product_valid;
      error_valid   <= out_valid;
    end
  end

endmodule
