// =============================================================================
// cpd_fe_dc.sv : DC offset removal loop
// =============================================================================

module cpd_fe_dc
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input in_sample_t in_i,
    input in_sample_t in_q,

    input logic                      freeze,
    input logic                      override,
    input logic       [SHIFT4_W-1:0] shift,
    input fe_sample_t                value_i,
    input fe_sample_t                value_q,

    // pilot hold
    input  logic                             bw6,
    input  carrier_t                         window_start,
    input  logic signed  [        NCO_W-1:0] word,
    input  input_index_t                     sample_index,
    input  logic                             guard_set,
    input  logic                             guard_gi128,
    input  logic                             boundary_framed,
    input  logic                             boundary_gi128,
    input  input_index_t                     boundary_base,
    output logic                             held,
    output carrier_t                         held_carrier,
    output logic signed  [DC_DISTANCE_W-1:0] held_distance,
    output logic         [    DC_TURN_W-1:0] held_turn_64,
    output logic         [    DC_TURN_W-1:0] held_turn_32,
    output logic         [    DC_ZONE_W-1:0] held_zone,

    // ratio of a DC report, applied with this sample
    input  logic                          report_apply,
    input  logic signed [DC_OFFSET_W-1:0] report_offset_i,
    input  logic signed [DC_OFFSET_W-1:0] report_offset_q,
    input  logic signed [     DC_Q_W-1:0] report_i,
    input  logic signed [     DC_Q_W-1:0] report_q,
    output logic                          step_taken,
    output logic signed [  DC_DIFF_W-1:0] step_distance_i,
    output logic signed [  DC_DIFF_W-1:0] step_distance_q,

    output logic       out_valid,
    output fe_sample_t out_i,
    output fe_sample_t out_q,
    output fe_sample_t offset_i,
    output fe_sample_t offset_q
);

  localparam int unsigned LIFT_W = $clog2(DC_FRAC + 1);
  localparam int unsigned GEAR_W = $clog2(DC_GEAR_LAST + 1);
  localparam int unsigned DIFF_W = FE_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + DC_Q_W;
  localparam int unsigned CHANGE_W = PRODUCT_W + 2 - DC_STEP_SHIFT;
  localparam int unsigned TOTAL_W = CHANGE_W + DC_STEP_LIFT + 1;

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CHANGE_W-1:0] change_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam total_t ACC_MAX = total_t'({1'b0, {(DC_ACC_W - 1) {1'b1}}});
  localparam total_t ACC_MIN = -ACC_MAX - 1;

  function automatic logic [GEAR_W-1:0] leading_one(input logic [DC_COUNT_W-1:0] value);
    leading_one = '0;
    for (int unsigned n = 0; n < DC_COUNT_W; n++) begin
      if (value[n]) begin
        leading_one = GEAR_W'(n);
      end
    end
  endfunction

  in_sample_t                  sample       [2];
  fe_sample_t                  value        [2];
  fe_sample_t                  offset       [2];
  fe_sample_t                  diff         [2];
  fe_sample_t                  estimate     [2];
  fe_sample_t                  latched      [2];
  fe_sample_t                  in_use       [2];
  fe_sample_t                  loop_error   [2];
  fe_sample_t                  result       [2];
  dc_acc_t                     acc          [2];
  dc_acc_t                     mean         [2];
  fe_sample_t                  level        [2];
  fe_sample_t                  mean_error   [2];
  diff_t                       distance     [2];
  product_t                    term         [4];
  change_t                     change       [2];

  dc_acc_t                     shifted      [2];
  dc_acc_t                     term_geared  [2];
  dc_acc_t                     term_slow    [2];

  logic                        update_valid;
  logic                        update_wait;
  logic                        update_last;
  logic       [    LIFT_W-1:0] update_lift;
  logic       [    LIFT_W-1:0] shift_lift;
  logic       [    GEAR_W-1:0] gear;
  logic       [    GEAR_W-1:0] gear_last;
  logic       [    GEAR_W-1:0] gear_used;
  logic       [  SHIFT4_W-1:0] shift_taken;
  logic                        gear_valid;
  logic                        geared;
  logic                        latch_enable;
  logic                        loop_taken;
  logic                        count_step;
  logic       [DC_COUNT_W-1:0] count;
  logic                        age_take;
  logic       [  DC_AGE_W-1:0] age;
  logic                        entry_added;
  logic                        mean_valid;
  logic                        report_valid;
  logic                        report_wait;
  logic                        report_last;
  logic                        hold_valid;
  logic                        hold;
  logic                        stop;
  logic                        take;
  logic                        latch_next;

  assign sample[0] = in_i;
  assign sample[1] = in_q;
  assign value[0]  = value_i;
  assign value[1]  = value_q;

  // ---------------------------------------------------------------------------
  // Pilot at tuner 0 Hz
  // ---------------------------------------------------------------------------
  cpd_fe_dc_hold u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_valid   (in_valid),
      .sample_index   (sample_index),
      .word           (word),
      .bw6            (bw6),
      .window_start   (window_start),
      .age            (age),
      .entry_added    (entry_added),
      .guard_set      (guard_set),
      .guard_gi128    (guard_gi128),
      .boundary_framed(boundary_framed),
      .boundary_gi128 (boundary_gi128),
      .boundary_base  (boundary_base),
      .hold_valid     (hold_valid),
      .hold           (hold),
      .stop           (stop),
      .zone           (held_zone),
      .take           (take),
      .carrier        (held_carrier),
      .distance       (held_distance),
      .turn_64        (held_turn_64),
      .turn_32        (held_turn_32)
  );

  assign held = hold;

  // ---------------------------------------------------------------------------
  // Correction, loop and input mean
  // ---------------------------------------------------------------------------
  for (genvar n = 0; n < 2; n++) begin : g_part

    // Correction in use, taken from the loop at sample J of a framed boundary
    assign estimate[n] = acc[n][DC_ACC_W-1-:FE_W];
    assign in_use[n]   = (latch_next && latch_enable) ? estimate[n] : latched[n];

    assign offset[n] = override ? value[n] : in_use[n];
    assign diff[n]   = saturate((wide_t'(sample[n]) <<< IN_SHIFT) - wide_t'(offset[n]));
    assign level[n]  = mean[n][DC_ACC_W-1-:FE_W];

    always_ff @(posedge clk) begin
      if (in_valid) begin
        result[n]     <= diff[n];
        loop_error[n] <= saturate((wide_t'(sample[n]) <<< IN_SHIFT) - wide_t'(estimate[n]));
        mean_error[n] <= saturate((wide_t'(sample[n]) <<< IN_SHIFT) - wide_t'(level[n]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || override) begin
        latched[n] <= value[n];
      end else if (in_valid && latch_next && latch_enable) begin
        latched[n] <= estimate[n];
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid && report_apply) begin
        distance[n] <= diff_t'(level[n]) - diff_t'(offset[n]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || override) begin
        mean[n] <= dc_acc_t'(value[n]) <<< DC_FRAC;
      end else if (mean_valid) begin
        mean[n] <= mean[n] + (dc_acc_t'(mean_error[n]) <<< DC_MEAN_LIFT);
      end
    end

    // Both loop terms are shifted ahead, because the hold decision that picks
    // one arrives only in the last clock of the sample. One shifter forms the
    // term of the last gear in the second clock and that of the count in the
    // third.
    assign shifted[n] = dc_acc_t'(loop_error[n]) <<< shift_lift;

    always_ff @(posedge clk) begin
      if (gear_valid) begin
        term_slow[n] <= shifted[n];
      end
      if (update_wait) begin
        term_geared[n] <= shifted[n];
      end
    end

    // The update lands three clocks after the sample, together with its hold
    // decision. Samples are at least four clocks apart, so the next sample
    // still sees it.
    total_t stepped;

    assign stepped = total_t'(acc[n]) + (total_t'(change[n]) <<< DC_STEP_LIFT);

    always_ff @(posedge clk) begin
      if (!rst_n || override) begin
        acc[n] <= dc_acc_t'(value[n]) <<< DC_FRAC;
      end else if (hold_valid && stop && report_last) begin
        if (stepped > ACC_MAX) begin
          acc[n] <= dc_acc_t'(ACC_MAX);
        end else if (stepped < ACC_MIN) begin
          acc[n] <= dc_acc_t'(ACC_MIN);
        end else begin
          acc[n] <= dc_acc_t'(stepped);
        end
      end else if (loop_taken) begin
        acc[n] <= acc[n] + (hold ? term_slow[n] : term_geared[n]);
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Report step, (M - D) times the ratio
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (report_valid) begin
      term[0] <= product_t'(distance[0]) * product_t'(report_i);
      term[1] <= product_t'(distance[1]) * product_t'(report_q);
      term[2] <= product_t'(distance[0]) * product_t'(report_q);
      term[3] <= product_t'(distance[1]) * product_t'(report_i);
    end
  end

  always_ff @(posedge clk) begin
    if (report_wait) begin
      change[0] <= change_t'((PRODUCT_W + 1)'(term[0]) - (PRODUCT_W + 1)'(term[1]) >>> DC_STEP_SHIFT) +
                   change_t'(report_offset_i);
      change[1] <= change_t'((PRODUCT_W + 1)'(term[2]) + (PRODUCT_W + 1)'(term[3]) >>> DC_STEP_SHIFT) +
                   change_t'(report_offset_q);
    end
  end

  // The correction takes the estimate from input sample 2^13 on, because a
  // mean of less than a useful period is worse than the preset
  logic primed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed <= 1'b0;
    end else if (in_valid && sample_index[$bits(input_index_t)-1:DC_GEAR_TAKEN] != '0) begin
      primed <= 1'b1;
    end
  end

  assign latch_enable = !freeze &&
                        (primed || sample_index[$bits(input_index_t)-1:DC_GEAR_TAKEN] != '0);

  // The hold unit takes the guard of a boundary at sample J - 1, so the
  // correction changes with the sample after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_next <= 1'b0;
    end else if (in_valid) begin
      latch_next <= take;
    end
  end

  // ---------------------------------------------------------------------------
  // Gears, gain 2^-floor(log2 count) down to 2^-(shift + 8)
  // ---------------------------------------------------------------------------
  // Set at the end of the first clock of sample J, so that the later clocks
  // of that sample see it and those of every earlier sample do not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geared <= 1'b0;
    end else if (in_valid && latch_next) begin
      geared <= 1'b1;
    end
  end

  assign loop_taken = update_last && !(hold_valid && stop);
  assign count_step = loop_taken && geared && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= DC_COUNT_W'(1);
    end else if (override) begin
      count <= DC_COUNT_MAX;
    end else if (count_step && count != DC_COUNT_MAX) begin
      count <= count + 1'b1;
    end
  end

  // A loop update lands in the last clock of its sample, so the gear of the
  // next sample is ready from its second clock on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear <= '0;
    end else begin
      gear <= leading_one(count);
    end
  end

  assign gear_last  = GEAR_W'(shift_taken) + GEAR_W'(DC_SHIFT_BASE);
  assign shift_lift = gear_valid ? LIFT_W'(DC_FRAC) - LIFT_W'(gear_last) : update_lift;
  assign gear_used  = (geared && gear < gear_last) ? gear : gear_last;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      shift_taken <= shift;
    end
  end

  always_ff @(posedge clk) begin
    if (gear_valid) begin
      update_lift <= LIFT_W'(DC_FRAC) - LIFT_W'(gear_used);
    end
  end

  // ---------------------------------------------------------------------------
  // Age of the latched correction
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_take <= 1'b0;
    end else begin
      age_take <= in_valid && latch_next && latch_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (age_take) begin
      age <= (gear <= gear_last) ? DC_AGE_W'(gear) : DC_AGE_W'(gear_last) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      gear_valid   <= 1'b0;
      update_valid <= 1'b0;
      update_wait  <= 1'b0;
      update_last  <= 1'b0;
      mean_valid   <= 1'b0;
      report_valid <= 1'b0;
      report_wait  <= 1'b0;
      report_last  <= 1'b0;
    end else begin
      out_valid    <= in_valid;
      gear_valid   <= in_valid;
      update_valid <= in_valid && !freeze && !override;
      update_wait  <= update_valid;
      update_last  <= update_wait;
      mean_valid   <= in_valid;
      report_valid <= in_valid && report_apply && !freeze && !override;
      report_wait  <= report_valid;
      report_last  <= report_wait;
    end
  end

  // The step is taken with the hold decision of its sample
  assign step_taken      = hold_valid && stop && report_last && !override;
  assign step_distance_i = distance[0];
  assign step_distance_q = distance[1];

  assign out_i           = result[0];
  assign out_q           = result[1];
  assign offset_i        = offset[0];
  assign offset_q        = offset[1];

  // First report step of the run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_added <= 1'b0;
    end else if (step_taken) begin
      entry_added <= 1'b1;
    end
  end

endmodule
