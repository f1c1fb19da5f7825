// =============================================================================
// cpd_est_rotator.sv : pipelined complex rotation by a phase in turns
// =============================================================================

module cpd_est_rotator
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic        clk,
    input  logic        en,
    input  est_sample_t in_i,
    input  est_sample_t in_q,
    input  phase_t      phase,
    output est_sample_t out_i,
    output est_sample_t out_q
);

  localparam int unsigned RESIDUE_W = 6;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned QUARTER = 256;
  localparam int unsigned DELTA = 25736;  // 2 pi 2^12
  localparam int unsigned DELTA_FRAC = 28;
  localparam int unsigned TURN_W = 21;
  localparam int unsigned FINE_W = SINE_W + DELTA_FRAC + 2;
  localparam int unsigned TURNED_W = EST_W + 1;
  localparam int unsigned MULT_W = EST_W + SINE_W + 1;

  typedef logic signed [SINE_W-1:0] unit_t;
  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic signed [TURNED_W-1:0] turned_t;
  typedef logic signed [MULT_W-1:0] mult_t;

  // Rounds half away from zero with one adder: a negative value takes the
  // half less one, which gives the same result as rounding its magnitude
  function automatic est_sample_t round_unit(input mult_t value);
    mult_t scaled;
    scaled = (value + mult_t'(1 << (SINE_FRAC - 1)) - mult_t'(value < 0)) >>> SINE_FRAC;
    if (scaled > mult_t'(131071)) begin
      round_unit = 18'sd131071;
    end else if (scaled < -mult_t'(131072)) begin
      round_unit = -18'sd131072;
    end else begin
      round_unit = EST_W'(scaled);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: table lookup
  // ---------------------------------------------------------------------------
  logic [  INDEX_W-1:0] index;
  logic [RESIDUE_W-1:0] residue;
  logic [   SINE_W-1:0] sine_value;
  logic [   SINE_W-1:0] cosine_value;

  assign index   = phase[PHASE_W-3-:INDEX_W];

  // The residue passes through an unsigned net before it is widened. read_slang
  // types a select of the signed phase_t as signed and would sign-extend it.
  assign residue = phase[RESIDUE_W-1:0];

  cpd_est_sine_rom u_sine (
      .index(SINE_INDEX_W'(index)),
      .value(sine_value)
  );

  cpd_est_sine_rom u_cosine (
      .index(SINE_INDEX_W'(QUARTER) - SINE_INDEX_W'(index)),
      .value(cosine_value)
  );

  est_sample_t              s1_i;
  est_sample_t              s1_q;
  logic        [       1:0] s1_quadrant;
  logic        [SINE_W-1:0] s1_sine;
  logic        [SINE_W-1:0] s1_cosine;
  logic        [TURN_W-1:0] s1_turn;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_i        <= in_i;
      s1_q        <= in_q;
      s1_quadrant <= phase[PHASE_W-1-:2];
      s1_sine     <= sine_value;
      s1_cosine   <= cosine_value;
      s1_turn     <= TURN_W'(residue) * TURN_W'(DELTA);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first-order correction, quadrant on the input
  // ---------------------------------------------------------------------------
  // Each corrected value is one product with the table value and the rounding
  // constant as addends. C - ((t S + 2^27) >> 28) is written as
  // (C 2^28 - t S + 2^27 - 1) >> 28, which is the same integer.
  fine_t fine_cosine;
  fine_t fine_sine;

  assign fine_cosine = (fine_t'(s1_cosine) <<< DELTA_FRAC) - fine_t'(s1_turn) * fine_t'(s1_sine) +
                       fine_t'((1 << (DELTA_FRAC - 1)) - 1);
  assign fine_sine = (fine_t'(s1_sine) <<< DELTA_FRAC) + fine_t'(s1_turn) * fine_t'(s1_cosine) +
                     fine_t'(1 << (DELTA_FRAC - 1));

  // The quadrant turns the input by a multiple of j in place of the table
  // pair, so no negation follows the correction. The input is one bit wider
  // because the most negative value is negated.
  turned_t s2_i;
  turned_t s2_q;
  unit_t   s2_cosine;
  unit_t   s2_sine;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_cosine <= unit_t'(fine_cosine >>> DELTA_FRAC);
      s2_sine   <= unit_t'(fine_sine >>> DELTA_FRAC);
      unique case (s1_quadrant)
        2'd0: begin
          s2_i <= turned_t'(s1_i);
          s2_q <= turned_t'(s1_q);
        end
        2'd1: begin
          s2_i <= -turned_t'(s1_q);
          s2_q <= turned_t'(s1_i);
        end
        2'd2: begin
          s2_i <= -turned_t'(s1_i);
          s2_q <= -turned_t'(s1_q);
        end
        default: begin
          s2_i <= turned_t'(s1_q);
          s2_q <= -turned_t'(s1_i);
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: real products
  // ---------------------------------------------------------------------------
  mult_t s3_i_cosine;
  mult_t s3_q_sine;
  mult_t s3_i_sine;
  mult_t s3_q_cosine;

  always_ff @(posedge clk) begin
    if (en) begin
      s3_i_cosine <= mult_t'(s2_i * s2_cosine);
      s3_q_sine   <= mult_t'(s2_q * s2_sine);
      s3_i_sine   <= mult_t'(s2_i * s2_sine);
      s3_q_cosine <= mult_t'(s2_q * s2_cosine);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sums and rounding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (en) begin
      out_i <= round_unit(s3_i_cosine - s3_q_sine);
      out_q <= round_unit(s3_i_sine + s3_q_cosine);
    end
  end

endmodule
