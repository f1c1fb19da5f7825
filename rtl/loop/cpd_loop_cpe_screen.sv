// =============================================================================
// cpd_loop_cpe_screen.sv : pair screen and coarse ramp of a manual pass
// =============================================================================

module cpd_loop_cpe_screen
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // every pilot phase of the pass is stored
    input  logic                           start,
    // the pass in the store ended and was not a preamble
    input  logic                           filter_commit,
    // manual mode
    input  logic                           screen,
    input  logic         [    COUNT_W-1:0] count,
    input  pilot_phase_t                   slot_turn    [CP_SLOTS],
    input  logic         [  SPACING_W-1:0] slot_spacing [CP_SLOTS],
    input  logic                           slot_near    [CP_SLOTS],
    input  logic         [   CP_SLOTS-1:0] keep_mask,
    input  logic         [   CP_SLOTS-1:0] sum_mask,
    // pilots the screen leaves out of the CPE sum
    output logic         [   CP_SLOTS-1:0] screen_out,
    // negated ramp gain of the coarse timing
    output logic                           gain_ready,
    output logic signed  [RAMP_GAIN_W-1:0] gain,
    output logic                           busy
);

  localparam int unsigned WINDOW = LANES + 6;  // slots 4g - 3 to 4g + 6
  localparam int unsigned REACH = 3;  // window position of pair 4g
  localparam int unsigned KEPT = WINDOW - LANES;  // positions shifted on from the last group
  localparam int unsigned AHEAD = 2;  // forward partners j + 2 and j + 3
  localparam int unsigned CROSS_W = PILOT_PHASE_W + SPACING_W;
  localparam int unsigned SCALE_W = 2 * SPACING_W + 1;
  localparam int unsigned GAP_W = CROSS_W + 3;
  localparam int unsigned SQUARE_W = 2 * SPACING_W;
  localparam int unsigned TALLY_W = COUNT_W;

  typedef logic signed [PILOT_PHASE_W-1:0] turn_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [GAP_W-1:0] gap_t;
  typedef logic [SCALE_W-1:0] scale_t;

  // ---------------------------------------------------------------------------
  // Scan, one group per clock
  // ---------------------------------------------------------------------------
  logic               scan_active;
  logic [GROUP_W-1:0] scan_group;
  logic [GROUP_W-1:0] last_group;
  logic [COUNT_W-1:0] count_less;

  assign count_less = count - 1'b1;
  assign last_group = GROUP_W'(count_less >> LANE_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_group  <= '0;
    end else if (start) begin
      scan_active <= 1'b1;
      scan_group  <= '0;
    end else if (scan_active) begin
      if (scan_group == last_group) begin
        scan_active <= 1'b0;
      end
      scan_group <= scan_group + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window of pairs
  // ---------------------------------------------------------------------------
  // Pair j joins slots j - 1 and j, and window position p holds pair 4g - 3 + p. Each
  // group reads pairs 4g + 3 to 4g + 6 and shifts the others on from the last group, so
  // only four slot reads are needed. Pairs 1 and 2 start the window at fixed slots.
  logic                  read_valid;
  logic                  read_first;
  logic                  read_last;
  logic  [  GROUP_W-1:0] read_group;
  turn_t                 read_turn     [WINDOW];
  logic  [SPACING_W-1:0] read_spacing  [WINDOW];
  logic  [   WINDOW-1:0] read_used;
  logic  [   WINDOW-1:0] read_summed;
  logic  [   SLOT_W-1:0] fetch_slot    [ LANES];
  logic  [    LANES-1:0] fetch_in_pass;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [COUNT_W:0] pair;

      pair                = (COUNT_W + 1)'({scan_group, LANE_W'(0)}) + (COUNT_W + 1)'(lane + REACH);
      fetch_in_pass[lane] = pair < (COUNT_W + 1)'(count);
      fetch_slot[lane]    = SLOT_W'(pair);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= scan_active;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_active) begin
      read_first <= (scan_group == '0);
      read_last  <= (scan_group == last_group);
      read_group <= scan_group;
      for (int lane = 0; lane < LANES; lane++) begin
        read_turn[KEPT+lane] <= turn_t'(slot_turn[fetch_slot[lane]]);
        read_spacing[KEPT+lane] <= slot_spacing[fetch_slot[lane]];
        read_used[KEPT+lane]    <= fetch_in_pass[lane] && slot_near[fetch_slot[lane]]
                                && keep_mask[fetch_slot[lane]]
                                && keep_mask[fetch_slot[lane]-1'b1];
        read_summed[KEPT+lane]  <= fetch_in_pass[lane] && slot_near[fetch_slot[lane]]
                                && sum_mask[fetch_slot[lane]]
                                && sum_mask[fetch_slot[lane]-1'b1];
      end
      if (scan_group == '0) begin
        for (int position = 0; position < KEPT; position++) begin
          read_turn[position]    <= '0;
          read_spacing[position] <= '0;
          read_used[position]    <= 1'b0;
          read_summed[position]  <= 1'b0;
        end
        for (int pair = 1; pair < KEPT - REACH; pair++) begin
          read_turn[pair+REACH] <= turn_t'(slot_turn[pair]);
          read_spacing[pair+REACH] <= slot_spacing[pair];
          read_used[pair+REACH]    <= (COUNT_W'(pair) < count) && slot_near[pair]
                                     && keep_mask[pair] && keep_mask[pair-1];
          read_summed[pair+REACH]  <= (COUNT_W'(pair) < count) && slot_near[pair]
                                     && sum_mask[pair] && sum_mask[pair-1];
        end
      end else begin
        for (int position = 0; position < KEPT; position++) begin
          read_turn[position]    <= read_turn[position+LANES];
          read_spacing[position] <= read_spacing[position+LANES];
          read_used[position]    <= read_used[position+LANES];
          read_summed[position]  <= read_summed[position+LANES];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cross products of each pair with the pairs two and three above it
  // ---------------------------------------------------------------------------
  logic                  cross_valid;
  logic                  cross_first;
  logic                  cross_last;
  logic   [ GROUP_W-1:0] cross_group;
  cross_t                cross_own     [LANES] [AHEAD];
  cross_t                cross_partner [LANES] [AHEAD];
  scale_t                cross_scale   [LANES] [AHEAD];
  logic   [   AHEAD-1:0] cross_compared[LANES];
  logic   [   LANES-1:0] cross_used;
  logic   [   LANES-1:0] cross_summed;
  cross_t                cross_term_a  [LANES];
  logic   [SQUARE_W-1:0] cross_term_b  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_valid <= 1'b0;
    end else begin
      cross_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      cross_first <= read_first;
      cross_last  <= read_last;
      cross_group <= read_group;
      for (int lane = 0; lane < LANES; lane++) begin
        cross_used[lane]   <= read_used[lane+REACH];
        cross_summed[lane] <= read_summed[lane+REACH];
        cross_term_a[lane] <= read_turn[lane+REACH] * $signed({1'b0, read_spacing[lane+REACH]});
        cross_term_b[lane] <= read_spacing[lane+REACH] * read_spacing[lane+REACH];
        for (int ahead = 0; ahead < AHEAD; ahead++) begin
          cross_own[lane][ahead] <= read_turn[lane+REACH] * $signed(
              {1'b0, read_spacing[lane+REACH+2+ahead]}
          );
          cross_partner[lane][ahead] <= read_turn[lane+REACH+2+ahead] * $signed(
              {1'b0, read_spacing[lane+REACH]}
          );
          cross_scale[lane][ahead] <= scale_t'(read_spacing[lane+REACH]
              * read_spacing[lane+REACH+2+ahead])
              + (scale_t'(read_spacing[lane+REACH]) << 5)
              + (scale_t'(read_spacing[lane+REACH+2+ahead]) << 5);
          cross_compared[lane][ahead] <= read_used[lane+REACH] && read_used[lane+REACH+2+ahead];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loose and bad pairs
  // ---------------------------------------------------------------------------
  // Pair j meets j - 2 and j - 3 in their own comparisons ahead, which for the low lanes
  // were made in the last group.
  localparam int unsigned HELD = LANES - 1;

  logic                  judge_valid;
  logic                  judge_first;
  logic                  judge_last;
  logic   [ GROUP_W-1:0] judge_group;
  logic   [   LANES-1:0] judge_used;
  logic   [   LANES-1:0] judge_bad;
  logic   [   LANES-1:0] judge_loose;
  logic   [   LANES-1:0] judge_summed;
  cross_t                judge_term_a  [LANES];
  logic   [SQUARE_W-1:0] judge_term_b  [LANES];
  logic   [   AHEAD-1:0] ahead_differ  [LANES];
  logic   [   AHEAD-1:0] ahead_compared[LANES];
  logic   [   AHEAD-1:0] held_differ   [ HELD];
  logic   [   AHEAD-1:0] held_compared [ HELD];
  logic   [   LANES-1:0] lane_bad;
  logic   [   LANES-1:0] lane_loose;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int ahead = 0; ahead < AHEAD; ahead++) begin
        gap_t gap;

        gap = gap_t'(cross_own[lane][ahead]) - gap_t'(cross_partner[lane][ahead]);
        if (gap < 0) begin
          gap = -gap;
        end
        ahead_differ[lane][ahead]   = (gap <<< 2) > gap_t'({1'b0, cross_scale[lane][ahead]});
        ahead_compared[lane][ahead] = cross_compared[lane][ahead];
      end
    end
  end

  // Comparisons in the order j - 3, j - 2, j + 2, j + 3
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [3:0] differ;
      logic [3:0] compared;
      logic [2:0] partners;

      for (int back = 2; back <= 3; back++) begin
        logic [AHEAD-1:0] source_differ;
        logic [AHEAD-1:0] source_compared;

        if (lane >= back) begin
          source_differ   = ahead_differ[lane-back];
          source_compared = ahead_compared[lane-back];
        end else if (cross_first) begin
          source_differ   = '0;
          source_compared = '0;
        end else begin
          source_differ   = held_differ[lane-back+HELD];
          source_compared = held_compared[lane-back+HELD];
        end
        differ[3-back]   = source_differ[back-2];
        compared[3-back] = source_compared[back-2];
      end
      differ[3:2] = ahead_differ[lane];
      compared[3:2] = ahead_compared[lane];

      partners = 3'(compared[0]) + 3'(compared[1]) + 3'(compared[2]) + 3'(compared[3]);
      lane_loose[lane] = (compared & differ) != '0;
      lane_bad[lane] = cross_used[lane] && (partners >= 3'd2) && ((compared & ~differ) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (cross_valid) begin
      for (int held = 0; held < HELD; held++) begin
        held_differ[held]   <= ahead_differ[held+1];
        held_compared[held] <= ahead_compared[held+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judge_valid <= 1'b0;
    end else begin
      judge_valid <= cross_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cross_valid) begin
      judge_first  <= cross_first;
      judge_last   <= cross_last;
      judge_group  <= cross_group;
      judge_used   <= cross_used;
      judge_bad    <= lane_bad;
      judge_loose  <= lane_loose;
      judge_summed <= cross_summed;
      judge_term_a <= cross_term_a;
      judge_term_b <= cross_term_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Ramp sums with and without the bad pairs, and the tallies
  // ---------------------------------------------------------------------------
  logic                     sums_done;
  coarse_a_t                all_a;
  coarse_b_t                all_b;
  coarse_a_t                clean_a;
  coarse_b_t                clean_b;
  logic      [ TALLY_W-1:0] bad_count;
  logic      [ TALLY_W-1:0] loose_count;
  logic      [CP_SLOTS-1:0] pair_used;
  logic      [CP_SLOTS-1:0] pair_bad;
  coarse_a_t                part_all_a;
  coarse_b_t                part_all_b;
  coarse_a_t                part_clean_a;
  coarse_b_t                part_clean_b;
  logic      [ TALLY_W-1:0] part_bad;
  logic      [ TALLY_W-1:0] part_loose;
  logic                     group_valid;
  logic                     group_first;
  logic                     group_last;
  coarse_a_t                group_all_a;
  coarse_b_t                group_all_b;
  coarse_a_t                group_clean_a;
  coarse_b_t                group_clean_b;
  logic      [ TALLY_W-1:0] group_bad;
  logic      [ TALLY_W-1:0] group_loose;

  always_comb begin
    part_all_a   = '0;
    part_all_b   = '0;
    part_clean_a = '0;
    part_clean_b = '0;
    part_bad     = '0;
    part_loose   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (judge_summed[lane]) begin
        part_all_a = part_all_a + COARSE_A_W'(judge_term_a[lane]);
        part_all_b = part_all_b + COARSE_B_W'(judge_term_b[lane]);
      end
      if (judge_summed[lane] && !judge_bad[lane]) begin
        part_clean_a = part_clean_a + COARSE_A_W'(judge_term_a[lane]);
        part_clean_b = part_clean_b + COARSE_B_W'(judge_term_b[lane]);
      end
      part_bad   = part_bad + TALLY_W'(judge_bad[lane]);
      part_loose = part_loose + TALLY_W'(judge_loose[lane]);
    end
  end

  // The group sums are registered before they are accumulated
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      sums_done   <= 1'b0;
    end else begin
      group_valid <= judge_valid;
      sums_done   <= group_valid && group_last;
    end
  end

  always_ff @(posedge clk) begin
    if (judge_valid) begin
      group_first   <= judge_first;
      group_last    <= judge_last;
      group_all_a   <= part_all_a;
      group_all_b   <= part_all_b;
      group_clean_a <= part_clean_a;
      group_clean_b <= part_clean_b;
      group_bad     <= part_bad;
      group_loose   <= part_loose;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pair_used <= '0;
      pair_bad  <= '0;
    end else if (judge_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pair_used[{judge_group, LANE_W'(lane)}] <= judge_used[lane];
        pair_bad[{judge_group, LANE_W'(lane)}]  <= judge_bad[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      all_a       <= (group_first ? coarse_a_t'(0) : all_a) + group_all_a;
      all_b       <= (group_first ? coarse_b_t'(0) : all_b) + group_all_b;
      clean_a     <= (group_first ? coarse_a_t'(0) : clean_a) + group_clean_a;
      clean_b     <= (group_first ? coarse_b_t'(0) : clean_b) + group_clean_b;
      bad_count   <= (group_first ? TALLY_W'(0) : bad_count) + group_bad;
      loose_count <= (group_first ? TALLY_W'(0) : loose_count) + group_loose;
    end
  end

  // ---------------------------------------------------------------------------
  // Choice of the sums and pilots left out
  // ---------------------------------------------------------------------------
  localparam int unsigned BAD_LIMIT = 4;
  localparam int unsigned LOOSE_LIMIT = 8;

  logic                acts;
  logic                acts_next;
  logic [CP_SLOTS-1:0] pilot_out;

  assign acts_next = screen && (bad_count <= TALLY_W'(BAD_LIMIT))
                   && (loose_count <= TALLY_W'(LOOSE_LIMIT));

  // Pilot k is left out when every used pair of k and k + 1 is bad
  always_comb begin
    for (int slot = 0; slot < CP_SLOTS; slot++) begin
      logic upper_used;
      logic upper_bad;

      if (slot == CP_SLOTS - 1) begin
        upper_used = 1'b0;
        upper_bad  = 1'b0;
      end else begin
        upper_used = pair_used[slot+1];
        upper_bad  = pair_bad[slot+1];
      end
      pilot_out[slot] = (pair_used[slot] || upper_used) && (!pair_used[slot] || pair_bad[slot])
                      && (!upper_used || upper_bad);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acts <= 1'b0;
    end else if (sums_done) begin
      acts <= acts_next;
    end
  end

  assign screen_out = acts ? pilot_out : '0;

  // ---------------------------------------------------------------------------
  // Timing in 1/64 sample, restoring division three bits per clock
  // ---------------------------------------------------------------------------
  localparam int unsigned QUOTIENT_W = 9;
  localparam int unsigned STEP_BITS = 3;
  localparam int unsigned STEPS = QUOTIENT_W / STEP_BITS;
  localparam int unsigned DIGITS = 2 ** STEP_BITS;
  localparam int unsigned ROUND_SHIFT = 9;
  localparam int unsigned MAGNITUDE_W = COARSE_A_W - 1;
  localparam int unsigned NUMER_W = MAGNITUDE_W + ROUND_SHIFT + 1;
  localparam int unsigned UNIT_SHIFT = QUOTIENT_W - STEP_BITS + 1;
  localparam int unsigned COUNTER_W = $clog2(STEPS + 1);
  localparam logic [QUOTIENT_W-1:0] TIMING_LIMIT = '1;

  typedef logic [NUMER_W-1:0] numer_t;
  typedef logic signed [NUMER_W:0] difference_t;

  numer_t                       remainder;
  numer_t                       unit;
  numer_t                       unit_three;
  numer_t                       unit_five;
  numer_t                       unit_seven;
  logic        [QUOTIENT_W-1:0] quotient;
  logic        [ COUNTER_W-1:0] step;
  logic                         running;
  logic                         negative;
  logic                         limited;
  logic                         empty;
  numer_t                       multiple       [DIGITS];
  difference_t                  difference     [DIGITS];
  logic        [    DIGITS-1:0] fits;
  logic        [    DIGITS-1:0] fits_above;
  numer_t                       step_remainder;
  logic        [ STEP_BITS-1:0] step_bits;

  // The operands are formed from both pairs of sums, and the choice between
  // them is the last step before the divider's registers.
  typedef struct packed {
    numer_t remainder;
    numer_t unit;
    numer_t unit_three;
    numer_t unit_five;
    numer_t unit_seven;
    logic   negative;
    logic   empty;
    logic   limited;
  } operands_t;

  // q_m reaches the limit exactly when 2^9 |A| >= 1023 B
  function automatic operands_t divide_operands(input coarse_a_t ramp_a, input coarse_b_t ramp_b);
    logic [MAGNITUDE_W-1:0] magnitude;
    magnitude = (ramp_a < 0) ? MAGNITUDE_W'(-ramp_a) : MAGNITUDE_W'(ramp_a);
    divide_operands.remainder = (numer_t'(magnitude) << ROUND_SHIFT) + numer_t'(ramp_b);
    divide_operands.unit = numer_t'(ramp_b) << UNIT_SHIFT;
    divide_operands.unit_three  = (numer_t'(ramp_b) << (UNIT_SHIFT + 1))
                                + (numer_t'(ramp_b) << UNIT_SHIFT);
    divide_operands.unit_five   = (numer_t'(ramp_b) << (UNIT_SHIFT + 2))
                                + (numer_t'(ramp_b) << UNIT_SHIFT);
    divide_operands.unit_seven  = (numer_t'(ramp_b) << (UNIT_SHIFT + 3))
                                - (numer_t'(ramp_b) << UNIT_SHIFT);
    divide_operands.negative = ramp_a < 0;
    divide_operands.empty = ramp_b == '0;
    divide_operands.limited     = (numer_t'(magnitude) << ROUND_SHIFT)
                                >= ((numer_t'(ramp_b) << (ROUND_SHIFT + 1)) - numer_t'(ramp_b));
  endfunction

  operands_t all_operands;
  operands_t clean_operands;
  operands_t first_operands;

  assign all_operands = divide_operands(all_a, all_b);
  assign clean_operands = divide_operands(clean_a, clean_b);
  assign first_operands = acts_next ? clean_operands : all_operands;

  // The unit is 2 B at the step's lowest quotient bit. Every multiple of it is
  // subtracted at once, and the largest that fits gives the same three bits
  // as three restoring steps, without their chained subtracters.
  assign multiple[0] = '0;
  assign multiple[1] = unit;
  assign multiple[2] = unit << 1;
  assign multiple[3] = unit_three;
  assign multiple[4] = unit << 2;
  assign multiple[5] = unit_five;
  assign multiple[6] = unit_three << 1;
  assign multiple[7] = unit_seven;

  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      difference[digit] = difference_t'(remainder) - difference_t'(multiple[digit]);
      fits[digit]       = difference[digit] >= 0;
    end
  end

  // The multiples rise with the digit, so fits is a thermometer code
  assign fits_above = fits >> 1;

  always_comb begin
    step_remainder = '0;
    step_bits      = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      if (fits[digit] && !fits_above[digit]) begin
        step_remainder = step_remainder | numer_t'(difference[digit]);
        step_bits      = step_bits | STEP_BITS'(digit);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      step       <= '0;
      gain_ready <= 1'b0;
    end else if (sums_done) begin
      running    <= 1'b1;
      step       <= '0;
      gain_ready <= 1'b0;
    end else if (running) begin
      step <= step + 1'b1;
      if (step == COUNTER_W'(STEPS - 1)) begin
        running    <= 1'b0;
        gain_ready <= 1'b1;
      end
    end else if (start) begin
      gain_ready <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_done) begin
      remainder  <= first_operands.remainder;
      unit       <= first_operands.unit;
      unit_three <= first_operands.unit_three;
      unit_five  <= first_operands.unit_five;
      unit_seven <= first_operands.unit_seven;
      quotient   <= '0;
      negative   <= first_operands.negative;
      empty      <= first_operands.empty;
      limited    <= first_operands.limited;
    end else if (running) begin
      remainder  <= step_remainder;
      unit       <= unit >> STEP_BITS;
      unit_three <= unit_three >> STEP_BITS;
      unit_five  <= unit_five >> STEP_BITS;
      unit_seven <= unit_seven >> STEP_BITS;
      quotient   <= {quotient[QUOTIENT_W-STEP_BITS-1:0], step_bits};
    end
  end

  // ---------------------------------------------------------------------------
  // Timing filtered over the passes, in 1/1024 sample
  // ---------------------------------------------------------------------------
  localparam int unsigned FINE_SHIFT = 4;
  localparam int unsigned FILTER_SHIFT = 2;
  localparam int unsigned FILTER_W = QUOTIENT_W + FINE_SHIFT + 1;
  localparam int unsigned FILTER_GAIN_SHIFT = 20;

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [FILTER_W:0] filter_step_t;
  typedef logic signed [RAMP_GAIN_W-1:0] gain_t;

  logic    [QUOTIENT_W-1:0] timing;
  filter_t                  fine_timing;
  filter_t                  filter_step;
  filter_t                  pass_timing;
  filter_t                  filtered;
  logic                     filtered_valid;
  gain_t                    timing_gain;

  assign timing = empty ? '0 : (limited ? TIMING_LIMIT : quotient);
  assign fine_timing = negative ? -(filter_t'(timing) <<< FINE_SHIFT)
                                : (filter_t'(timing) <<< FINE_SHIFT);
  assign filter_step = filter_t'((filter_step_t'(fine_timing) - filter_step_t'(filtered))
                                 >>> FILTER_SHIFT);
  assign pass_timing = filtered_valid ? filtered + filter_step : fine_timing;

  // The pass's timing is taken into the filter as the next pass opens, unless the pass was
  // a preamble. The operands still hold that pass, as its divide is the last one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filtered_valid <= 1'b0;
      filtered       <= '0;
    end else if (filter_commit) begin
      filtered_valid <= 1'b1;
      filtered       <= pass_timing;
    end
  end

  // The gain is kept negated, as the slope gain of the ramp removal
  assign timing_gain = gain_t'(pass_timing) <<< FILTER_GAIN_SHIFT;
  assign gain = -timing_gain;

  assign busy = scan_active || read_valid || cross_valid || judge_valid || group_valid || sums_done
      || running;

endmodule
