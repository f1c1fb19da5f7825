// =============================================================================
// cpd_fft_bfly.sv : radix-4 butterfly, twiddle multiply and peak
// =============================================================================

module cpd_fft_bfly
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Issued butterfly, two clocks before its read data
    input logic                          issue_valid,
    input logic                          issue_first,
    input logic                          issue_head,
    input logic           [ STAGE_W-1:0] issue_stage,
    input logic           [         1:0] issue_rotation,
    input logic           [TW_EXP_W-1:0] issue_exponent1,
    input bank_addr_vec_t                issue_addr,

    // Scaling of the first stage, held for the transform
    input logic [SHIFT_W-1:0] first_shift,
    input logic [ LEFT_W-1:0] left_shift,

    input word_vec_t read_data,

    // Results to the destination buffer
    output logic           write_valid,
    output logic           write_odd,
    output bank_addr_vec_t write_addr,
    output word_vec_t      write_data,

    // Right shift of each stage, pulsed as it takes effect
    output logic               shift_loaded,
    output logic [SHIFT_W-1:0] stage_shift
);

  localparam int unsigned LEGS = 4;
  localparam int unsigned TW_HIGH_W = TW_W - 2 * TW_PIECE_W;
  localparam int unsigned HIGH_W = SUM_W + TW_HIGH_W;
  localparam int unsigned PIECE_W = SUM_W + TW_PIECE_W + 1;
  localparam int unsigned PROD_W = SUM_W + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned ROUND_W = ACC_W - TW_FRAC;
  localparam logic [STAGE_W-1:0] LAST_STAGE = STAGE_W'(STAGES - 1);

  typedef logic signed [FFT_W-1:0] data_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TW_HIGH_W-1:0] tw_high_t;
  typedef logic signed [TW_PIECE_W:0] tw_piece_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [PIECE_W-1:0] piece_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // Control delay line
  // ---------------------------------------------------------------------------
  logic                          valid_t2;
  logic                          valid_t3;
  logic                          valid_t4;
  logic                          valid_t5;
  logic                          valid_t6;
  logic                          valid_t7;
  logic                          valid_t8;
  logic                          valid_t9;
  logic                          first_t2;
  logic                          first_t3;
  logic                          first_t4;
  logic                          first_t5;
  logic                          first_t6;
  logic                          first_t7;
  logic                          first_t8;
  logic                          first_t9;
  logic                          head_t2;
  logic                          head_t3;
  logic                          head_t4;
  logic                          head_t5;
  logic                          head_t6;
  logic                          head_t7;
  logic           [ STAGE_W-1:0] stage_t2;
  logic           [ STAGE_W-1:0] stage_t3;
  logic           [ STAGE_W-1:0] stage_t4;
  logic           [ STAGE_W-1:0] stage_t5;
  logic           [ STAGE_W-1:0] stage_t6;
  logic           [ STAGE_W-1:0] stage_t7;
  logic                          odd_t8;
  logic                          odd_t9;
  logic           [         1:0] rotation_t2;
  logic           [         1:0] rotation_t3;
  logic           [         1:0] rotation_t4;
  logic           [         1:0] rotation_t5;
  logic           [         1:0] rotation_t6;
  logic           [         1:0] rotation_t7;
  logic           [         1:0] rotation_t8;
  logic           [         1:0] rotation_t9;
  logic           [TW_EXP_W-1:0] exponent1_t2;
  logic                          unity_t3;
  logic                          unity_t4;
  logic                          unity_t5;
  logic                          unity_t6;
  logic                          unity_t7;
  bank_addr_vec_t                addr_t2;
  bank_addr_vec_t                addr_t3;
  bank_addr_vec_t                addr_t4;
  bank_addr_vec_t                addr_t5;
  bank_addr_vec_t                addr_t6;
  bank_addr_vec_t                addr_t7;
  bank_addr_vec_t                addr_t8;
  bank_addr_vec_t                addr_t9;

  // A flush drops every butterfly in flight before it writes or loads a shift
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_t2    <= 1'b0;
      valid_t3    <= 1'b0;
      valid_t4    <= 1'b0;
      valid_t5    <= 1'b0;
      valid_t6    <= 1'b0;
      valid_t7    <= 1'b0;
      valid_t8    <= 1'b0;
      valid_t9    <= 1'b0;
      write_valid <= 1'b0;
      first_t2    <= 1'b0;
      first_t3    <= 1'b0;
      first_t4    <= 1'b0;
      first_t5    <= 1'b0;
      first_t6    <= 1'b0;
      first_t7    <= 1'b0;
      first_t8    <= 1'b0;
      first_t9    <= 1'b0;
    end else begin
      valid_t2    <= issue_valid;
      valid_t3    <= valid_t2;
      valid_t4    <= valid_t3;
      valid_t5    <= valid_t4;
      valid_t6    <= valid_t5;
      valid_t7    <= valid_t6;
      valid_t8    <= valid_t7;
      valid_t9    <= valid_t8;
      write_valid <= valid_t9;
      first_t2    <= issue_valid && issue_first;
      first_t3    <= first_t2;
      first_t4    <= first_t3;
      first_t5    <= first_t4;
      first_t6    <= first_t5;
      first_t7    <= first_t6;
      first_t8    <= first_t7;
      first_t9    <= first_t8;
    end
  end

  always_ff @(posedge clk) begin
    head_t2     <= issue_head;
    head_t3     <= head_t2;
    head_t4     <= head_t3;
    head_t5     <= head_t4;
    head_t6     <= head_t5;
    head_t7     <= head_t6;
    stage_t2    <= issue_stage;
    stage_t3    <= stage_t2;
    stage_t4    <= stage_t3;
    stage_t5    <= stage_t4;
    stage_t6    <= stage_t5;
    stage_t7    <= stage_t6;
    odd_t8      <= stage_t7[0];
    odd_t9      <= odd_t8;
    write_odd   <= odd_t9;
    rotation_t2 <= issue_rotation;
    rotation_t3 <= rotation_t2;
    rotation_t4 <= rotation_t3;
    rotation_t5 <= rotation_t4;
    rotation_t6 <= rotation_t5;
    rotation_t7 <= rotation_t6;
    rotation_t8 <= rotation_t7;
    rotation_t9 <= rotation_t8;
    addr_t2     <= issue_addr;
    addr_t3     <= addr_t2;
    addr_t4     <= addr_t3;
    addr_t5     <= addr_t4;
    addr_t6     <= addr_t5;
    addr_t7     <= addr_t6;
    addr_t8     <= addr_t7;
    addr_t9     <= addr_t8;
  end

  // All three twiddles are one exactly when W^e1 is
  always_ff @(posedge clk) begin
    exponent1_t2 <= issue_exponent1;
    unity_t3     <= exponent1_t2 == '0;
    unity_t4     <= unity_t3;
    unity_t5     <= unity_t4;
    unity_t6     <= unity_t5;
    unity_t7     <= unity_t6;
  end

  // ---------------------------------------------------------------------------
  // Twiddles W^e1, W^2e1, W^3e1
  // ---------------------------------------------------------------------------
  logic        [TW_EXP_W-1:0] exponent     [1:LEGS-1];
  logic signed [    TW_W-1:0] twiddle_re_t5[1:LEGS-1];
  logic signed [    TW_W-1:0] twiddle_im_t5[1:LEGS-1];

  assign exponent[1] = exponent1_t2;
  assign exponent[2] = TW_EXP_W'({exponent1_t2, 1'b0});
  assign exponent[3] = TW_EXP_W'({exponent1_t2, 1'b0}) + exponent1_t2;

  for (genvar q = 1; q < LEGS; q++) begin : g_twiddle
    cpd_fft_twiddle u_twiddle (
        .clk       (clk),
        .exponent  (exponent[q]),
        .twiddle_re(twiddle_re_t5[q]),
        .twiddle_im(twiddle_im_t5[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Unrotate and normalize
  // ---------------------------------------------------------------------------
  logic  [LEFT_W-1:0] leg_shift;
  data_t              leg_re_t4 [LEGS];
  data_t              leg_im_t4 [LEGS];

  assign leg_shift = head_t3 ? left_shift : '0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < LEGS; p++) begin
      leg_re_t4[p] <= data_t'(read_data[2'(rotation_t3+2'(p))][WORD_W-1-:FFT_W]) <<< leg_shift;
      leg_im_t4[p] <= data_t'(read_data[2'(rotation_t3+2'(p))][FFT_W-1:0]) <<< leg_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Radix-4 butterfly
  // ---------------------------------------------------------------------------
  sum_t sum02_re;
  sum_t sum02_im;
  sum_t dif02_re;
  sum_t dif02_im;
  sum_t sum13_re;
  sum_t sum13_im;
  sum_t dif13_re;
  sum_t dif13_im;
  sum_t y_re_t5  [LEGS];
  sum_t y_im_t5  [LEGS];

  assign sum02_re = SUM_W'(leg_re_t4[0]) + SUM_W'(leg_re_t4[2]);
  assign sum02_im = SUM_W'(leg_im_t4[0]) + SUM_W'(leg_im_t4[2]);
  assign dif02_re = SUM_W'(leg_re_t4[0]) - SUM_W'(leg_re_t4[2]);
  assign dif02_im = SUM_W'(leg_im_t4[0]) - SUM_W'(leg_im_t4[2]);
  assign sum13_re = SUM_W'(leg_re_t4[1]) + SUM_W'(leg_re_t4[3]);
  assign sum13_im = SUM_W'(leg_im_t4[1]) + SUM_W'(leg_im_t4[3]);
  assign dif13_re = SUM_W'(leg_re_t4[1]) - SUM_W'(leg_re_t4[3]);
  assign dif13_im = SUM_W'(leg_im_t4[1]) - SUM_W'(leg_im_t4[3]);

  // y1 = d02 - j d13, y3 = d02 + j d13
  always_ff @(posedge clk) begin
    y_re_t5[0] <= sum02_re + sum13_re;
    y_im_t5[0] <= sum02_im + sum13_im;
    y_re_t5[1] <= dif02_re + dif13_im;
    y_im_t5[1] <= dif02_im - dif13_re;
    y_re_t5[2] <= sum02_re - sum13_re;
    y_im_t5[2] <= sum02_im - sum13_im;
    y_re_t5[3] <= dif02_re - dif13_im;
    y_im_t5[3] <= dif02_im + dif13_re;
  end

  // ---------------------------------------------------------------------------
  // Twiddle partial products
  // ---------------------------------------------------------------------------
  // Each twiddle is cut into a signed top piece and two unsigned 6-bit pieces,
  // so that every multiply in this clock is 20 by 7 bits at most. The pieces
  // are summed in the next clock and the products combined in the one after.
  tw_high_t  twiddle_re_high[1:LEGS-1];
  tw_high_t  twiddle_im_high[1:LEGS-1];
  tw_piece_t twiddle_re_mid [1:LEGS-1];
  tw_piece_t twiddle_im_mid [1:LEGS-1];
  tw_piece_t twiddle_re_low [1:LEGS-1];
  tw_piece_t twiddle_im_low [1:LEGS-1];
  high_t     rr_high_t6     [1:LEGS-1];
  high_t     ii_high_t6     [1:LEGS-1];
  high_t     ri_high_t6     [1:LEGS-1];
  high_t     ir_high_t6     [1:LEGS-1];
  piece_t    rr_mid_t6      [1:LEGS-1];
  piece_t    ii_mid_t6      [1:LEGS-1];
  piece_t    ri_mid_t6      [1:LEGS-1];
  piece_t    ir_mid_t6      [1:LEGS-1];
  piece_t    rr_low_t6      [1:LEGS-1];
  piece_t    ii_low_t6      [1:LEGS-1];
  piece_t    ri_low_t6      [1:LEGS-1];
  piece_t    ir_low_t6      [1:LEGS-1];
  sum_t      y_re_t6        [    LEGS];
  sum_t      y_im_t6        [    LEGS];

  always_comb begin
    for (int q = 1; q < LEGS; q++) begin
      twiddle_re_high[q] = tw_high_t'(twiddle_re_t5[q] >>> (2 * TW_PIECE_W));
      twiddle_im_high[q] = tw_high_t'(twiddle_im_t5[q] >>> (2 * TW_PIECE_W));
      twiddle_re_mid[q]  = tw_piece_t'({1'b0, twiddle_re_t5[q][2*TW_PIECE_W-1:TW_PIECE_W]});
      twiddle_im_mid[q]  = tw_piece_t'({1'b0, twiddle_im_t5[q][2*TW_PIECE_W-1:TW_PIECE_W]});
      twiddle_re_low[q]  = tw_piece_t'({1'b0, twiddle_re_t5[q][TW_PIECE_W-1:0]});
      twiddle_im_low[q]  = tw_piece_t'({1'b0, twiddle_im_t5[q][TW_PIECE_W-1:0]});
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      y_re_t6[q] <= y_re_t5[q];
      y_im_t6[q] <= y_im_t5[q];
    end
    for (int q = 1; q < LEGS; q++) begin
      rr_high_t6[q] <= HIGH_W'(y_re_t5[q]) * HIGH_W'(twiddle_re_high[q]);
      ii_high_t6[q] <= HIGH_W'(y_im_t5[q]) * HIGH_W'(twiddle_im_high[q]);
      ri_high_t6[q] <= HIGH_W'(y_re_t5[q]) * HIGH_W'(twiddle_im_high[q]);
      ir_high_t6[q] <= HIGH_W'(y_im_t5[q]) * HIGH_W'(twiddle_re_high[q]);
      rr_mid_t6[q]  <= PIECE_W'(y_re_t5[q]) * PIECE_W'(twiddle_re_mid[q]);
      ii_mid_t6[q]  <= PIECE_W'(y_im_t5[q]) * PIECE_W'(twiddle_im_mid[q]);
      ri_mid_t6[q]  <= PIECE_W'(y_re_t5[q]) * PIECE_W'(twiddle_im_mid[q]);
      ir_mid_t6[q]  <= PIECE_W'(y_im_t5[q]) * PIECE_W'(twiddle_re_mid[q]);
      rr_low_t6[q]  <= PIECE_W'(y_re_t5[q]) * PIECE_W'(twiddle_re_low[q]);
      ii_low_t6[q]  <= PIECE_W'(y_im_t5[q]) * PIECE_W'(twiddle_im_low[q]);
      ri_low_t6[q]  <= PIECE_W'(y_re_t5[q]) * PIECE_W'(twiddle_im_low[q]);
      ir_low_t6[q]  <= PIECE_W'(y_im_t5[q]) * PIECE_W'(twiddle_re_low[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Whole products
  // ---------------------------------------------------------------------------
  prod_t rr_t7  [1:LEGS-1];
  prod_t ii_t7  [1:LEGS-1];
  prod_t ri_t7  [1:LEGS-1];
  prod_t ir_t7  [1:LEGS-1];
  sum_t  y_re_t7[    LEGS];
  sum_t  y_im_t7[    LEGS];

  function automatic prod_t whole(input high_t high, input piece_t mid, input piece_t low);
    return (PROD_W'(high) <<< (2 * TW_PIECE_W)) + (PROD_W'(mid) <<< TW_PIECE_W) + PROD_W'(low);
  endfunction

  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      y_re_t7[q] <= y_re_t6[q];
      y_im_t7[q] <= y_im_t6[q];
    end
    for (int q = 1; q < LEGS; q++) begin
      rr_t7[q] <= whole(rr_high_t6[q], rr_mid_t6[q], rr_low_t6[q]);
      ii_t7[q] <= whole(ii_high_t6[q], ii_mid_t6[q], ii_low_t6[q]);
      ri_t7[q] <= whole(ri_high_t6[q], ri_mid_t6[q], ri_low_t6[q]);
      ir_t7[q] <= whole(ir_high_t6[q], ir_mid_t6[q], ir_low_t6[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Product sums
  // ---------------------------------------------------------------------------
  acc_t acc_re_t8[LEGS];
  acc_t acc_im_t8[LEGS];

  // A bypassed output enters the rounding as y * 2^TW_FRAC, exactly
  always_ff @(posedge clk) begin
    acc_re_t8[0] <= ACC_W'(y_re_t7[0]) <<< TW_FRAC;
    acc_im_t8[0] <= ACC_W'(y_im_t7[0]) <<< TW_FRAC;
    for (int q = 1; q < LEGS; q++) begin
      if (unity_t7) begin
        acc_re_t8[q] <= ACC_W'(y_re_t7[q]) <<< TW_FRAC;
        acc_im_t8[q] <= ACC_W'(y_im_t7[q]) <<< TW_FRAC;
      end else begin
        acc_re_t8[q] <= ACC_W'(rr_t7[q]) - ACC_W'(ii_t7[q]);
        acc_im_t8[q] <= ACC_W'(ri_t7[q]) + ACC_W'(ir_t7[q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage shift
  // ---------------------------------------------------------------------------
  // A stage takes its shift from the peak when its first butterfly reaches the
  // product sums. The idle clocks between stages in the sequencer make sure
  // the last output of the stage before has entered the peak by then.
  logic [PEAK_W-1:0] peak;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_shift  <= '0;
      shift_loaded <= 1'b0;
    end else begin
      shift_loaded <= first_t7;
      if (first_t7) begin
        stage_shift <= head_t7 ? first_shift : shift_of(peak, stage_t7 == LAST_STAGE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round half to even
  // ---------------------------------------------------------------------------
  logic signed [ROUND_W-1:0] rounded_re[LEGS];
  logic signed [ROUND_W-1:0] rounded_im[LEGS];
  data_t                     z_re_t9   [LEGS];
  data_t                     z_im_t9   [LEGS];

  // Divides by 2^(TW_FRAC + shift), rounding ties to the even quotient
  function automatic logic signed [ROUND_W-1:0] round_even(input acc_t value,
                                                           input logic [SHIFT_W-1:0] shift);
    logic [ACC_W-1:0] below_mask;
    logic             half;
    logic             rest;
    logic             odd;
    below_mask = (ACC_W'(1) << (TW_FRAC - 1 + 32'(shift))) - 1'b1;
    half       = value[TW_FRAC-1+32'(shift)];
    rest       = |(value & below_mask);
    odd        = value[TW_FRAC+32'(shift)];
    return ROUND_W'(value >>> (TW_FRAC + 32'(shift))) + ROUND_W'(half && (rest || odd));
  endfunction

  always_comb begin
    for (int q = 0; q < LEGS; q++) begin
      rounded_re[q] = round_even(acc_re_t8[q], stage_shift);
      rounded_im[q] = round_even(acc_im_t8[q], stage_shift);
    end
  end

  // Every rounded part fits the 18-bit word by the choice of the stage shift
  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      z_re_t9[q] <= FFT_W'(rounded_re[q]);
      z_im_t9[q] <= FFT_W'(rounded_im[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Rotate into the destination banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      write_data[2'(rotation_t9+2'(q))] <= {z_re_t9[q], z_im_t9[q]};
    end
    write_addr <= addr_t9;
  end

  // ---------------------------------------------------------------------------
  // Peak magnitude
  // ---------------------------------------------------------------------------
  localparam int unsigned MAGS = 2 * LEGS;

  logic [PEAK_W-1:0] magnitude_t10 [  MAGS];
  logic [PEAK_W-1:0] pair_max      [MAGS/2];
  logic [PEAK_W-1:0] quad_max      [MAGS/4];
  logic [PEAK_W-1:0] all_max;
  logic [PEAK_W-1:0] stage_max_t11;
  logic              valid_t10;
  logic              valid_t11;
  logic              first_t10;
  logic              first_t11;

  function automatic logic [PEAK_W-1:0] magnitude(input data_t value);
    return value[FFT_W-1] ? PEAK_W'(-value) : PEAK_W'(value);
  endfunction

  function automatic logic [PEAK_W-1:0] larger(input logic [PEAK_W-1:0] a,
                                               input logic [PEAK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    for (int q = 0; q < LEGS; q++) begin
      magnitude_t10[2*q]   <= magnitude(z_re_t9[q]);
      magnitude_t10[2*q+1] <= magnitude(z_im_t9[q]);
    end
  end

  always_comb begin
    for (int m = 0; m < MAGS / 2; m++) begin
      pair_max[m] = larger(magnitude_t10[2*m], magnitude_t10[2*m+1]);
    end
    for (int m = 0; m < MAGS / 4; m++) begin
      quad_max[m] = larger(pair_max[2*m], pair_max[2*m+1]);
    end
    all_max = larger(quad_max[0], quad_max[1]);
  end

  always_ff @(posedge clk) begin
    stage_max_t11 <= all_max;
  end

  // The first output of a stage restarts the peak
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_t10 <= 1'b0;
      first_t10 <= 1'b0;
      valid_t11 <= 1'b0;
      first_t11 <= 1'b0;
      peak      <= '0;
    end else begin
      valid_t10 <= valid_t9 && !flush;
      first_t10 <= first_t9 && !flush;
      valid_t11 <= valid_t10;
      first_t11 <= first_t10;
      if (first_t11) begin
        peak <= stage_max_t11;
      end else if (valid_t11 && stage_max_t11 > peak) begin
        peak <= stage_max_t11;
      end
    end
  end

endmodule
