// =============================================================================
// cpd_loop_cpe.sv : continual-pilot store, outlier rejection and phasor sums
// =============================================================================

module cpd_loop_cpe
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        manual,
    // the pass in the store becomes the previous pass when the next one opens
    input  logic        previous_serves,
    // continual-pilot beats
    input  logic        cp_valid,
    input  logic        cp_first,
    input  logic        cp_last,
    input  fft_sample_t cp_i,
    input  fft_sample_t cp_q,
    input  fft_sample_t frame_i,
    input  fft_sample_t frame_q,
    input  logic        cp_sign,
    input  logic        cp_low,
    input  span_t       cp_span,
    // the pass in the store becomes the frame of the pilot drift
    input  logic        frame_load_ahead,
    input  logic        frame_load,
    // framed slope of the pass for the CPE's ramp removal
    input  logic        ramp_start,
    input  logic        ramp_apply,
    input  phase_t      ramp_high_angle,
    input  phase_t      ramp_low_angle,
    input  woff_t       ramp_step_woff,
    // phasor sums of the kept pilots per half, raw and framed
    output logic        sum_valid,
    output sum_t        low_i,
    output sum_t        low_q,
    output sum_t        high_i,
    output sum_t        high_q,
    output sum_t        frame_low_i,
    output sum_t        frame_low_q,
    output sum_t        frame_high_i,
    output sum_t        frame_high_q,
    output logic        low_kept,
    output logic        high_kept,
    // drift product sums against the frame pilots, per half
    output sum_t        drift_low_i,
    output sum_t        drift_low_q,
    output sum_t        drift_high_i,
    output sum_t        drift_high_q,
    output logic        drift_low_used,
    output logic        drift_high_used,
    // coarse timing sums of adjacent kept pilots
    output coarse_a_t   coarse_a,
    output coarse_b_t   coarse_b,
    // sum of the kept pilots after the ramp removal, for the CPE
    output logic        cpe_sum_valid,
    output sum_t        cpe_sum_i,
    output sum_t        cpe_sum_q
);

  // ---------------------------------------------------------------------------
  // Beat capture
  // ---------------------------------------------------------------------------
  logic                        beat_valid;
  logic                        beat_first;
  logic                        beat_last;
  logic                        beat_low;
  logic                        beat_sign;
  value_t                      beat_i;
  value_t                      beat_q;
  value_t                      beat_frame_i;
  value_t                      beat_frame_q;
  power_t                      square_i;
  power_t                      square_q;
  logic signed [  POWER_W-1:0] product_i;
  logic signed [  POWER_W-1:0] product_q;
  span_t                       previous_span;
  span_t                       spacing;
  logic        [SPACING_W-1:0] beat_spacing;
  logic                        beat_near;
  logic signed [    BIN_W-1:0] beat_bin;

  assign product_i = cp_i * cp_i;
  assign product_q = cp_q * cp_q;
  assign spacing   = cp_span - previous_span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= cp_valid;
    end
  end

  // Removing the reference sign needs one more bit for -2^17
  always_ff @(posedge clk) begin
    if (cp_valid) begin
      beat_first    <= cp_first;
      beat_last     <= cp_last;
      beat_low      <= cp_low;
      beat_sign     <= cp_sign;
      beat_i        <= cp_sign ? -value_t'(cp_i) : value_t'(cp_i);
      beat_q        <= cp_sign ? -value_t'(cp_q) : value_t'(cp_q);
      beat_frame_i  <= cp_sign ? -value_t'(frame_i) : value_t'(frame_i);
      beat_frame_q  <= cp_sign ? -value_t'(frame_q) : value_t'(frame_q);
      square_i      <= power_t'(product_i);
      square_q      <= power_t'(product_q);
      previous_span <= cp_span;
      beat_spacing  <= SPACING_W'(spacing);
      beat_near     <= !cp_first && (spacing != '0) && (spacing <= span_t'(PAIR_SPACING));
      beat_bin      <= BIN_W'(cp_span) - BIN_W'(SPAN_HALF);
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot store
  // ---------------------------------------------------------------------------
  value_t                      slot_i      [CP_SLOTS];
  value_t                      slot_q      [CP_SLOTS];
  value_t                      slot_frame_i[CP_SLOTS];
  value_t                      slot_frame_q[CP_SLOTS];
  power_t                      slot_power  [CP_SLOTS];
  logic                        slot_low    [CP_SLOTS];
  logic        [SPACING_W-1:0] slot_spacing[CP_SLOTS];
  logic                        slot_near   [CP_SLOTS];
  logic        [ CP_SLOTS-1:0] slot_sign;
  logic signed [    BIN_W-1:0] slot_bin    [CP_SLOTS];
  logic        [  COUNT_W-1:0] count;
  logic        [  TOTAL_W-1:0] total;
  logic                        collecting;
  power_t                      beat_power;
  logic                        pass_beat;
  logic                        store;
  logic                        pass_end;
  logic        [   SLOT_W-1:0] store_slot;

  assign beat_power = square_i + square_q;
  assign pass_beat = beat_valid && (beat_first || collecting);
  assign store = pass_beat && (beat_first || (count != COUNT_W'(CP_SLOTS)));
  assign pass_end = pass_beat && beat_last;
  assign store_slot = beat_first ? '0 : SLOT_W'(count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collecting <= 1'b0;
      count      <= '0;
      total      <= '0;
    end else begin
      if (pass_beat) begin
        collecting <= !beat_last;
      end
      if (store) begin
        count <= beat_first ? COUNT_W'(1) : count + 1'b1;
        total <= (beat_first ? '0 : total) + TOTAL_W'(square_i) + TOTAL_W'(square_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      slot_i[store_slot]       <= beat_i;
      slot_q[store_slot]       <= beat_q;
      slot_frame_i[store_slot] <= beat_frame_i;
      slot_frame_q[store_slot] <= beat_frame_q;
      slot_power[store_slot]   <= beat_power;
      slot_low[store_slot]     <= beat_low;
      slot_sign[store_slot]    <= beat_sign;
      slot_bin[store_slot]     <= beat_bin;
      slot_spacing[store_slot] <= beat_spacing;
      slot_near[store_slot]    <= beat_near;
    end
  end

  // ---------------------------------------------------------------------------
  // Change of each pilot since the previous pass
  // ---------------------------------------------------------------------------
  // A pilot whose change lies 45 degrees or more from that of every neighbour
  // is left out of the CPE sum, when at most a quarter of the neighbour pairs
  // differ by 14 degrees or more.
  localparam int unsigned CHANGE_PRODUCT_W = 2 * VALUE_W + 1;
  localparam int unsigned CHANGE_SHIFT = 18;
  localparam int unsigned CHANGE_W = CHANGE_PRODUCT_W - CHANGE_SHIFT;
  localparam int unsigned AGREE_W = 2 * CHANGE_W + 1;
  localparam int unsigned SPLIT = 11;
  localparam int unsigned HIGH_W = 2 * CHANGE_W - SPLIT;
  localparam int unsigned LOW_W = CHANGE_W + SPLIT + 1;
  localparam int unsigned CLOSE_SHARE = 2;
  localparam int unsigned CLOSE_SHIFT = 2;

  typedef logic signed [CHANGE_PRODUCT_W-1:0] change_product_t;
  typedef logic signed [CHANGE_W-1:0] change_t;
  typedef logic signed [AGREE_W-1:0] agree_t;
  typedef logic signed [AGREE_W+CLOSE_SHIFT-1:0] close_t;

  // The previous pass is copied out of the store as the next pass opens, so
  // the first beat compares with the store itself. Beats are paired by span
  // index, so the partner of a beat lies at most one slot away.
  logic                      previous_take;
  logic                      previous_from_store;
  logic        [COUNT_W-1:0] previous_count;
  logic        [COUNT_W-1:0] previous_n;
  value_t                    previous_i         [CP_SLOTS];
  value_t                    previous_q         [CP_SLOTS];
  logic signed [  BIN_W-1:0] previous_bin       [CP_SLOTS];
  value_t                    previous_i_below   [CP_SLOTS];
  value_t                    previous_q_below   [CP_SLOTS];
  logic signed [  BIN_W-1:0] previous_bin_below [CP_SLOTS];
  value_t                    previous_i_above   [CP_SLOTS];
  value_t                    previous_q_above   [CP_SLOTS];
  logic signed [  BIN_W-1:0] previous_bin_above [CP_SLOTS];
  value_t                    below_i;
  value_t                    below_q;
  logic signed [  BIN_W-1:0] below_bin;
  value_t                    same_i;
  value_t                    same_q;
  logic signed [  BIN_W-1:0] same_bin;
  value_t                    above_i;
  value_t                    above_q;
  logic signed [  BIN_W-1:0] above_bin;
  logic                      below_match;
  logic                      same_match;
  logic                      above_match;
  value_t                    compare_i;
  value_t                    compare_q;

  assign previous_from_store = beat_first && previous_serves;
  assign previous_take       = store && previous_from_store;
  assign previous_n          = previous_from_store ? count : previous_count;

  always_comb begin
    for (int slot = 0; slot < CP_SLOTS; slot++) begin
      if (slot == 0) begin
        previous_i_below[slot]   = '0;
        previous_q_below[slot]   = '0;
        previous_bin_below[slot] = '0;
      end else begin
        previous_i_below[slot]   = previous_i[slot-1];
        previous_q_below[slot]   = previous_q[slot-1];
        previous_bin_below[slot] = previous_bin[slot-1];
      end
      if (slot == CP_SLOTS - 1) begin
        previous_i_above[slot]   = '0;
        previous_q_above[slot]   = '0;
        previous_bin_above[slot] = '0;
      end else begin
        previous_i_above[slot]   = previous_i[slot+1];
        previous_q_above[slot]   = previous_q[slot+1];
        previous_bin_above[slot] = previous_bin[slot+1];
      end
    end
  end

  // The first beat sits in slot 0 and has no slot below
  always_comb begin
    below_i   = previous_i_below[store_slot];
    below_q   = previous_q_below[store_slot];
    below_bin = previous_bin_below[store_slot];
    if (previous_from_store) begin
      same_i    = slot_i[0];
      same_q    = slot_q[0];
      same_bin  = slot_bin[0];
      above_i   = slot_i[1];
      above_q   = slot_q[1];
      above_bin = slot_bin[1];
    end else begin
      same_i    = previous_i[store_slot];
      same_q    = previous_q[store_slot];
      same_bin  = previous_bin[store_slot];
      above_i   = previous_i_above[store_slot];
      above_q   = previous_q_above[store_slot];
      above_bin = previous_bin_above[store_slot];
    end
  end

  assign below_match = !beat_first && (COUNT_W'(store_slot) <= previous_n)
                     && (below_bin == beat_bin);
  assign same_match  = (COUNT_W'(store_slot) < previous_n) && (same_bin == beat_bin);
  assign above_match = (store_slot != SLOT_W'(CP_SLOTS - 1))
                     && ((COUNT_W'(store_slot) + 1'b1) < previous_n) && (above_bin == beat_bin);

  always_comb begin
    if (below_match) begin
      compare_i = below_i;
      compare_q = below_q;
    end else if (same_match) begin
      compare_i = same_i;
      compare_q = same_q;
    end else begin
      compare_i = above_i;
      compare_q = above_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_count <= '0;
    end else if (previous_take) begin
      previous_count <= count;
    end
  end

  always_ff @(posedge clk) begin
    if (previous_take) begin
      for (int slot = 0; slot < CP_SLOTS; slot++) begin
        previous_i[slot]   <= slot_i[slot];
        previous_q[slot]   <= slot_q[slot];
        previous_bin[slot] <= slot_bin[slot];
      end
    end
  end

  // Beat and its old slot
  logic              old_valid;
  logic              old_first;
  logic              old_end;
  logic [SLOT_W-1:0] old_slot;
  logic              old_has;
  value_t            old_new_i;
  value_t            old_new_q;
  value_t            old_i;
  value_t            old_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
      old_end   <= 1'b0;
    end else begin
      old_valid <= store;
      old_end   <= pass_end;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      old_first <= beat_first;
      old_slot  <= store_slot;
      old_has   <= below_match || same_match || above_match;
      old_new_i <= beat_i;
      old_new_q <= beat_q;
      old_i     <= compare_i;
      old_q     <= compare_q;
    end
  end

  // Products of the change
  logic                          product_valid;
  logic                          product_first;
  logic                          product_end;
  logic             [SLOT_W-1:0] product_slot;
  logic                          product_has;
  logic signed [2*VALUE_W-1:0]   product_ii;
  logic signed [2*VALUE_W-1:0]   product_qq;
  logic signed [2*VALUE_W-1:0]   product_qi;
  logic signed [2*VALUE_W-1:0]   product_iq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_end   <= 1'b0;
    end else begin
      product_valid <= old_valid;
      product_end   <= old_end;
    end
  end

  always_ff @(posedge clk) begin
    if (old_valid) begin
      product_first <= old_first;
      product_slot  <= old_slot;
      product_has   <= old_has;
      product_ii    <= old_new_i * old_i;
      product_qq    <= old_new_q * old_q;
      product_qi    <= old_new_q * old_i;
      product_iq    <= old_new_i * old_q;
    end
  end

  // Reduced change r = z >> 18
  change_product_t             change_i;
  change_product_t             change_q;
  logic                        reduced_valid;
  logic                        reduced_first;
  logic                        reduced_end;
  logic           [SLOT_W-1:0] reduced_slot;
  logic                        reduced_has;
  change_t                     reduced_i;
  change_t                     reduced_q;
  change_t                     left_i;
  change_t                     left_q;
  logic                        left_has;

  assign change_i = change_product_t'(product_ii) + change_product_t'(product_qq);
  assign change_q = change_product_t'(product_qi) - change_product_t'(product_iq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduced_valid <= 1'b0;
      reduced_end   <= 1'b0;
    end else begin
      reduced_valid <= product_valid;
      reduced_end   <= product_end;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      reduced_first <= product_first;
      reduced_slot  <= product_slot;
      reduced_has   <= product_has;
      reduced_i     <= change_t'(change_i >>> CHANGE_SHIFT);
      reduced_q     <= change_t'(change_q >>> CHANGE_SHIFT);
    end
    if (reduced_valid) begin
      left_i   <= reduced_i;
      left_q   <= reduced_q;
      left_has <= reduced_has;
    end
  end

  // Products of a beat's change and that of the beat before it
  logic                                adjacent_valid;
  logic                                adjacent_first;
  logic                                adjacent_end;
  logic           [SLOT_W-1:0]         adjacent_slot;
  logic                                adjacent_has;
  logic                                adjacent_both;
  logic signed    [HIGH_W-1:0]         adjacent_ii_high;
  logic signed    [HIGH_W-1:0]         adjacent_qq_high;
  logic signed    [HIGH_W-1:0]         adjacent_qi_high;
  logic signed    [HIGH_W-1:0]         adjacent_iq_high;
  logic signed    [LOW_W-1:0]          adjacent_ii_low;
  logic signed    [LOW_W-1:0]          adjacent_qq_low;
  logic signed    [LOW_W-1:0]          adjacent_qi_low;
  logic signed    [LOW_W-1:0]          adjacent_iq_low;
  logic signed    [CHANGE_W-SPLIT-1:0] left_i_high;
  logic signed    [CHANGE_W-SPLIT-1:0] left_q_high;
  logic signed    [SPLIT:0]            left_i_low;
  logic signed    [SPLIT:0]            left_q_low;

  // The left change is split at bit SPLIT, so each product is about half as
  // deep, and the halves are joined in the decision clock
  assign left_i_high = left_i[CHANGE_W-1:SPLIT];
  assign left_q_high = left_q[CHANGE_W-1:SPLIT];
  assign left_i_low  = {1'b0, left_i[SPLIT-1:0]};
  assign left_q_low  = {1'b0, left_q[SPLIT-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adjacent_valid <= 1'b0;
      adjacent_end   <= 1'b0;
    end else begin
      adjacent_valid <= reduced_valid;
      adjacent_end   <= reduced_end;
    end
  end

  always_ff @(posedge clk) begin
    if (reduced_valid) begin
      adjacent_first <= reduced_first;
      adjacent_slot  <= reduced_slot;
      adjacent_has   <= reduced_has;
      adjacent_both  <= !reduced_first && reduced_has && left_has;
      adjacent_ii_high <= reduced_i * left_i_high;
      adjacent_qq_high <= reduced_q * left_q_high;
      adjacent_qi_high <= reduced_q * left_i_high;
      adjacent_iq_high <= reduced_i * left_q_high;
      adjacent_ii_low  <= reduced_i * left_i_low;
      adjacent_qq_low  <= reduced_q * left_q_low;
      adjacent_qi_low  <= reduced_q * left_i_low;
      adjacent_iq_low  <= reduced_i * left_q_low;
    end
  end

  // Dot and cross products of the two changes, a clock before the decisions
  agree_t                      adjacent_re;
  agree_t                      adjacent_im;
  logic                        agree_valid;
  logic                        agree_first;
  logic                        agree_end;
  logic           [SLOT_W-1:0] agree_slot;
  logic                        agree_has;
  logic                        agree_both;
  agree_t                      agree_re;
  agree_t                      agree_im_size;

  assign adjacent_re = ((agree_t'(adjacent_ii_high) + agree_t'(adjacent_qq_high)) <<< SPLIT) +
                       agree_t'(adjacent_ii_low) + agree_t'(adjacent_qq_low);
  assign adjacent_im = ((agree_t'(adjacent_qi_high) - agree_t'(adjacent_iq_high)) <<< SPLIT) +
                       agree_t'(adjacent_qi_low) - agree_t'(adjacent_iq_low);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agree_valid <= 1'b0;
      agree_end   <= 1'b0;
    end else begin
      agree_valid <= adjacent_valid;
      agree_end   <= adjacent_end;
    end
  end

  always_ff @(posedge clk) begin
    if (adjacent_valid) begin
      agree_first   <= adjacent_first;
      agree_slot    <= adjacent_slot;
      agree_has     <= adjacent_has;
      agree_both    <= adjacent_both;
      agree_re      <= adjacent_re;
      agree_im_size <= (adjacent_im < 0) ? -adjacent_im : adjacent_im;
    end
  end

  // Decisions, one beat behind its right neighbour
  logic                        agree_disagree;
  logic                        agree_loose;
  logic                        waiting_valid;
  logic           [SLOT_W-1:0] waiting_slot;
  logic                        waiting_has;
  logic                        waiting_left;
  logic                        waiting_left_disagree;
  logic                        decide_waiting;
  logic                        apart_waiting;
  logic                        apart_newest;
  logic                        newest_has;
  logic                        newest_left;
  logic                        newest_left_disagree;
  logic           [SLOT_W-1:0] newest_slot;
  logic           [CP_SLOTS-1:0] apart_mask;
  logic           [ COUNT_W-1:0] loose_count;
  logic                        apart_apply;

  assign agree_disagree = agree_both && !((agree_re > 0) && (agree_im_size <= agree_re));
  assign agree_loose    = agree_both && !((agree_re > 0) &&
                          ((close_t'(agree_im_size) << CLOSE_SHIFT) <= close_t'(agree_re)));

  // The beat before the newest one is decided by both its neighbours
  assign decide_waiting = agree_valid && !agree_first && waiting_valid;
  assign apart_waiting  = waiting_has && (waiting_left || agree_both) &&
                          (!waiting_left || waiting_left_disagree) &&
                          (!agree_both || agree_disagree);

  // At the pass end the last beat is decided by its left neighbour alone
  assign newest_has           = agree_valid ? agree_has : waiting_has;
  assign newest_left          = agree_valid ? agree_both : waiting_left;
  assign newest_left_disagree = agree_valid ? agree_disagree : waiting_left_disagree;
  assign newest_slot          = agree_valid ? agree_slot : waiting_slot;
  assign apart_newest         = newest_has && newest_left && newest_left_disagree;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_valid <= 1'b0;
      apart_mask    <= '0;
      loose_count   <= '0;
    end else begin
      if (agree_end) begin
        waiting_valid <= 1'b0;
      end else if (agree_valid) begin
        waiting_valid <= 1'b1;
      end
      if (agree_valid) begin
        loose_count <= (agree_first ? '0 : loose_count) + COUNT_W'(agree_loose);
      end
      if (decide_waiting) begin
        apart_mask[waiting_slot] <= apart_waiting;
      end
      if (agree_end && (agree_valid || waiting_valid)) begin
        apart_mask[newest_slot] <= apart_newest;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (agree_valid) begin
      waiting_slot          <= agree_slot;
      waiting_has           <= agree_has;
      waiting_left          <= agree_both;
      waiting_left_disagree <= agree_disagree;
    end
  end

  // The share is settled a clock after the last decision and read by the CPE sum
  // many clocks later
  always_ff @(posedge clk) begin
    apart_apply <= ((COUNT_W + CLOSE_SHARE)'(loose_count) << CLOSE_SHARE) <=
                   (COUNT_W + CLOSE_SHARE)'(count);
  end

  // ---------------------------------------------------------------------------
  // Frame pilots
  // ---------------------------------------------------------------------------
  value_t                     pilot_i   [CP_SLOTS];
  value_t                     pilot_q   [CP_SLOTS];
  logic signed [   BIN_W-1:0] pilot_bin [CP_SLOTS];
  logic        [CP_SLOTS-1:0] pilot_keep;
  logic        [CP_SLOTS-1:0] keep_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_keep <= '0;
    end else if (frame_load) begin
      for (int slot = 0; slot < CP_SLOTS; slot++) begin
        pilot_keep[slot] <= keep_mask[slot] && (COUNT_W'(slot) < count);
      end
    end
  end

  // One load copy per lane group, each kept apart, because a single enable
  // over every frame pilot is too slow.
  logic [GROUPS-1:0] frame_group_load;

  for (genvar group = 0; group < GROUPS; group++) begin : g_frame_load
    logic load;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load <= 1'b0;
      end else begin
        load <= frame_load_ahead;
      end
    end

    assign frame_group_load[group] = load;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < CP_SLOTS; slot++) begin
      if (frame_group_load[slot>>LANE_W]) begin
        pilot_i[slot]   <= slot_i[slot];
        pilot_q[slot]   <= slot_q[slot];
        pilot_bin[slot] <= slot_bin[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame partner of each beat
  // ---------------------------------------------------------------------------
  // Only the held carrier can be missing from the pass or from the frame, so
  // the frame pilot of the same span lies at most one slot away. The code is
  // formed as the beat is stored and selects the frame value in the scan.
  typedef enum logic [1:0] {
    PARTNER_NONE,
    PARTNER_BELOW,
    PARTNER_SAME,
    PARTNER_ABOVE
  } partner_t;

  logic signed [   BIN_W-1:0] pilot_bin_below [CP_SLOTS];
  logic signed [   BIN_W-1:0] pilot_bin_above [CP_SLOTS];
  logic        [CP_SLOTS-1:0] pilot_keep_below;
  logic        [CP_SLOTS-1:0] pilot_keep_above;
  value_t                     pilot_i_below   [CP_SLOTS];
  value_t                     pilot_q_below   [CP_SLOTS];
  value_t                     pilot_i_above   [CP_SLOTS];
  value_t                     pilot_q_above   [CP_SLOTS];
  partner_t                   slot_partner    [CP_SLOTS];
  partner_t                   beat_partner;

  always_comb begin
    for (int slot = 0; slot < CP_SLOTS; slot++) begin
      if (slot == 0) begin
        pilot_bin_below[slot]  = '0;
        pilot_keep_below[slot] = 1'b0;
        pilot_i_below[slot]    = '0;
        pilot_q_below[slot]    = '0;
      end else begin
        pilot_bin_below[slot]  = pilot_bin[slot-1];
        pilot_keep_below[slot] = pilot_keep[slot-1];
        pilot_i_below[slot]    = pilot_i[slot-1];
        pilot_q_below[slot]    = pilot_q[slot-1];
      end
      if (slot == CP_SLOTS - 1) begin
        pilot_bin_above[slot]  = '0;
        pilot_keep_above[slot] = 1'b0;
        pilot_i_above[slot]    = '0;
        pilot_q_above[slot]    = '0;
      end else begin
        pilot_bin_above[slot]  = pilot_bin[slot+1];
        pilot_keep_above[slot] = pilot_keep[slot+1];
        pilot_i_above[slot]    = pilot_i[slot+1];
        pilot_q_above[slot]    = pilot_q[slot+1];
      end
    end
  end

  always_comb begin
    if (pilot_keep_below[store_slot] && (pilot_bin_below[store_slot] == beat_bin)) begin
      beat_partner = PARTNER_BELOW;
    end else if (pilot_keep[store_slot] && (pilot_bin[store_slot] == beat_bin)) begin
      beat_partner = PARTNER_SAME;
    end else if (pilot_keep_above[store_slot] && (pilot_bin_above[store_slot] == beat_bin)) begin
      beat_partner = PARTNER_ABOVE;
    end else begin
      beat_partner = PARTNER_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      slot_partner[store_slot] <= beat_partner;
    end
  end

  // ---------------------------------------------------------------------------
  // Rejection scan, LANES slots per clock
  // ---------------------------------------------------------------------------
  logic                scan_active;
  logic [ GROUP_W-1:0] scan_group;
  logic [ GROUP_W-1:0] last_group;
  logic [ COUNT_W-1:0] count_less;
  logic [ BOUND_W-1:0] bound;

  assign count_less = count - 1'b1;
  assign last_group = GROUP_W'(count_less >> LANE_W);
  assign bound = {total, RATIO_SHIFT'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_group  <= '0;
    end else if (pass_end) begin
      scan_active <= 1'b1;
      scan_group  <= '0;
    end else if (scan_active) begin
      if (scan_group == last_group) begin
        scan_active <= 1'b0;
      end
      scan_group <= scan_group + 1'b1;
    end
  end

  // The slot selects drive every lane read, so each lane keeps two copies of
  // the scan counter, one for the pass values and one for the frame values.
  localparam int unsigned SELECT_COPIES = 2;

  logic [SELECT_COPIES-1:0] select_active[LANES];
  logic [      GROUP_W-1:0] select_group [LANES][SELECT_COPIES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select_lane
    for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_copy
      logic               active;
      logic [GROUP_W-1:0] group;

      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          active <= 1'b0;
          group  <= '0;
        end else if (pass_end) begin
          active <= 1'b1;
          group  <= '0;
        end else if (active) begin
          if (group == last_group) begin
            active <= 1'b0;
          end
          group <= group + 1'b1;
        end
      end

      assign select_active[lane][copy] = active;
      assign select_group[lane][copy]  = group;
    end
  end

  // The count is final one clock after the last beat, and the products use
  // the factor two clocks later, so it is registered to keep the adder out of
  // the multiplier path. Each lane multiplier takes its own copy.
  localparam int unsigned FACTOR_SPLIT = FACTOR_W / 2;
  localparam int unsigned PARTIAL_W = POWER_W + FACTOR_W - FACTOR_SPLIT;

  logic [FACTOR_W-1:0] lane_factor[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_factor_lane
    logic [FACTOR_W-1:0] copy;

    (* keep *)
    always_ff @(posedge clk) begin
      copy <= count + FACTOR_W'(REJECT_RATIO - 1);
    end

    assign lane_factor[lane] = copy;
  end

  // Lane reads
  logic                 read_valid;
  logic                 read_first;
  logic                 read_last;
  logic   [GROUP_W-1:0] read_group;
  logic   [  LANES-1:0] read_live;
  logic   [  LANES-1:0] read_low;
  power_t               read_power      [LANES];
  value_t               read_i          [LANES];
  value_t               read_q          [LANES];
  value_t               read_frame_i    [LANES];
  value_t               read_frame_q    [LANES];
  value_t               read_pilot_i    [LANES];
  value_t               read_pilot_q    [LANES];
  logic   [  LANES-1:0] read_pilot_keep;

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
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (select_active[lane][0]) begin
        read_live[lane]       <= COUNT_W'({select_group[lane][0], LANE_W'(lane)}) < count;
        read_power[lane]      <= slot_power[{select_group[lane][0], LANE_W'(lane)}];
        read_low[lane]        <= slot_low[{select_group[lane][0], LANE_W'(lane)}];
        read_i[lane]          <= slot_i[{select_group[lane][0], LANE_W'(lane)}];
        read_q[lane]          <= slot_q[{select_group[lane][0], LANE_W'(lane)}];
        read_pilot_keep[lane] <= slot_partner[{select_group[lane][0], LANE_W'(lane)}]
                              != PARTNER_NONE;
      end
      if (select_active[lane][1]) begin
        read_frame_i[lane] <= slot_frame_i[{select_group[lane][1], LANE_W'(lane)}];
        read_frame_q[lane] <= slot_frame_q[{select_group[lane][1], LANE_W'(lane)}];
        case (slot_partner[{select_group[lane][1], LANE_W'(lane)}])
          PARTNER_BELOW: begin
            read_pilot_i[lane] <= pilot_i_below[{select_group[lane][1], LANE_W'(lane)}];
            read_pilot_q[lane] <= pilot_q_below[{select_group[lane][1], LANE_W'(lane)}];
          end
          PARTNER_ABOVE: begin
            read_pilot_i[lane] <= pilot_i_above[{select_group[lane][1], LANE_W'(lane)}];
            read_pilot_q[lane] <= pilot_q_above[{select_group[lane][1], LANE_W'(lane)}];
          end
          default: begin
            read_pilot_i[lane] <= pilot_i[{select_group[lane][1], LANE_W'(lane)}];
            read_pilot_q[lane] <= pilot_q[{select_group[lane][1], LANE_W'(lane)}];
          end
        endcase
      end
    end
  end


  // Lane products
  logic                           lane_valid;
  logic                           lane_first;
  logic                           lane_last;
  logic           [  GROUP_W-1:0] lane_group;
  logic           [    LANES-1:0] lane_live;
  logic           [    LANES-1:0] lane_low;
  logic           [PARTIAL_W-1:0] lane_scaled_low  [LANES];
  logic           [PARTIAL_W-1:0] lane_scaled_high [LANES];
  value_t                         lane_i           [LANES];
  value_t                         lane_q           [LANES];
  value_t                         lane_frame_i     [LANES];
  value_t                         lane_frame_q     [LANES];
  drift_product_t                 lane_cross_ii    [LANES];
  drift_product_t                 lane_cross_qq    [LANES];
  drift_product_t                 lane_cross_qi    [LANES];
  drift_product_t                 lane_cross_iq    [LANES];
  logic           [    LANES-1:0] lane_pilot_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= read_valid;
    end
  end

  // The lane registers load on every clock and are read only under lane_valid,
  // because an enable from read_valid would steer some 1,500 flops.
  always_ff @(posedge clk) begin
    lane_first <= read_first;
    lane_last  <= read_last;
    lane_group <= read_group;
    lane_live  <= read_live;
    lane_low   <= read_low;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_scaled_low[lane]  <= lane_factor[lane][FACTOR_SPLIT-1:0] * read_power[lane];
      lane_scaled_high[lane] <= lane_factor[lane][FACTOR_W-1:FACTOR_SPLIT] * read_power[lane];
      lane_i[lane]       <= read_i[lane];
      lane_q[lane]       <= read_q[lane];
      lane_frame_i[lane] <= read_frame_i[lane];
      lane_frame_q[lane] <= read_frame_q[lane];
      lane_cross_ii[lane] <= drift_product_t'(read_frame_i[lane]) * read_pilot_i[lane];
      lane_cross_qq[lane] <= drift_product_t'(read_frame_q[lane]) * read_pilot_q[lane];
      lane_cross_qi[lane] <= drift_product_t'(read_frame_q[lane]) * read_pilot_i[lane];
      lane_cross_iq[lane] <= drift_product_t'(read_frame_i[lane]) * read_pilot_q[lane];
    end
    lane_pilot_keep <= read_pilot_keep;
  end

  // Keep decisions
  logic                          decide_valid;
  logic                          decide_first;
  logic                          decide_last;
  logic           [ LANES-1:0]   decide_keep;
  logic           [ LANES-1:0]   decide_low;
  logic           [ LANES-1:0]   decide_drift;
  value_t                        decide_i       [LANES];
  value_t                        decide_q       [LANES];
  value_t                        decide_frame_i [LANES];
  value_t                        decide_frame_q [LANES];
  drift_t                        decide_drift_i [LANES];
  drift_t                        decide_drift_q [LANES];

  // The scaled power and the framed value times the conjugate of the frame
  // value are summed from their products here, so the lane clock holds the
  // multipliers alone.
  logic           [SCALED_W-1:0] lane_scaled    [LANES];
  logic           [   LANES-1:0] lane_keep;
  drift_product_t                drift_product_i[LANES];
  drift_product_t                drift_product_q[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_scaled[lane]     = (SCALED_W'(lane_scaled_high[lane]) << FACTOR_SPLIT)
                            + SCALED_W'(lane_scaled_low[lane]);
      lane_keep[lane]       = lane_live[lane] && (BOUND_W'(lane_scaled[lane]) <= bound);
      drift_product_i[lane] = lane_cross_ii[lane] + lane_cross_qq[lane];
      drift_product_q[lane] = lane_cross_qi[lane] - lane_cross_iq[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        keep_mask[{lane_group, LANE_W'(lane)}] <= lane_keep[lane];
      end
    end
  end

  // A slot joins the drift when it is kept in this pass and in the frame
  always_ff @(posedge clk) begin
    decide_first <= lane_first;
    decide_last  <= lane_last;
    decide_keep  <= lane_keep;
    decide_low   <= lane_low;
    decide_drift <= lane_keep & lane_pilot_keep;
    for (int lane = 0; lane < LANES; lane++) begin
      decide_i[lane]       <= lane_i[lane];
      decide_q[lane]       <= lane_q[lane];
      decide_frame_i[lane] <= lane_frame_i[lane];
      decide_frame_q[lane] <= lane_frame_q[lane];
      decide_drift_i[lane] <= drift_t'(drift_product_i[lane] >>> DRIFT_SHIFT);
      decide_drift_q[lane] <= drift_t'(drift_product_q[lane] >>> DRIFT_SHIFT);
    end
  end

  // Kept pilots, each value placed in the sum of its half or cleared
  logic               keep_valid;
  logic               keep_first;
  logic               keep_last;
  logic   [LANES-1:0] keep_low;
  logic   [LANES-1:0] keep_high;
  logic   [LANES-1:0] keep_drift_low;
  logic   [LANES-1:0] keep_drift_high;
  value_t             keep_low_i         [LANES];
  value_t             keep_low_q         [LANES];
  value_t             keep_high_i        [LANES];
  value_t             keep_high_q        [LANES];
  value_t             keep_frame_low_i   [LANES];
  value_t             keep_frame_low_q   [LANES];
  value_t             keep_frame_high_i  [LANES];
  value_t             keep_frame_high_q  [LANES];
  drift_t             keep_drift_low_i   [LANES];
  drift_t             keep_drift_low_q   [LANES];
  drift_t             keep_drift_high_i  [LANES];
  drift_t             keep_drift_high_q  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_valid <= 1'b0;
    end else begin
      keep_valid <= decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    keep_first      <= decide_first;
    keep_last       <= decide_last;
    keep_low        <= decide_keep & decide_low;
    keep_high       <= decide_keep & ~decide_low;
    keep_drift_low  <= decide_drift & decide_low;
    keep_drift_high <= decide_drift & ~decide_low;
    for (int lane = 0; lane < LANES; lane++) begin
      keep_low_i[lane]        <= (decide_keep[lane] && decide_low[lane]) ? decide_i[lane] : '0;
      keep_low_q[lane]        <= (decide_keep[lane] && decide_low[lane]) ? decide_q[lane] : '0;
      keep_high_i[lane]       <= (decide_keep[lane] && !decide_low[lane]) ? decide_i[lane] : '0;
      keep_high_q[lane]       <= (decide_keep[lane] && !decide_low[lane]) ? decide_q[lane] : '0;
      keep_frame_low_i[lane]  <= (decide_keep[lane] && decide_low[lane])
                               ? decide_frame_i[lane] : '0;
      keep_frame_low_q[lane]  <= (decide_keep[lane] && decide_low[lane])
                               ? decide_frame_q[lane] : '0;
      keep_frame_high_i[lane] <= (decide_keep[lane] && !decide_low[lane])
                               ? decide_frame_i[lane] : '0;
      keep_frame_high_q[lane] <= (decide_keep[lane] && !decide_low[lane])
                               ? decide_frame_q[lane] : '0;
      keep_drift_low_i[lane]  <= (decide_drift[lane] && decide_low[lane])
                               ? decide_drift_i[lane] : '0;
      keep_drift_low_q[lane]  <= (decide_drift[lane] && decide_low[lane])
                               ? decide_drift_q[lane] : '0;
      keep_drift_high_i[lane] <= (decide_drift[lane] && !decide_low[lane])
                               ? decide_drift_i[lane] : '0;
      keep_drift_high_q[lane] <= (decide_drift[lane] && !decide_low[lane])
                               ? decide_drift_q[lane] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Phasor sum
  // ---------------------------------------------------------------------------
  logic signed  [GROUP_SUM_W-1:0] group_low_i;
  logic signed  [GROUP_SUM_W-1:0] group_low_q;
  logic signed  [GROUP_SUM_W-1:0] group_high_i;
  logic signed  [GROUP_SUM_W-1:0] group_high_q;
  logic signed  [GROUP_SUM_W-1:0] group_frame_low_i;
  logic signed  [GROUP_SUM_W-1:0] group_frame_low_q;
  logic signed  [GROUP_SUM_W-1:0] group_frame_high_i;
  logic signed  [GROUP_SUM_W-1:0] group_frame_high_q;
  drift_group_t                   group_drift_low_i;
  drift_group_t                   group_drift_low_q;
  drift_group_t                   group_drift_high_i;
  drift_group_t                   group_drift_high_q;

  always_comb begin
    group_low_i        = '0;
    group_low_q        = '0;
    group_high_i       = '0;
    group_high_q       = '0;
    group_frame_low_i  = '0;
    group_frame_low_q  = '0;
    group_frame_high_i = '0;
    group_frame_high_q = '0;
    group_drift_low_i  = '0;
    group_drift_low_q  = '0;
    group_drift_high_i = '0;
    group_drift_high_q = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_low_i        = group_low_i + GROUP_SUM_W'(keep_low_i[lane]);
      group_low_q        = group_low_q + GROUP_SUM_W'(keep_low_q[lane]);
      group_high_i       = group_high_i + GROUP_SUM_W'(keep_high_i[lane]);
      group_high_q       = group_high_q + GROUP_SUM_W'(keep_high_q[lane]);
      group_frame_low_i  = group_frame_low_i + GROUP_SUM_W'(keep_frame_low_i[lane]);
      group_frame_low_q  = group_frame_low_q + GROUP_SUM_W'(keep_frame_low_q[lane]);
      group_frame_high_i = group_frame_high_i + GROUP_SUM_W'(keep_frame_high_i[lane]);
      group_frame_high_q = group_frame_high_q + GROUP_SUM_W'(keep_frame_high_q[lane]);
      group_drift_low_i  = group_drift_low_i + drift_group_t'(keep_drift_low_i[lane]);
      group_drift_low_q  = group_drift_low_q + drift_group_t'(keep_drift_low_q[lane]);
      group_drift_high_i = group_drift_high_i + drift_group_t'(keep_drift_high_i[lane]);
      group_drift_high_q = group_drift_high_q + drift_group_t'(keep_drift_high_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= keep_valid && keep_last;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_valid) begin
      low_i <= (keep_first ? sum_t'(0) : low_i) + SUM_W'(group_low_i);
      low_q <= (keep_first ? sum_t'(0) : low_q) + SUM_W'(group_low_q);
      high_i <= (keep_first ? sum_t'(0) : high_i) + SUM_W'(group_high_i);
      high_q <= (keep_first ? sum_t'(0) : high_q) + SUM_W'(group_high_q);
      frame_low_i <= (keep_first ? sum_t'(0) : frame_low_i) + SUM_W'(group_frame_low_i);
      frame_low_q <= (keep_first ? sum_t'(0) : frame_low_q) + SUM_W'(group_frame_low_q);
      frame_high_i <= (keep_first ? sum_t'(0) : frame_high_i) + SUM_W'(group_frame_high_i);
      frame_high_q <= (keep_first ? sum_t'(0) : frame_high_q) + SUM_W'(group_frame_high_q);
      low_kept <= (!keep_first && low_kept) || (keep_low != '0);
      high_kept <= (!keep_first && high_kept) || (keep_high != '0);
      drift_low_i <= (keep_first ? sum_t'(0) : drift_low_i) + SUM_W'(group_drift_low_i);
      drift_low_q <= (keep_first ? sum_t'(0) : drift_low_q) + SUM_W'(group_drift_low_q);
      drift_high_i <= (keep_first ? sum_t'(0) : drift_high_i) + SUM_W'(group_drift_high_i);
      drift_high_q <= (keep_first ? sum_t'(0) : drift_high_q) + SUM_W'(group_drift_high_q);
      drift_low_used <= (!keep_first && drift_low_used) || (keep_drift_low != '0);
      drift_high_used <= (!keep_first && drift_high_used) || (keep_drift_high != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot phases and adjacent differences
  // ---------------------------------------------------------------------------
  logic                             phase_valid;
  pilot_phase_t                     phase;
  pilot_phase_t                     previous_phase;
  logic         [PILOT_LATENCY-1:0] tag_store;
  logic         [PILOT_LATENCY-1:0] tag_end;
  logic         [       SLOT_W-1:0] tag_slot       [PILOT_LATENCY];
  pilot_phase_t                     slot_turn      [     CP_SLOTS];

  cpd_loop_pilot_phase u_pilot_phase (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store),
      .in_i     (beat_i),
      .in_q     (beat_q),
      .out_valid(phase_valid),
      .phase    (phase)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_store <= '0;
      tag_end   <= '0;
    end else begin
      tag_store <= {tag_store[PILOT_LATENCY-2:0], store};
      tag_end   <= {tag_end[PILOT_LATENCY-2:0], pass_end};
    end
  end

  always_ff @(posedge clk) begin
    tag_slot[0] <= store_slot;
    for (int depth = 1; depth < PILOT_LATENCY; depth++) begin
      tag_slot[depth] <= tag_slot[depth-1];
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid && tag_store[PILOT_LATENCY-1]) begin
      previous_phase                       <= phase;
      slot_turn[tag_slot[PILOT_LATENCY-1]] <= phase - previous_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Coarse scan, after the last phase and behind the keep decisions
  // ---------------------------------------------------------------------------
  localparam int unsigned PAIR_PRODUCT_W = PILOT_PHASE_W + SPACING_W;
  localparam int unsigned SQUARE_W = 2 * SPACING_W;

  logic                            coarse_active;
  logic        [      GROUP_W-1:0] coarse_group;
  logic                            pair_valid;
  logic                            pair_first;
  logic        [        LANES-1:0] pair_ok;
  logic signed [PILOT_PHASE_W-1:0] pair_turn     [LANES];
  logic        [    SPACING_W-1:0] pair_spacing  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_active <= 1'b0;
      coarse_group  <= '0;
    end else if (tag_end[PILOT_LATENCY-1]) begin
      coarse_active <= 1'b1;
      coarse_group  <= '0;
    end else if (coarse_active) begin
      if (coarse_group == last_group) begin
        coarse_active <= 1'b0;
      end
      coarse_group <= coarse_group + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= coarse_active;
    end
  end

  // Pair j joins slots j - 1 and j, both kept
  always_ff @(posedge clk) begin
    if (coarse_active) begin
      pair_first <= (coarse_group == '0);
      for (int lane = 0; lane < LANES; lane++) begin
        pair_ok[lane] <= slot_near[{coarse_group, LANE_W'(lane)}]
                      && keep_mask[{coarse_group, LANE_W'(lane)}]
                      && keep_mask[SLOT_W'({coarse_group, LANE_W'(lane)} - 1'b1)]
                      && (COUNT_W'({coarse_group, LANE_W'(lane)}) < count);
        pair_turn[lane] <= slot_turn[{coarse_group, LANE_W'(lane)}];
        pair_spacing[lane] <= slot_spacing[{coarse_group, LANE_W'(lane)}];
      end
    end
  end

  logic                           term_valid;
  logic                           term_first;
  logic signed [PAIR_PRODUCT_W:0] term_a     [LANES];
  logic        [    SQUARE_W-1:0] term_b     [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      term_first <= pair_first;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pair_ok[lane]) begin
          term_a[lane] <= pair_turn[lane] * $signed({1'b0, pair_spacing[lane]});
          term_b[lane] <= pair_spacing[lane] * pair_spacing[lane];
        end else begin
          term_a[lane] <= '0;
          term_b[lane] <= '0;
        end
      end
    end
  end

  coarse_a_t group_a;
  coarse_b_t group_b;

  always_comb begin
    group_a = '0;
    group_b = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_a = group_a + COARSE_A_W'(term_a[lane]);
      group_b = group_b + COARSE_B_W'(term_b[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      coarse_a <= (term_first ? coarse_a_t'(0) : coarse_a) + group_a;
      coarse_b <= (term_first ? coarse_b_t'(0) : coarse_b) + group_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Screen and coarse ramp of a manual pass
  // ---------------------------------------------------------------------------
  logic [CP_SLOTS-1:0] apart_out;
  logic [CP_SLOTS-1:0] screen_out;
  logic signed [RAMP_GAIN_W-1:0] screen_gain;
  // Only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  logic screen_gain_ready;
  logic screen_busy;
  logic ramp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign apart_out = apart_mask & {CP_SLOTS{apart_apply}};

  cpd_loop_cpe_screen u_screen (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (tag_end[PILOT_LATENCY-1]),
      .filter_commit(previous_take && (count != '0)),
      .screen      (manual),
      .count       (count),
      .slot_turn   (slot_turn),
      .slot_spacing(slot_spacing),
      .slot_near   (slot_near),
      .keep_mask   (keep_mask),
      .sum_mask    (keep_mask & ~apart_out),
      .screen_out  (screen_out),
      .gain_ready  (screen_gain_ready),
      .gain        (screen_gain),
      .busy        (screen_busy)
  );

  // ---------------------------------------------------------------------------
  // Ramp removal for the CPE
  // ---------------------------------------------------------------------------

  cpd_loop_cpe_ramp u_ramp (
      .clk         (clk),
      .rst_n       (rst_n),
      .manual      (manual),
      .manual_gain (screen_gain),
      .start       (ramp_start),
      .apply       (ramp_apply),
      .high_angle  (ramp_high_angle),
      .low_angle   (ramp_low_angle),
      .coarse_a    (coarse_a),
      .coarse_b    (coarse_b),
      .step_woff   (ramp_step_woff),
      .count       (count),
      .slot_frame_i(slot_frame_i),
      .slot_frame_q(slot_frame_q),
      .slot_sign   (slot_sign),
      .slot_bin    (slot_bin),
      .keep_mask   (keep_mask & ~apart_out & ~screen_out),
      .sum_valid   (cpe_sum_valid),
      .sum_i       (cpe_sum_i),
      .sum_q       (cpe_sum_q),
      .busy        (ramp_busy)
  );

endmodule
