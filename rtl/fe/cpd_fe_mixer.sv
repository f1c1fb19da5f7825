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
    input fe_sample_t early_i,
    input logic       in_valid,
    input fe_sample_t in_q,
    input trig_t      cosine,
    input trig_t      sine,

    output logic       out_valid,
    output fe_sample_t out_i,
    output fe_sample_t out_q
);

  localparam int unsigned PRODUCT_W = FE_W + TRIG_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic       product_valid;
  product_t   i_cos;
  product_t   q_sin;
  product_t   q_cos;
  product_t   i_sin;

  // The in-phase part arrives a clock before the quadrature part, so two
  // multipliers serve both. Samples are at least four clocks apart.
  fe_sample_t sample;
  trig_t      first_trig;
  trig_t      second_trig;
  product_t   first_product;
  product_t   second_product;

  assign sample         = early_valid ? early_i : in_q;
  assign first_trig     = early_valid ? cosine : sine;
  assign second_trig    = early_valid ? sine : cosine;
  assign first_product  = sample * first_trig;
  assign second_product = sample * second_trig;

  always_ff @(posedge clk) begin
    if (early_valid) begin
      i_cos <= first_product;
      i_sin <= second_product;
    end
    if (in_valid) begin
      q_sin <= first_product;
      q_cos <= second_product;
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
