// =============================================================================
// cpd_fe_mixer.sv : complex multiply by the NCO conjugate
// =============================================================================

module cpd_fe_mixer
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       early_valid,
    input logic       in_valid,
    input fe_sample_t serial,
    input trig_t      cosine,
    input trig_t      sine,

    output logic       out_valid,
    output fe_sample_t out_i,
    output fe_sample_t out_q
);

  localparam int unsigned PRODUCT_W = FE_W + TRIG_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic     product_valid;
  product_t i_cos;
  product_t q_sin;
  product_t q_cos;
  product_t i_sin;

  // The in-phase part arrives on the serial port a clock before the
  // quadrature part, so two multipliers serve both. Samples are at least four
  // clocks apart. Both operands come straight from registers, because the
  // multiplier alone takes most of the clock at the slow corner.
  product_t cosine_product;
  product_t sine_product;

  assign cosine_product = serial * cosine;
  assign sine_product   = serial * sine;

  always_ff @(posedge clk) begin
    if (early_valid) begin
      i_cos <= cosine_product;
      i_sin <= sine_product;
    end
    if (in_valid) begin
      q_cos <= cosine_product;
      q_sin <= sine_product;
    end
  end

  // Sums, x * exp(-j theta)
  always_ff @(posedge clk) begin
    if (product_valid) begin
      out_i <= saturate(round_shift(wide_t'(i_cos) + wide_t'(q_sin), MIX_SHIFT));
      out_q <= saturate(round_shift(wide_t'(q_cos) - wide_t'(i_sin), MIX_SHIFT));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      out_valid     <= 1'b0;
    end else begin
      product_valid <= in_valid;
      out_valid     <= product_valid;
    end
  end

endmodule
