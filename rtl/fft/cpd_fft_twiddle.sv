// =============================================================================
// cpd_fft_twiddle.sv : twiddle factor lookup from the octant table
// =============================================================================

module cpd_fft_twiddle
  import cpd_fft_pkg::*;
(
    input  logic                       clk,
    input  logic        [TW_EXP_W-1:0] exponent,
    output logic signed [    TW_W-1:0] twiddle_re,
    output logic signed [    TW_W-1:0] twiddle_im
);

  localparam int unsigned QUARTER = 1024;
  localparam int unsigned OCTANT = 512;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned MAG_W = TW_W - 1;

  logic        [       1:0] quadrant;
  logic        [FRAC_W-1:0] fraction;
  logic                     mirror;
  logic        [FRAC_W-1:0] table_index;

  logic        [FRAC_W-1:0] index_q;
  logic                     mirror_q;
  logic        [       1:0] quadrant_q;

  logic        [ MAG_W-1:0] table_cos;
  logic        [ MAG_W-1:0] table_sin;
  logic signed [  TW_W-1:0] cos_q;
  logic signed [  TW_W-1:0] sin_q;
  logic        [       1:0] quadrant_qq;

  // ---------------------------------------------------------------------------
  // Fold into the first octant
  // ---------------------------------------------------------------------------
  assign quadrant = exponent[TW_EXP_W-1-:2];
  assign fraction = exponent[FRAC_W-1:0];
  assign mirror = fraction > FRAC_W'(OCTANT);
  assign table_index = mirror ? FRAC_W'(QUARTER - 32'(fraction)) : fraction;

  always_ff @(posedge clk) begin
    index_q    <= table_index;
    mirror_q   <= mirror;
    quadrant_q <= quadrant;
  end

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  cpd_fft_twiddle_rom u_rom (
      .index (index_q),
      .cosine(table_cos),
      .sine  (table_sin)
  );

  always_ff @(posedge clk) begin
    cos_q       <= mirror_q ? TW_W'(table_sin) : TW_W'(table_cos);
    sin_q       <= mirror_q ? TW_W'(table_cos) : TW_W'(table_sin);
    quadrant_qq <= quadrant_q;
  end

  // ---------------------------------------------------------------------------
  // Unfold the quadrant, W = cos - j sin
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    unique case (quadrant_qq)
      2'd0: begin
        twiddle_re <= cos_q;
        twiddle_im <= -sin_q;
      end
      2'd1: begin
        twiddle_re <= -sin_q;
        twiddle_im <= -cos_q;
      end
      2'd2: begin
        twiddle_re <= -cos_q;
        twiddle_im <= sin_q;
      end
      default: begin
        twiddle_re <= sin_q;
        twiddle_im <= cos_q;
      end
    endcase
  end

endmodule
