// =============================================================================
// cpd_fft_bfly.sv : radix-4 butterfly, twiddle multiply and peak
// =============================================================================

module cpd_fft_bfly
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Issued butterfly, one clock before its read data
    input logic                          issue_valid,
    input logic           [         1:0] issue_rotation,
    input logic           [TW_EXP_W-1:0] issue_exponent1,
    input bank_addr_vec_t                issue_addr,
    input logic           [ SHIFT_W-1:0] shift,
    input logic           [  LEFT_W-1:0] left_shift,
    input word_vec_t                     read_data,

    // Results to the destination buffer
    output logic           write_valid,
    output bank_addr_vec_t write_addr,
    output word_vec_t      write_data,

    // Peak magnitude of the results since the last clear
    input  logic              peak_clear,
    output logic [PEAK_W-1:0] peak
);

  localparam int unsigned LEGS = 4;
  localparam int unsigned SUM_W = FFT_W;
  localparam int unsigned PROD_W = SUM_W + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned BIT_INDEX_W = $clog2(FFT_W);

  typedef logic signed [FFT_W-1:0] data_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // Control delay line
  // ---------------------------------------------------------------------------
  logic                 valid_t2;
  logic                 valid_t3;
  logic                 valid_t4;
  logic                 valid_t5;
  logic                 valid_t6;
  logic           [1:0] rotation_t2;
  logic           [1:0] rotation_t3;
  logic           [1:0] rotation_t4;
  logic           [1:0] rotation_t5;
  logic           [1:0] rotation_t6;
  logic                 unity_t2;
  logic                 unity_t3;
  logic                 unity_t4;
  logic                 unity_t5;
  bank_addr_vec_t       addr_t2;
  bank_addr_vec_t       addr_t3;
  bank_addr_vec_t       addr_t4;
  bank_addr_vec_t       addr_t5;
  bank_addr_vec_t       addr_t6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_t2    <= 1'b0;
      valid_t3    <= 1'b0;
      valid_t4    <= 1'b0;
      valid_t5    <= 1'b0;
      valid_t6    <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      valid_t2    <= issue_valid;
      valid_t3    <= valid_t2;
      valid_t4    <= valid_t3;
      valid_t5    <= valid_t4;
      valid_t6    <= valid_t5;
      write_valid <= valid_t6;
    end
  end

  always_ff @(posedge clk) begin
    rotation_t2 <= issue_rotation;
    rotation_t3 <= rotation_t2;
    rotation_t4 <= rotation_t3;
    rotation_t5 <= rotation_t4;
    rotation_t6 <= rotation_t5;
    addr_t2     <= issue_addr;
    addr_t3     <= addr_t2;
    addr_t4     <= addr_t3;
    addr_t5     <= addr_t4;
    addr_t6     <= addr_t5;
  end

  // All three twiddles are one exactly when W^e1 is
  always_ff @(posedge clk) begin
    unity_t2 <= issue_exponent1 == '0;
    unity_t3 <= unity_t2;
    unity_t4 <= unity_t3;
    unity_t5 <= unity_t4;
  end

  // ---------------------------------------------------------------------------
  // Twiddles W^e1, W^2e1, W^3e1
  // ---------------------------------------------------------------------------
  logic        [TW_EXP_W-1:0] exponent     [1:LEGS-1];
  logic signed [    TW_W-1:0] twiddle_re_t4[1:LEGS-1];
  logic signed [    TW_W-1:0] twiddle_im_t4[1:LEGS-1];

  assign exponent[1] = issue_exponent1;
  assign exponent[2] = TW_EXP_W'({issue_exponent1, 1'b0});
  assign exponent[3] = TW_EXP_W'({issue_exponent1, 1'b0}) + issue_exponent1;

  for (genvar q = 1; q < LEGS; q++) begin : g_twiddle
    cpd_fft_twiddle u_twiddle (
        .clk       (clk),
        .exponent  (exponent[q]),
        .twiddle_re(twiddle_re_t4[q]),
        .twiddle_im(twiddle_im_t4[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Unrotate and scale
  // ---------------------------------------------------------------------------
  data_t   leg_re      [LEGS];
  data_t   leg_im      [LEGS];
  scaled_t scaled_re_t3[LEGS];
  scaled_t scaled_im_t3[LEGS];

  // Right shift rounds half to even, so that the stage rounding adds no bias
  // to the low bins. A left shift only comes with a zero right shift.
  function automatic scaled_t scale(input data_t value, input logic [SHIFT_W-1:0] amount,
                                    input logic [LEFT_W-1:0] left);
    logic signed [FFT_W:0] rounded;
    logic                  quotient_lsb;
    quotient_lsb = value[BIT_INDEX_W'(amount)];
    rounded      = (FFT_W + 1)'(value);
    if (amount != '0) begin
      rounded = rounded + ((FFT_W + 1)'(1) <<< (amount - 1'b1)) - 1'b1;
      rounded = rounded + (FFT_W + 1)'(quotient_lsb);
    end
    return SCALED_W'(rounded >>> amount) <<< left;
  endfunction

  always_comb begin
    for (int p = 0; p < LEGS; p++) begin
      leg_re[p] = read_data[2'(rotation_t2+2'(p))][WORD_W-1-:FFT_W];
      leg_im[p] = read_data[2'(rotation_t2+2'(p))][FFT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LEGS; p++) begin
      scaled_re_t3[p] <= scale(leg_re[p], shift, left_shift);
      scaled_im_t3[p] <= scale(leg_im[p], shift, left_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Radix-4 butterfly
  // ---------------------------------------------------------------------------
  data_t sum02_re;
  data_t sum02_im;
  data_t dif02_re;
  data_t dif02_im;
  data_t sum13_re;
  data_t sum13_im;
  data_t dif13_re;
  data_t dif13_im;
  data_t y_re_t4  [LEGS];
  data_t y_im_t4  [LEGS];

  assign sum02_re = SUM_W'(scaled_re_t3[0]) + SUM_W'(scaled_re_t3[2]);
  assign sum02_im = SUM_W'(scaled_im_t3[0]) + SUM_W'(scaled_im_t3[2]);
  assign dif02_re = SUM_W'(scaled_re_t3[0]) - SUM_W'(scaled_re_t3[2]);
  assign dif02_im = SUM_W'(scaled_im_t3[0]) - SUM_W'(scaled_im_t3[2]);
  assign sum13_re = SUM_W'(scaled_re_t3[1]) + SUM_W'(scaled_re_t3[3]);
  assign sum13_im = SUM_W'(scaled_im_t3[1]) + SUM_W'(scaled_im_t3[3]);
  assign dif13_re = SUM_W'(scaled_re_t3[1]) - SUM_W'(scaled_re_t3[3]);
  assign dif13_im = SUM_W'(scaled_im_t3[1]) - SUM_W'(scaled_im_t3[3]);

  // y1 = d02 - j d13, y3 = d02 + j d13
  always_ff @(posedge clk) begin
    y_re_t4[0] <= sum02_re + sum13_re;
    y_im_t4[0] <= sum02_im + sum13_im;
    y_re_t4[1] <= dif02_re + dif13_im;
    y_im_t4[1] <= dif02_im - dif13_re;
    y_re_t4[2] <= sum02_re - sum13_re;
    y_im_t4[2] <= sum02_im - sum13_im;
    y_re_t4[3] <= dif02_re - dif13_im;
    y_im_t4[3] <= dif02_im + dif13_re;
  end

  // ---------------------------------------------------------------------------
  // Twiddle multiply
  // ---------------------------------------------------------------------------
  product_t prod_rr_t5[1:LEGS-1];
  product_t prod_ii_t5[1:LEGS-1];
  product_t prod_ri_t5[1:LEGS-1];
  product_t prod_ir_t5[1:LEGS-1];
  data_t    y_re_t5   [LEGS];
  data_t    y_im_t5   [LEGS];

  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      y_re_t5[q] <= y_re_t4[q];
      y_im_t5[q] <= y_im_t4[q];
    end
    for (int q = 1; q < LEGS; q++) begin
      prod_rr_t5[q] <= y_re_t4[q] * twiddle_re_t4[q];
      prod_ii_t5[q] <= y_im_t4[q] * twiddle_im_t4[q];
      prod_ri_t5[q] <= y_re_t4[q] * twiddle_im_t4[q];
      prod_ir_t5[q] <= y_im_t4[q] * twiddle_re_t4[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate and round half up
  // ---------------------------------------------------------------------------
  localparam acc_t ROUND_HALF = acc_t'(1) <<< (TW_FRAC - 1);

  acc_t acc_re[1:LEGS-1];
  acc_t acc_im[1:LEGS-1];
  data_t z_re_t6[LEGS];
  data_t z_im_t6[LEGS];

  always_comb begin
    for (int q = 1; q < LEGS; q++) begin
      acc_re[q] = ACC_W'(prod_rr_t5[q]) - ACC_W'(prod_ii_t5[q]) + ROUND_HALF;
      acc_im[q] = ACC_W'(prod_ri_t5[q]) + ACC_W'(prod_ir_t5[q]) + ROUND_HALF;
    end
  end

  always_ff @(posedge clk) begin
    z_re_t6[0] <= y_re_t5[0];
    z_im_t6[0] <= y_im_t5[0];
    for (int q = 1; q < LEGS; q++) begin
      if (unity_t5) begin
        z_re_t6[q] <= y_re_t5[q];
        z_im_t6[q] <= y_im_t5[q];
      end else begin
        z_re_t6[q] <= FFT_W'(acc_re[q] >>> TW_FRAC);
        z_im_t6[q] <= FFT_W'(acc_im[q] >>> TW_FRAC);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotate into the destination banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      write_data[2'(rotation_t6+2'(q))] <= {z_re_t6[q], z_im_t6[q]};
    end
    write_addr <= addr_t6;
  end

  // ---------------------------------------------------------------------------
  // Peak magnitude
  // ---------------------------------------------------------------------------
  localparam int unsigned MAGS = 2 * LEGS;

  logic [PEAK_W-1:0] magnitude_t7 [  MAGS];
  logic [PEAK_W-1:0] pair_max     [MAGS/2];
  logic [PEAK_W-1:0] quad_max     [MAGS/4];
  logic [PEAK_W-1:0] all_max;
  logic [PEAK_W-1:0] stage_max_t8;
  logic              valid_t7;
  logic              valid_t8;

  function automatic logic [PEAK_W-1:0] magnitude(input data_t value);
    return value[FFT_W-1] ? PEAK_W'(-value) : PEAK_W'(value);
  endfunction

  function automatic logic [PEAK_W-1:0] larger(input logic [PEAK_W-1:0] a,
                                               input logic [PEAK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      magnitude_t7[2*q]   <= magnitude(z_re_t6[q]);
      magnitude_t7[2*q+1] <= magnitude(z_im_t6[q]);
    end
  end

  always_comb begin
    for (int m = 0; m < MAGS / 2; m++) begin
      pair_max[m] = larger(magnitude_t7[2*m], magnitude_t7[2*m+1]);
    end
    for (int m = 0; m < MAGS / 4; m++) begin
      quad_max[m] = larger(pair_max[2*m], pair_max[2*m+1]);
    end
    all_max = larger(quad_max[0], quad_max[1]);
  end

  always_ff @(posedge clk) begin
    stage_max_t8 <= all_max;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_t7 <= 1'b0;
      valid_t8 <= 1'b0;
      peak     <= '0;
    end else begin
      valid_t7 <= valid_t6;
      valid_t8 <= valid_t7;
      if (peak_clear) begin
        peak <= '0;
      end else if (valid_t8 && stage_max_t8 > peak) begin
        peak <= stage_max_t8;
      end
    end
  end

endmodule
