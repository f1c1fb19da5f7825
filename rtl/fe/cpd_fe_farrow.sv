// =============================================================================
// cpd_fe_farrow.sv : cubic Farrow interpolator datapath
// =============================================================================

module cpd_fe_farrow
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input fe_sample_t             in_i,
    input fe_sample_t             in_q,
    input logic                   fire,
    input logic signed [MU_W-1:0] mu_offset,

    output logic    out_valid,
    output interp_t out_i,
    output interp_t out_q
);

  localparam int unsigned BRANCH_IDX_W = $clog2(BRANCHES);
  localparam int unsigned COEF_LOW_W = COEF_W / 2;
  localparam int unsigned COEF_HIGH_W = COEF_W - COEF_LOW_W;
  localparam int unsigned HIGH_W = PAIR_W + COEF_HIGH_W;
  localparam int unsigned LOW_W = PAIR_W + COEF_LOW_W;
  localparam int unsigned MU_LOW_W = MU_W / 2;
  localparam int unsigned MU_HIGH_W = MU_W - MU_LOW_W;
  localparam int unsigned CUBE_PART_W = POWER_W + MU_HIGH_W;
  localparam int unsigned WEIGHT_LOW_W = POWER_W / 2;
  localparam int unsigned WEIGHT_HIGH_W = POWER_W - WEIGHT_LOW_W;
  localparam int unsigned TERM_HIGH_W = BRANCH_W + WEIGHT_HIGH_W;
  localparam int unsigned TERM_LOW_W = BRANCH_W + WEIGHT_LOW_W;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [COEF_HIGH_W-1:0] coef_high_t;
  typedef logic [COEF_LOW_W-1:0] coef_low_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;
  typedef logic signed [POWER_W-1:0] power_t;
  typedef logic signed [CUBE_PART_W-1:0] cube_part_t;
  typedef logic signed [WEIGHT_HIGH_W-1:0] weight_high_t;
  typedef logic [WEIGHT_LOW_W-1:0] weight_low_t;
  typedef logic signed [TERM_HIGH_W-1:0] term_high_t;
  typedef logic signed [TERM_LOW_W-1:0] term_low_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [BRANCH_IDX_W-1:0] branch_idx_t;

  localparam power_t POWER_ONE = power_t'(2 ** POWER_SHIFT);
  localparam branch_idx_t LAST_BRANCH = branch_idx_t'(BRANCHES - 1);

  // Newest sample at TAPS-1, so x[b+k] sits at HALF_TAPS-1+k
  fe_sample_t                     line_i         [        TAPS];
  fe_sample_t                     line_q         [        TAPS];

  logic                           fire_q;
  logic signed [        MU_W-1:0] mu_q;
  logic signed [      2*MU_W-1:0] mu_square;
  logic signed [   MU_HIGH_W-1:0] mu_high;
  logic        [    MU_LOW_W-1:0] mu_low;
  power_t                         square;
  cube_part_t                     cube_high;
  cube_part_t                     cube_low;
  power_t                         cube;

  pair_t                          pair_sum_i     [   HALF_TAPS];
  pair_t                          pair_sum_q     [   HALF_TAPS];
  pair_t                          pair_diff_i    [   HALF_TAPS];
  pair_t                          pair_diff_q    [   HALF_TAPS];

  logic                           branch_run;
  branch_idx_t                    branch;
  branch_idx_t                    branch_next;
  coef_t                          table_coef     [   HALF_TAPS];
  pair_t                          operand_i      [   HALF_TAPS];
  pair_t                          operand_q      [   HALF_TAPS];

  logic                           product_valid;
  branch_idx_t                    product_branch;
  high_t                          high_i         [   HALF_TAPS];
  high_t                          high_q         [   HALF_TAPS];
  low_t                           low_i          [   HALF_TAPS];
  low_t                           low_q          [   HALF_TAPS];
  wide_t                          tap_sum_i;
  wide_t                          tap_sum_q;

  logic                           branch_valid;
  branch_idx_t                    branch_index;
  branch_t                        branch_i;
  branch_t                        branch_q;

  power_t                         power          [1:BRANCHES-1];
  power_t                         weight_next;

  logic                           term_valid;
  branch_idx_t                    term_branch;
  term_high_t                     term_high_i;
  term_high_t                     term_high_q;
  term_low_t                      term_low_i;
  term_low_t                      term_low_q;
  wide_t                          term_i;
  wide_t                          term_q;

  sum_t                           total_i;
  sum_t                           total_q;

  // ---------------------------------------------------------------------------
  // Delay line and interpolation point
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        line_i[tap] <= '0;
        line_q[tap] <= '0;
      end
    end else if (in_valid) begin
      for (int tap = 0; tap < TAPS - 1; tap++) begin
        line_i[tap] <= line_i[tap+1];
        line_q[tap] <= line_q[tap+1];
      end
      line_i[TAPS-1] <= in_i;
      line_q[TAPS-1] <= in_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      mu_q <= mu_offset;
    end
  end

  // Powers of mu'. The square has a multiplier of its own. The cube is
  // formed as two half products in the clock after the square and summed a
  // clock later, because its weight is first used three clocks after that.
  assign mu_square = mu_q * mu_q;
  assign mu_high   = mu_q[MU_W-1:MU_LOW_W];
  assign mu_low    = mu_q[MU_LOW_W-1:0];

  always_ff @(posedge clk) begin
    if (fire_q) begin
      square <= power_t'(round_shift(wide_t'(mu_square), POWER_SHIFT));
    end
    if (branch_run && branch == '0) begin
      cube_high <= square * mu_high;
      cube_low  <= square * $signed({1'b0, mu_low});
    end
    if (product_valid && product_branch == '0) begin
      cube     <= power_t'(round_shift((wide_t'(cube_high) <<< MU_LOW_W) + wide_t'(cube_low),
                                       POWER_SHIFT));
      power[1] <= power_t'(mu_q);
      power[2] <= square;
    end
    if (product_valid && product_branch == 2'd1) begin
      power[3] <= cube;
    end
  end

  // ---------------------------------------------------------------------------
  // Symmetric pairs
  // ---------------------------------------------------------------------------

  // The line holds still from the clock after the fire until the clock in
  // which the next sample arrives, at least four clocks after the fire. All
  // four branch operands are loaded in that window, so the pairs are formed
  // from the line itself.
  for (genvar k = 0; k < HALF_TAPS; k++) begin : g_pair
    assign pair_sum_i[k]  = pair_t'(line_i[HALF_TAPS+k]) + pair_t'(line_i[HALF_TAPS-1-k]);
    assign pair_sum_q[k]  = pair_t'(line_q[HALF_TAPS+k]) + pair_t'(line_q[HALF_TAPS-1-k]);
    assign pair_diff_i[k] = pair_t'(line_i[HALF_TAPS+k]) - pair_t'(line_i[HALF_TAPS-1-k]);
    assign pair_diff_q[k] = pair_t'(line_q[HALF_TAPS+k]) - pair_t'(line_q[HALF_TAPS-1-k]);
  end

  // ---------------------------------------------------------------------------
  // Branch filters, one branch per clock over four clocks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      branch_run <= 1'b0;
      branch     <= '0;
    end else if (fire_q) begin
      branch_run <= 1'b1;
      branch     <= '0;
    end else if (branch_run) begin
      branch_run <= (branch != LAST_BRANCH);
      branch     <= branch + 1'b1;
    end
  end

  // Taps and operand of the coming branch. The operands, coefficient copies
  // and products below load in every clock without an enable. Each is read
  // only in the clock after a branch clock formed it, so the branch strobes
  // need not fan out to every bit of them.
  assign branch_next = fire_q ? '0 : branch + 1'b1;

  cpd_fe_farrow_rom u_rom (
      .branch(branch_next),
      .tap_1 (table_coef[0]),
      .tap_2 (table_coef[1]),
      .tap_3 (table_coef[2]),
      .tap_4 (table_coef[3])
  );

  // Even branches take sums, odd branches differences
  for (genvar k = 0; k < HALF_TAPS; k++) begin : g_tap
    always_ff @(posedge clk) begin
      operand_i[k] <= branch_next[0] ? pair_diff_i[k] : pair_sum_i[k];
      operand_q[k] <= branch_next[0] ? pair_diff_q[k] : pair_sum_q[k];
    end

    // Each product is split at the middle of the coefficient, and each of
    // the four multipliers takes its own copy of its coefficient half. The
    // halves are summed with the taps in the next stage.
    for (genvar part = 0; part < 2; part++) begin : g_part
      coef_high_t coef_high;
      coef_low_t  coef_low;

      (* keep *)
      always_ff @(posedge clk) begin
        coef_high <= table_coef[k][COEF_W-1:COEF_LOW_W];
        coef_low  <= table_coef[k][COEF_LOW_W-1:0];
      end

      if (part == 0) begin : g_i
        always_ff @(posedge clk) begin
          high_i[k] <= operand_i[k] * coef_high;
          low_i[k]  <= operand_i[k] * $signed({1'b0, coef_low});
        end
      end else begin : g_q
        always_ff @(posedge clk) begin
          high_q[k] <= operand_q[k] * coef_high;
          low_q[k]  <= operand_q[k] * $signed({1'b0, coef_low});
        end
      end
    end
  end

  // Tap sums
  always_comb begin
    tap_sum_i = '0;
    tap_sum_q = '0;
    for (int k = 0; k < HALF_TAPS; k++) begin
      tap_sum_i = tap_sum_i + (wide_t'(high_i[k]) <<< COEF_LOW_W) + wide_t'(low_i[k]);
      tap_sum_q = tap_sum_q + (wide_t'(high_q[k]) <<< COEF_LOW_W) + wide_t'(low_q[k]);
    end
  end

  // Weight of the coming branch, so that the term multiply starts from flops
  always_comb begin
    case (product_branch)
      2'd0:    weight_next = POWER_ONE;
      2'd1:    weight_next = power[1];
      2'd2:    weight_next = power[2];
      default: weight_next = power[3];
    endcase
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      branch_index <= product_branch;
      branch_i <= branch_t'(round_shift(tap_sum_i, BRANCH_SHIFT));
      branch_q <= branch_t'(round_shift(tap_sum_q, BRANCH_SHIFT));
    end
  end

  // ---------------------------------------------------------------------------
  // Polynomial in mu'
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (branch_valid) begin
      term_branch <= branch_index;
    end
  end

  // The terms are split at the middle of the weight in the same way as the
  // tap products, and each multiplier takes its own copy of its weight half.
  for (genvar part = 0; part < 2; part++) begin : g_term
    weight_high_t weight_high;
    weight_low_t  weight_low;

    (* keep *)
    always_ff @(posedge clk) begin
      if (product_valid) begin
        weight_high <= weight_next[POWER_W-1:WEIGHT_LOW_W];
        weight_low  <= weight_next[WEIGHT_LOW_W-1:0];
      end
    end

    if (part == 0) begin : g_i
      always_ff @(posedge clk) begin
        term_high_i <= branch_i * weight_high;
        term_low_i  <= branch_i * $signed({1'b0, weight_low});
      end
    end else begin : g_q
      always_ff @(posedge clk) begin
        term_high_q <= branch_q * weight_high;
        term_low_q  <= branch_q * $signed({1'b0, weight_low});
      end
    end
  end

  assign term_i = (wide_t'(term_high_i) <<< WEIGHT_LOW_W) + wide_t'(term_low_i);
  assign term_q = (wide_t'(term_high_q) <<< WEIGHT_LOW_W) + wide_t'(term_low_q);

  always_ff @(posedge clk) begin
    if (term_valid) begin
      if (term_branch == '0) begin
        total_i <= sum_t'(term_i);
        total_q <= sum_t'(term_q);
      end else begin
        total_i <= total_i + sum_t'(term_i);
        total_q <= total_q + sum_t'(term_q);
      end
      if (term_branch == LAST_BRANCH) begin
        out_i <= interp_t'(round_shift(wide_t'(total_i) + term_i, POWER_SHIFT));
        out_q <= interp_t'(round_shift(wide_t'(total_q) + term_q, POWER_SHIFT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_q         <= 1'b0;
      product_valid  <= 1'b0;
      product_branch <= '0;
      branch_valid   <= 1'b0;
      term_valid     <= 1'b0;
      out_valid      <= 1'b0;
    end else begin
      fire_q         <= fire;
      product_valid  <= branch_run;
      product_branch <= branch;
      branch_valid   <= product_valid;
      term_valid     <= branch_valid;
      out_valid      <= term_valid && (term_branch == LAST_BRANCH);
    end
  end

endmodule
