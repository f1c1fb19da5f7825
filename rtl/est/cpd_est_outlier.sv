// =============================================================================
// cpd_est_outlier.sv : pilot outlier replacement in the grid sequence
// =============================================================================

module cpd_est_outlier
  import cpd_pkg::*;
  import cpd_est_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        symbol_start,
    input  logic     [FCLASS_SEL_W-1:0] fclass,
    // sequence entries in order, as formed
    input  logic                        in_valid,
    input  complex_t                    in_value,
    input  logic                        in_pilot,
    input  logic                        in_segment_first,
    input  logic                        in_screened,
    input  logic                        in_force,
    input  logic                        in_continual,
    input  logic     [       TAG_W-1:0] in_tag,
    // entry two clocks ahead, and whether it is replaced without the tests
    input  logic                        ahead_valid,
    input  logic                        ahead_fixed,
    // entries towards the bank
    output logic                        out_valid,
    output complex_t                    out_value,
    output logic                        out_standout,
    output level_t                      out_level,
    output logic     [       TAG_W-1:0] out_tag,
    // replaced forced entry, as formed and as filled
    output logic                        forced_valid,
    output complex_t                    forced_raw,
    output complex_t                    forced_fill
);

  localparam int unsigned TAPS = 8;
  localparam int unsigned TAP_W = 3;
  localparam int unsigned FILL_TAPS = TAPS + 2;
  localparam int unsigned FILL_TAP_W = 4;
  localparam int unsigned HISTORY = TAPS + 2;
  localparam int unsigned OUT_COEF_W = 18;
  localparam int unsigned OUT_FRAC = 14;
  localparam int unsigned PRODUCT_W = EST_W + OUT_COEF_W;
  localparam int unsigned HALF_W = PRODUCT_W + 3;
  localparam int unsigned SUM_W = HALF_W + 2;
  localparam int unsigned OUT_DIFF_W = EST_W + 1;
  localparam int unsigned ERROR_W = 2 * OUT_DIFF_W + 1;
  localparam int unsigned POWER_W = 2 * EST_W + 1;
  localparam int unsigned LIMIT_W = ERROR_W + 6;
  localparam int unsigned PILOT_COUNT_W = 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned CUT_ROWS = 2;
  localparam int unsigned CUT_TAPS = TAPS + 1;
  localparam int unsigned CUT_STEPS = CUT_ROWS * CUT_TAPS;
  localparam int unsigned CUT_STEP_W = $clog2(CUT_STEPS + 1);
  localparam int unsigned CLASS_TURN = 6144;
  localparam int unsigned LAG_W = 5;

  typedef logic signed [OUT_COEF_W-1:0] out_coef_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [OUT_DIFF_W-1:0] out_diff_t;
  typedef logic signed [LAG_W-1:0] lag_t;

  typedef struct packed {
    complex_t         value;
    logic             pilot;
    logic             eligible;
    logic             held;
    logic             fixed;
    logic [TAG_W-1:0] tag;
  } entry_t;

  // Saturate a rounded sum to the estimate width
  function automatic est_sample_t round_sat(input sum_t value);
    sum_t magnitude;
    sum_t rounded;
    magnitude = (value < 0) ? -value : value;
    magnitude = (magnitude + SUM_W'(1 << (OUT_FRAC - 1))) >>> OUT_FRAC;
    rounded   = (value < 0) ? -magnitude : magnitude;
    if (rounded > sum_t'(2 ** (EST_W - 1) - 1)) begin
      round_sat = est_sample_t'(2 ** (EST_W - 1) - 1);
    end else if (rounded < -sum_t'(2 ** (EST_W - 1))) begin
      round_sat = est_sample_t'(-(2 ** (EST_W - 1)));
    end else begin
      round_sat = est_sample_t'(rounded);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Entry of the next clock
  // ---------------------------------------------------------------------------
  // next_valid repeats the writer's pipeline stage in front of in_valid. The
  // history shift and the fill row select are registered in one copy per tap,
  // so no valid or select drives more than one tap.
  logic next_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      next_valid <= 1'b0;
    end else begin
      next_valid <= ahead_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries before the current one, raw and as the fills read them
  // ---------------------------------------------------------------------------
  // An entry replaced without the tests is written back into the fill history
  // when its replacement arrives. The grid writer spaces the entries after it,
  // so no entry arrives between the one that completes the replacement and the
  // write-back, and the replaced entry then sits in slot 2.
  localparam int unsigned WRITE_BACK_SLOT = 2;

  complex_t                     recent      [HISTORY];
  complex_t                     filled      [HISTORY];
  logic     [PILOT_COUNT_W-1:0] pilots_seen;
  logic                         eligible;
  logic                         write_back;
  complex_t                     s4_fill;

  assign eligible = in_pilot && !in_segment_first && pilots_seen == PILOT_COUNT_W'(2);

  for (genvar t = 0; t < HISTORY; t++) begin : g_history
    logic shift;

    // Copy of in_valid
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || symbol_start) begin
        shift <= 1'b0;
      end else begin
        shift <= next_valid;
      end
    end

    if (t == 0) begin : g_newest
      always_ff @(posedge clk) begin
        if (shift) begin
          recent[t] <= in_value;
          filled[t] <= in_value;
        end
      end
    end else if (t == WRITE_BACK_SLOT) begin : g_write_back
      always_ff @(posedge clk) begin
        if (shift) begin
          recent[t] <= recent[t-1];
          filled[t] <= filled[t-1];
        end else if (write_back) begin
          filled[t] <= s4_fill;
        end
      end
    end else begin : g_older
      always_ff @(posedge clk) begin
        if (shift) begin
          recent[t] <= recent[t-1];
          filled[t] <= filled[t-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      pilots_seen <= '0;
    end else if (in_valid) begin
      if (in_segment_first) begin
        pilots_seen <= '0;
      end else if (in_pilot && pilots_seen != PILOT_COUNT_W'(2)) begin
        pilots_seen <= pilots_seen + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficients of the symbol's class
  // ---------------------------------------------------------------------------
  // The tables are read into registers every clock. The class is set at the
  // symbol start and the first entry follows many clocks later, so the products
  // never see a coefficient of the previous class. Each tap's registers carry
  // keep, because every bit is a function of the class alone and synthesis
  // otherwise merges equal bits across the taps into a few flops with a
  // thousand loads each.
  out_coef_t table_re     [     TAPS];
  out_coef_t table_im     [     TAPS];
  out_coef_t fill_table_re[FILL_TAPS];
  out_coef_t fill_table_im[FILL_TAPS];
  out_coef_t coef_re      [     TAPS];
  out_coef_t coef_im      [     TAPS];
  out_coef_t fill_coef_re [FILL_TAPS];
  out_coef_t fill_coef_im [FILL_TAPS];

  for (genvar t = 0; t < TAPS; t++) begin : g_tap
    cpd_est_outlier_rom u_rom (
        .fclass (fclass),
        .tap    (TAP_W'(t)),
        .coef_re(table_re[t]),
        .coef_im(table_im[t])
    );

    (* keep *)
    always_ff @(posedge clk) begin
      coef_re[t] <= table_re[t];
      coef_im[t] <= table_im[t];
    end
  end

  // Replacement of the entry two places back, from eight entries before it and
  // the two after it
  for (genvar t = 0; t < FILL_TAPS; t++) begin : g_fill_tap
    cpd_est_outlier_fill_rom u_rom (
        .fclass (fclass),
        .tap    (FILL_TAP_W'(t)),
        .coef_re(fill_table_re[t]),
        .coef_im(fill_table_im[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Shortened fill rows of the symbol's class
  // ---------------------------------------------------------------------------
  // The class-0 rows are rotated to the class once per symbol, through one
  // rotator. The first entry of a symbol follows the start by far more than
  // the CUT_STEPS + ROT_LATENCY clocks this takes.
  out_coef_t                   cut_re         [   CUT_ROWS] [CUT_TAPS];
  out_coef_t                   cut_im         [   CUT_ROWS] [CUT_TAPS];
  logic      [ CUT_STEP_W-1:0] cut_step;
  logic                        cut_row;
  logic      [ FILL_TAP_W-1:0] cut_tap;
  out_coef_t                   cut_rom_re;
  out_coef_t                   cut_rom_im;
  lag_t                        cut_lag;
  phase_t                      cut_phase;
  out_coef_t                   cut_rotated_re;
  out_coef_t                   cut_rotated_im;
  logic      [ROT_LATENCY-1:0] cut_pending;
  logic                        cut_pending_row[ROT_LATENCY];
  logic      [ FILL_TAP_W-1:0] cut_pending_tap[ROT_LATENCY];

  assign cut_row = (cut_step >= CUT_STEP_W'(CUT_TAPS));
  assign cut_tap = cut_row ? FILL_TAP_W'(cut_step - CUT_STEP_W'(CUT_TAPS)) : FILL_TAP_W'(cut_step);

  // Tap t of the row is the entry t places away, taps 0 to 7 before the entry
  always_comb begin
    if (cut_tap < FILL_TAP_W'(TAPS)) begin
      cut_lag = -lag_t'(cut_tap) - lag_t'(1);
    end else begin
      cut_lag = cut_row ? lag_t'(2) : lag_t'(1);
    end
  end

  assign cut_phase = phase_t'(int'(CLASS_TURN) * int'(fclass) * int'(cut_lag));

  cpd_est_outlier_cut_rom u_cut_rom (
      .row    (cut_row),
      .tap    (cut_tap),
      .coef_re(cut_rom_re),
      .coef_im(cut_rom_im)
  );

  cpd_est_rotator u_cut_rotator (
      .clk  (clk),
      .en   (1'b1),
      .in_i (cut_rom_re),
      .in_q (cut_rom_im),
      .phase(cut_phase),
      .out_i(cut_rotated_re),
      .out_q(cut_rotated_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      cut_step    <= '0;
      cut_pending <= '0;
    end else begin
      if (cut_step != CUT_STEP_W'(CUT_STEPS)) begin
        cut_step <= cut_step + 1'b1;
      end
      cut_pending <= {cut_pending[ROT_LATENCY-2:0], cut_step != CUT_STEP_W'(CUT_STEPS)};
    end
  end

  always_ff @(posedge clk) begin
    cut_pending_row[0] <= cut_row;
    cut_pending_tap[0] <= cut_tap;
    for (int n = 1; n < ROT_LATENCY; n++) begin
      cut_pending_row[n] <= cut_pending_row[n-1];
      cut_pending_tap[n] <= cut_pending_tap[n-1];
    end
    if (cut_pending[ROT_LATENCY-1]) begin
      cut_re[cut_pending_row[ROT_LATENCY-1]][cut_pending_tap[ROT_LATENCY-1]] <= cut_rotated_re;
      cut_im[cut_pending_row[ROT_LATENCY-1]][cut_pending_tap[ROT_LATENCY-1]] <= cut_rotated_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill row of the next entry
  // ---------------------------------------------------------------------------
  // The fill of entry j is formed as entry j + 2 arrives, and it leaves out
  // entries j + 1 and j + 2 where they are replaced without the tests. The row
  // is chosen a clock ahead from the writer's pipeline, so no select reaches
  // the multipliers. Each tap registers its own select: whether the next
  // entry is fixed, and whether the newest entry as of the next clock is.
  logic in_fixed;

  assign in_fixed = in_pilot && (in_screened || in_force || in_continual);

  for (genvar t = 0; t < FILL_TAPS; t++) begin : g_fill_row
    logic       next_fixed;
    logic       newest_fixed;
    logic [1:0] row_select;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || symbol_start) begin
        next_fixed   <= 1'b0;
        newest_fixed <= 1'b0;
      end else begin
        next_fixed <= ahead_fixed;
        if (next_valid) begin
          newest_fixed <= next_fixed;
        end
      end
    end

    out_coef_t cut_first_re;
    out_coef_t cut_first_im;
    out_coef_t cut_second_re;
    out_coef_t cut_second_im;
    out_coef_t full_re;
    out_coef_t full_im;

    if (t < TAPS) begin : g_before
      assign cut_first_re  = cut_re[0][t];
      assign cut_first_im  = cut_im[0][t];
      assign cut_second_re = cut_re[1][t];
      assign cut_second_im = cut_im[1][t];
      assign full_re       = table_re[t];
      assign full_im       = table_im[t];
    end else if (t == TAPS) begin : g_after
      assign cut_first_re  = cut_re[0][TAPS];
      assign cut_first_im  = cut_im[0][TAPS];
      assign cut_second_re = '0;
      assign cut_second_im = '0;
      assign full_re       = '0;
      assign full_im       = '0;
    end else begin : g_second_after
      assign cut_first_re  = '0;
      assign cut_first_im  = '0;
      assign cut_second_re = cut_re[1][TAPS];
      assign cut_second_im = cut_im[1][TAPS];
      assign full_re       = '0;
      assign full_im       = '0;
    end

    assign row_select = {newest_fixed, next_fixed};

    always_ff @(posedge clk) begin
      unique case (row_select)
        2'b00: begin
          fill_coef_re[t] <= fill_table_re[t];
          fill_coef_im[t] <= fill_table_im[t];
        end
        2'b01: begin
          fill_coef_re[t] <= cut_first_re;
          fill_coef_im[t] <= cut_first_im;
        end
        2'b10: begin
          fill_coef_re[t] <= cut_second_re;
          fill_coef_im[t] <= cut_second_im;
        end
        default: begin
          fill_coef_re[t] <= full_re;
          fill_coef_im[t] <= full_im;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1, the four real products of each tap
  // ---------------------------------------------------------------------------
  // The products are registered apart and combined in the sums of stage 2, so
  // no adder follows a multiplier within the clock. Stages 1 and 2 load at
  // every clock, because each is read only in the clock after an entry
  // reaches it, which keeps the entry valids off their registers.
  product_t re_i        [     TAPS];
  product_t im_q        [     TAPS];
  product_t re_q        [     TAPS];
  product_t im_i        [     TAPS];
  complex_t fill_input  [FILL_TAPS-1];
  product_t fill_re_i   [FILL_TAPS-1];
  product_t fill_im_q   [FILL_TAPS-1];
  product_t fill_re_q   [FILL_TAPS-1];
  product_t fill_im_i   [FILL_TAPS-1];
  entry_t   s1_entry;
  logic     s1_valid;

  for (genvar t = 0; t < TAPS; t++) begin : g_fill_before
    assign fill_input[t] = filled[t+2];
  end
  assign fill_input[TAPS] = recent[0];

  always_ff @(posedge clk) begin
    s1_entry <= '{
        value: in_value,
        pilot: in_pilot,
        eligible: eligible,
        held: in_force,
        fixed: in_fixed,
        tag: in_tag
    };
    for (int t = 0; t < TAPS; t++) begin
      re_i[t] <= product_t'(coef_re[t]) * product_t'(recent[t].i);
      im_q[t] <= product_t'(coef_im[t]) * product_t'(recent[t].q);
      re_q[t] <= product_t'(coef_re[t]) * product_t'(recent[t].q);
      im_i[t] <= product_t'(coef_im[t]) * product_t'(recent[t].i);
    end
    for (int t = 0; t < FILL_TAPS - 1; t++) begin
      fill_re_i[t] <= product_t'(fill_coef_re[t]) * product_t'(fill_input[t].i);
      fill_im_q[t] <= product_t'(fill_coef_im[t]) * product_t'(fill_input[t].q);
      fill_re_q[t] <= product_t'(fill_coef_re[t]) * product_t'(fill_input[t].q);
      fill_im_i[t] <= product_t'(fill_coef_im[t]) * product_t'(fill_input[t].i);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, half sums
  // ---------------------------------------------------------------------------
  half_t  half_re     [2];
  half_t  half_im     [2];
  half_t  fill_part_re[3];
  half_t  fill_part_im[3];
  half_t  next_half_re[2];
  half_t  next_half_im[2];
  half_t  next_fill_re[3];
  half_t  next_fill_im[3];
  entry_t s2_entry;
  logic   s2_valid;

  // Taps 0 to 3 and 4 to 7 of each table, and the fill taps after the entry
  always_comb begin
    for (int h = 0; h < 3; h++) begin
      next_fill_re[h] = '0;
      next_fill_im[h] = '0;
    end
    for (int h = 0; h < 2; h++) begin
      next_half_re[h] = '0;
      next_half_im[h] = '0;
      for (int t = 4 * h; t < 4 * h + 4; t++) begin
        next_half_re[h] += half_t'(re_i[t]) - half_t'(im_q[t]);
        next_half_im[h] += half_t'(re_q[t]) + half_t'(im_i[t]);
        next_fill_re[h] += half_t'(fill_re_i[t]) - half_t'(fill_im_q[t]);
        next_fill_im[h] += half_t'(fill_re_q[t]) + half_t'(fill_im_i[t]);
      end
    end
    next_fill_re[2] = half_t'(fill_re_i[TAPS]) - half_t'(fill_im_q[TAPS]);
    next_fill_im[2] = half_t'(fill_re_q[TAPS]) + half_t'(fill_im_i[TAPS]);
  end

  // The newest fill tap takes the entry from the stage 1 register, a clock
  // after the others, and its products join the sum in stage 3
  localparam int unsigned NEWEST = FILL_TAPS - 1;

  product_t  newest_re_i;
  product_t  newest_im_q;
  product_t  newest_re_q;
  product_t  newest_im_i;
  out_coef_t newest_coef_re;
  out_coef_t newest_coef_im;

  always_ff @(posedge clk) begin
    newest_coef_re <= fill_coef_re[NEWEST];
    newest_coef_im <= fill_coef_im[NEWEST];
    newest_re_i    <= product_t'(newest_coef_re) * product_t'(s1_entry.value.i);
    newest_im_q    <= product_t'(newest_coef_im) * product_t'(s1_entry.value.q);
    newest_re_q    <= product_t'(newest_coef_re) * product_t'(s1_entry.value.q);
    newest_im_i    <= product_t'(newest_coef_im) * product_t'(s1_entry.value.i);
    s2_entry       <= s1_entry;
    half_re        <= next_half_re;
    half_im        <= next_half_im;
    fill_part_re   <= next_fill_re;
    fill_part_im   <= next_fill_im;
  end

  // ---------------------------------------------------------------------------
  // Stage 3, prediction
  // ---------------------------------------------------------------------------
  complex_t predicted;
  complex_t fill;
  entry_t   s3_entry;
  logic     s3_valid;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_entry <= s2_entry;
      predicted.i <= round_sat(sum_t'(half_re[0]) + sum_t'(half_re[1]));
      predicted.q <= round_sat(sum_t'(half_im[0]) + sum_t'(half_im[1]));
      fill.i <= round_sat(
          sum_t'(fill_part_re[0]) + sum_t'(fill_part_re[1]) + sum_t'(fill_part_re[2]) +
          sum_t'(newest_re_i) - sum_t'(newest_im_q)
      );
      fill.q <= round_sat(
          sum_t'(fill_part_im[0]) + sum_t'(fill_part_im[1]) + sum_t'(fill_part_im[2]) +
          sum_t'(newest_re_q) + sum_t'(newest_im_i)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4, error energy and predicted power
  // ---------------------------------------------------------------------------
  out_diff_t               diff_i;
  out_diff_t               diff_q;
  logic      [ERROR_W-1:0] error;
  logic      [POWER_W-1:0] power;
  entry_t                  s4_entry;
  logic                    s4_valid;

  assign diff_i = out_diff_t'(s3_entry.value.i) - out_diff_t'(predicted.i);
  assign diff_q = out_diff_t'(s3_entry.value.q) - out_diff_t'(predicted.q);

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_entry <= s3_entry;
      s4_fill  <= fill;
      error    <= ERROR_W'(diff_i * diff_i) + ERROR_W'(diff_q * diff_q);
      power    <= POWER_W'(predicted.i * predicted.i) + POWER_W'(predicted.q * predicted.q);
    end
  end

  // ---------------------------------------------------------------------------
  // Decision against the two pilots before
  // ---------------------------------------------------------------------------
  logic [ERROR_W-1:0] previous_error[2];
  logic [ERROR_W-1:0] reference;
  logic               stands_out;
  logic               forced;
  logic               outlier;

  assign reference = (previous_error[0] > previous_error[1]) ? previous_error[0] : previous_error[1];
  assign stands_out = s4_entry.eligible && LIMIT_W'(error) > (LIMIT_W'(reference) << 6);
  assign forced = s4_entry.pilot && s4_entry.held;
  assign outlier = s4_entry.fixed || (stands_out && LIMIT_W'(error) > LIMIT_W'(power >> 2));

  always_ff @(posedge clk) begin
    if (s4_valid && s4_entry.pilot) begin
      previous_error[0] <= error;
      previous_error[1] <= previous_error[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Slot n mod 4 holds entry n. An outlier holds the head until the entry two
  // places after it reaches stage 4 with its replacement. Later entries queue
  // behind it and drain in the writer's gaps, so at most three slots are used.
  complex_t                   queue_value   [QUEUE_DEPTH];
  logic                       queue_standout[QUEUE_DEPTH];
  level_t                     queue_level   [QUEUE_DEPTH];
  logic                       queue_forced  [QUEUE_DEPTH];
  logic                       queue_fixed   [QUEUE_DEPTH];
  logic     [      TAG_W-1:0] queue_tag     [QUEUE_DEPTH];
  logic     [QUEUE_DEPTH-1:0] queue_pending;
  logic     [  QUEUE_PTR_W:0] queue_wr;
  logic     [  QUEUE_PTR_W:0] queue_rd;
  logic     [QUEUE_PTR_W-1:0] write_slot;
  logic     [QUEUE_PTR_W-1:0] fill_slot;
  logic     [QUEUE_PTR_W-1:0] read_slot;

  assign write_slot = queue_wr[QUEUE_PTR_W-1:0];
  assign fill_slot = write_slot - QUEUE_PTR_W'(2);
  assign read_slot = queue_rd[QUEUE_PTR_W-1:0];
  assign out_valid = (queue_wr != queue_rd) && !queue_pending[read_slot];
  assign out_value = queue_value[read_slot];
  assign out_standout = queue_standout[read_slot];
  assign out_level = queue_level[read_slot];
  assign out_tag = queue_tag[read_slot];

  always_ff @(posedge clk) begin
    if (!rst_n || symbol_start) begin
      queue_pending <= '0;
      queue_wr      <= '0;
      queue_rd      <= '0;
    end else begin
      if (s4_valid) begin
        queue_pending[write_slot] <= outlier;
        queue_wr                  <= queue_wr + 1'b1;
        if (queue_pending[fill_slot]) begin
          queue_pending[fill_slot] <= 1'b0;
        end
      end
      if (out_valid) begin
        queue_rd <= queue_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      queue_value[write_slot]    <= s4_entry.value;
      queue_standout[write_slot] <= stands_out && !outlier;
      queue_level[write_slot]    <= level_of(LEVEL_IN_W'(error));
      queue_forced[write_slot]   <= forced;
      queue_fixed[write_slot]    <= s4_entry.fixed;
      queue_tag[write_slot]      <= s4_entry.tag;
      if (queue_pending[fill_slot]) begin
        queue_value[fill_slot] <= s4_fill;
      end
    end
  end

  assign write_back = s4_valid && queue_pending[fill_slot] && queue_fixed[fill_slot];

  // A forced entry is reported when its replacement arrives, unless the fill
  // read an entry after it that the tests replace
  logic [QUEUE_PTR_W-1:0] after_slot;
  logic                   tested_after;

  assign after_slot = fill_slot + 1'b1;
  assign tested_after = (queue_pending[after_slot] && !queue_fixed[after_slot]) ||
                        (outlier && !s4_entry.fixed);
  assign forced_valid = s4_valid && queue_pending[fill_slot] && queue_forced[fill_slot] &&
                        !tested_after;
  assign forced_raw   = queue_value[fill_slot];
  assign forced_fill  = s4_fill;

endmodule
