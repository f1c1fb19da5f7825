// =============================================================================
// cpd_loop_rotator.sv : pilot rotation by a phase in turns
// =============================================================================

module cpd_loop_rotator
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic        clk,
    input  fft_sample_t in_i,
    input  fft_sample_t in_q,
    input  phase_t      phase,
    output fft_sample_t out_i,
    output fft_sample_t out_q
);

  localparam int unsigned RESIDUE_W = 6;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned QUARTER = 256;
  localparam int unsigned DELTA = 25736;  // 2 pi 2^12
  localparam int unsigned DELTA_FRAC = 28;
  localparam int unsigned TURN_W = 21;
  localparam int unsigned TRIM_W = TURN_W + SINE_W;
  localparam int unsigned TRIMMED_W = 10;
  localparam int unsigned TURNED_W = FFT_W + 1;
  localparam int unsigned MULT_W = FFT_W + SINE_W + 1;

  typedef logic signed [TURNED_W-1:0] turned_t;
  typedef logic signed [MULT_W-1:0] mult_t;

  function automatic fft_sample_t round_unit(input mult_t value);
    mult_t magnitude;
    mult_t scaled;
    magnitude = (value < 0) ? -value : value;
    scaled    = (magnitude + mult_t'(1 << (SINE_FRAC - 1))) >>> SINE_FRAC;
    if (value < 0) begin
      scaled = -scaled;
    end
    if (scaled > mult_t'(131071)) begin
      round_unit = 18'sd131071;
    end else if (scaled < -mult_t'(131072)) begin
      round_unit = -18'sd131072;
    end else begin
      round_unit = FFT_W'(scaled);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: table lookup and quadrant
  // ---------------------------------------------------------------------------
  logic [  INDEX_W-1:0] index;
  logic [RESIDUE_W-1:0] residue;
  logic [          1:0] quadrant;
  logic [   SINE_W-1:0] sine_value;
  logic [   SINE_W-1:0] cosine_value;

  assign index    = phase[PHASE_W-3-:INDEX_W];
  assign quadrant = phase[PHASE_W-1-:2];

  // The residue passes through an unsigned net before it is widened. read_slang
  // types a select of the signed phase_t as signed and would sign-extend it.
  assign residue  = phase[RESIDUE_W-1:0];

  cpd_est_sine_rom u_sine (
      .index(SINE_INDEX_W'(index)),
      .value(sine_value)
  );

  cpd_est_sine_rom u_cosine (
      .index(SINE_INDEX_W'(QUARTER) - SINE_INDEX_W'(index)),
      .value(cosine_value)
  );

  turned_t              s1_i;
  turned_t              s1_q;
  logic    [SINE_W-1:0] s1_sine;
  logic    [SINE_W-1:0] s1_cosine;
  logic    [TURN_W-1:0] s1_turn;

  // The quadrant turns the input rather than the sine and cosine, which keeps
  // the negations out of the trim clock. The products are the same integers.
  always_ff @(posedge clk) begin
    unique case (quadrant)
      2'd0: begin
        s1_i <= turned_t'(in_i);
        s1_q <= turned_t'(in_q);
      end
      2'd1: begin
        s1_i <= -turned_t'(in_q);
        s1_q <= turned_t'(in_i);
      end
      2'd2: begin
        s1_i <= -turned_t'(in_i);
        s1_q <= -turned_t'(in_q);
      end
      default: begin
        s1_i <= turned_t'(in_q);
        s1_q <= -turned_t'(in_i);
      end
    endcase
    s1_sine   <= sine_value;
    s1_cosine <= cosine_value;
    s1_turn   <= TURN_W'(residue) * TURN_W'(DELTA);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first-order trims
  // ---------------------------------------------------------------------------
  logic    [TRIMMED_W-1:0] sine_trim;
  logic    [TRIMMED_W-1:0] cosine_trim;
  turned_t                 s2_i;
  turned_t                 s2_q;
  logic    [   SINE_W-1:0] s2_sine;
  logic    [   SINE_W-1:0] s2_cosine;
  logic    [TRIMMED_W-1:0] s2_sine_trim;
  logic    [TRIMMED_W-1:0] s2_cosine_trim;

  assign sine_trim   = TRIMMED_W'((TRIM_W'(s1_turn) * TRIM_W'(s1_sine) +
                                   TRIM_W'(1 << (DELTA_FRAC - 1))) >> DELTA_FRAC);
  assign cosine_trim = TRIMMED_W'((TRIM_W'(s1_turn) * TRIM_W'(s1_cosine) +
                                   TRIM_W'(1 << (DELTA_FRAC - 1))) >> DELTA_FRAC);

  always_ff @(posedge clk) begin
    s2_i           <= s1_i;
    s2_q           <= s1_q;
    s2_sine        <= s1_sine;
    s2_cosine      <= s1_cosine;
    s2_sine_trim   <= sine_trim;
    s2_cosine_trim <= cosine_trim;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: complex multiply
  // ---------------------------------------------------------------------------
  // The trims are applied as products of their own, so one adder tree forms
  // each output from the table values and the trims.
  mult_t cosine_term;
  mult_t sine_term;
  mult_t sine_trim_term;
  mult_t cosine_trim_term;
  mult_t s3_i;
  mult_t s3_q;

  assign cosine_term      = mult_t'({1'b0, s2_cosine});
  assign sine_term        = mult_t'({1'b0, s2_sine});
  assign sine_trim_term   = mult_t'({1'b0, s2_sine_trim});
  assign cosine_trim_term = mult_t'({1'b0, s2_cosine_trim});

  always_ff @(posedge clk) begin
    s3_i <= mult_t'(s2_i) * cosine_term - mult_t'(s2_i) * sine_trim_term
          - mult_t'(s2_q) * sine_term - mult_t'(s2_q) * cosine_trim_term;
    s3_q <= mult_t'(s2_i) * sine_term + mult_t'(s2_i) * cosine_trim_term
          + mult_t'(s2_q) * cosine_term - mult_t'(s2_q) * sine_trim_term;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_i <= round_unit(s3_i);
    out_q <= round_unit(s3_q);
  end

endmodule
