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
  localparam int unsigned LOW_W = 9;  // table values split for the products
  localparam int unsigned HIGH_W = SINE_W - LOW_W;
  localparam int unsigned PART_W = TURNED_W + LOW_W + 1;
  localparam int unsigned TRIM_PART_W = TURN_W + LOW_W;
  localparam int unsigned SCALED_W = MULT_W - SINE_FRAC;

  typedef logic signed [TURNED_W-1:0] turned_t;
  typedef logic signed [MULT_W-1:0] mult_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic [TRIM_PART_W-1:0] trim_part_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam mult_t UNIT_HALF = mult_t'(1) <<< (SINE_FRAC - 1);
  localparam scaled_t OUT_MAX = scaled_t'(131071);
  localparam scaled_t OUT_MIN = -scaled_t'(131072);

  // Rounding of a + b + c half away from zero. (sum + half - 1) >>> SINE_FRAC
  // rounds a negative sum, so both shifts are summed beside the sign.
  function automatic fft_sample_t round_sum(input mult_t a, input mult_t b, input mult_t c);
    mult_t   up;
    mult_t   down;
    scaled_t scaled;
    up     = a + b + c + UNIT_HALF;
    down   = a + b + c + (UNIT_HALF - mult_t'(1));
    scaled = (a + b + c < 0) ? scaled_t'(down >>> SINE_FRAC) : scaled_t'(up >>> SINE_FRAC);
    if (scaled > OUT_MAX) begin
      round_sum = 18'sd131071;
    end else if (scaled < OUT_MIN) begin
      round_sum = -18'sd131072;
    end else begin
      round_sum = FFT_W'(scaled);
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
  // Stage 2: half products
  // ---------------------------------------------------------------------------
  // Every table value is split at bit LOW_W, and each part has a product and a
  // register of its own.
  logic       [ LOW_W-1:0] sine_low;
  logic       [HIGH_W-1:0] sine_high;
  logic       [ LOW_W-1:0] cosine_low;
  logic       [HIGH_W-1:0] cosine_high;
  turned_t                 s2_i;
  turned_t                 s2_q;
  part_t                   s2_i_cosine_low;
  part_t                   s2_i_cosine_high;
  part_t                   s2_q_sine_low;
  part_t                   s2_q_sine_high;
  part_t                   s2_i_sine_low;
  part_t                   s2_i_sine_high;
  part_t                   s2_q_cosine_low;
  part_t                   s2_q_cosine_high;
  trim_part_t              s2_sine_trim_low;
  trim_part_t              s2_sine_trim_high;
  trim_part_t              s2_cosine_trim_low;
  trim_part_t              s2_cosine_trim_high;

  assign sine_low    = s1_sine[LOW_W-1:0];
  assign sine_high   = s1_sine[SINE_W-1-:HIGH_W];
  assign cosine_low  = s1_cosine[LOW_W-1:0];
  assign cosine_high = s1_cosine[SINE_W-1-:HIGH_W];

  always_ff @(posedge clk) begin
    s2_i                <= s1_i;
    s2_q                <= s1_q;
    s2_i_cosine_low     <= part_t'(s1_i) * part_t'({1'b0, cosine_low});
    s2_i_cosine_high    <= part_t'(s1_i) * part_t'({1'b0, cosine_high});
    s2_q_sine_low       <= part_t'(s1_q) * part_t'({1'b0, sine_low});
    s2_q_sine_high      <= part_t'(s1_q) * part_t'({1'b0, sine_high});
    s2_i_sine_low       <= part_t'(s1_i) * part_t'({1'b0, sine_low});
    s2_i_sine_high      <= part_t'(s1_i) * part_t'({1'b0, sine_high});
    s2_q_cosine_low     <= part_t'(s1_q) * part_t'({1'b0, cosine_low});
    s2_q_cosine_high    <= part_t'(s1_q) * part_t'({1'b0, cosine_high});
    s2_sine_trim_low    <= TRIM_PART_W'(s1_turn) * TRIM_PART_W'(sine_low);
    s2_sine_trim_high   <= TRIM_PART_W'(s1_turn) * TRIM_PART_W'(sine_high);
    s2_cosine_trim_low  <= TRIM_PART_W'(s1_turn) * TRIM_PART_W'(cosine_low);
    s2_cosine_trim_high <= TRIM_PART_W'(s1_turn) * TRIM_PART_W'(cosine_high);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first-order trims and table sums
  // ---------------------------------------------------------------------------
  logic    [   TRIM_W-1:0] sine_turn;
  logic    [   TRIM_W-1:0] cosine_turn;
  turned_t                 s3_i;
  turned_t                 s3_q;
  logic    [TRIMMED_W-1:0] s3_sine_trim;
  logic    [TRIMMED_W-1:0] s3_cosine_trim;
  mult_t                   s3_table_i;
  mult_t                   s3_table_q;

  assign sine_turn   = (TRIM_W'(s2_sine_trim_high) << LOW_W) + TRIM_W'(s2_sine_trim_low)
                     + TRIM_W'(1 << (DELTA_FRAC - 1));
  assign cosine_turn = (TRIM_W'(s2_cosine_trim_high) << LOW_W) + TRIM_W'(s2_cosine_trim_low)
                     + TRIM_W'(1 << (DELTA_FRAC - 1));

  always_ff @(posedge clk) begin
    s3_i <= s2_i;
    s3_q <= s2_q;
    s3_sine_trim <= TRIMMED_W'(sine_turn >> DELTA_FRAC);
    s3_cosine_trim <= TRIMMED_W'(cosine_turn >> DELTA_FRAC);
    s3_table_i     <= (mult_t'(s2_i_cosine_high) <<< LOW_W) + mult_t'(s2_i_cosine_low)
                    - (mult_t'(s2_q_sine_high) <<< LOW_W) - mult_t'(s2_q_sine_low);
    s3_table_q     <= (mult_t'(s2_i_sine_high) <<< LOW_W) + mult_t'(s2_i_sine_low)
                    + (mult_t'(s2_q_cosine_high) <<< LOW_W) + mult_t'(s2_q_cosine_low);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: trim products
  // ---------------------------------------------------------------------------
  mult_t sine_trim_term;
  mult_t cosine_trim_term;
  mult_t s4_table_i;
  mult_t s4_table_q;
  mult_t s4_i_sine_trim;
  mult_t s4_q_cosine_trim;
  mult_t s4_i_cosine_trim;
  mult_t s4_q_sine_trim;

  assign sine_trim_term   = mult_t'({1'b0, s3_sine_trim});
  assign cosine_trim_term = mult_t'({1'b0, s3_cosine_trim});

  always_ff @(posedge clk) begin
    s4_table_i <= s3_table_i;
    s4_table_q <= s3_table_q;
    s4_i_sine_trim <= -(mult_t'(s3_i) * sine_trim_term);
    s4_q_cosine_trim <= -(mult_t'(s3_q) * cosine_trim_term);
    s4_i_cosine_trim <= mult_t'(s3_i) * cosine_trim_term;
    s4_q_sine_trim <= -(mult_t'(s3_q) * sine_trim_term);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: sum and rounding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_i <= round_sum(s4_table_i, s4_i_sine_trim, s4_q_cosine_trim);
    out_q <= round_sum(s4_table_q, s4_i_cosine_trim, s4_q_sine_trim);
  end

endmodule
