// =============================================================================
// cpd_loop_cpe_ramp.sv : ramp removal and CPE phasor sum
// =============================================================================

module cpd_loop_cpe_ramp
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // manual mode takes the gain of the coarse timing
    input  logic                       manual,
    input  logic signed [RAMP_GAIN_W-1:0] manual_gain,
    // framed slope of the pass, high angle minus low angle, taken when
    // start is high
    input  logic                       start,
    input  logic                       apply,
    input  phase_t                     high_angle,
    input  phase_t                     low_angle,
    input  coarse_a_t                  coarse_a,
    input  coarse_b_t                  coarse_b,
    input  woff_t                      step_woff,
    // pilot store
    input  logic        [ COUNT_W-1:0] count,
    input  value_t                     slot_frame_i[CP_SLOTS],
    input  value_t                     slot_frame_q[CP_SLOTS],
    input  logic        [CP_SLOTS-1:0] slot_sign,
    input  logic signed [   BIN_W-1:0] slot_bin    [CP_SLOTS],
    input  logic        [CP_SLOTS-1:0] keep_mask,
    // sum of the kept pilots after the ramp removal
    output logic                       sum_valid,
    output sum_t                       sum_i,
    output sum_t                       sum_q,
    // scan or sum in progress, for the bound checker
    output logic                       busy
);

  typedef logic signed [RAMP_GAIN_W-1:0] gain_t;
  typedef logic signed [RAMP_PRODUCT_W-1:0] product_t;
  typedef logic signed [TURN_GAP_W-1:0] gap_t;
  typedef logic signed [TURN_GAP_W+1:0] margin_t;

  // ---------------------------------------------------------------------------
  // Slope turn from the coarse timing
  // ---------------------------------------------------------------------------
  localparam gain_t TURN_GAIN = gain_t'(2 ** PHASE_W) * gain_t'(RAMP_GAIN);

  gap_t    step_scaled;
  gap_t    coarse_scaled;
  gap_t    step_position;
  gap_t    frame_position;
  gap_t    gap_bound;
  gap_t    wrap_scaled;
  gap_t    turn_upper;
  gap_t    turn_lower;
  gap_t    upper_wrap_up;
  gap_t    upper_wrap_down;
  gap_t    lower_wrap_up;
  gap_t    lower_wrap_down;
  logic    turn_valid;
  logic    turn_apply;
  phase_t  turn_slope;
  logic    wrap_up;
  logic    wrap_down;
  gap_t    turn_high;
  gap_t    turn_low;
  gap_t    turn_upper_used;
  gap_t    turn_lower_used;
  margin_t above_margin;
  margin_t below_margin;
  gain_t   slope_gain;

  logic signed [PHASE_W:0] slope_difference;

  // The coarse sums and the window offsets are final five clocks before start,
  // so the turn bounds run freely through four registers to keep the products
  // apart. The slope is then compared as its product with B against the frame
  // position plus or minus the bound, which cannot overflow the gap width.
  assign gap_bound   = gap_t'({1'b0, coarse_b}) <<< (PHASE_W - 1);
  assign wrap_scaled = gap_t'({1'b0, coarse_b}) <<< PHASE_W;

  always_ff @(posedge clk) begin
    step_scaled     <= gap_t'(step_woff) * gap_t'(SLIP_UNIT);
    coarse_scaled   <= gap_t'(coarse_a) * gap_t'(4 * SLIP_UNIT);
    step_position   <= step_scaled * gap_t'({1'b0, coarse_b});
    frame_position  <= coarse_scaled - step_position;
    turn_upper      <= frame_position + gap_bound;
    turn_lower      <= frame_position - gap_bound;
    upper_wrap_up   <= turn_upper + wrap_scaled;
    upper_wrap_down <= turn_upper - wrap_scaled;
    lower_wrap_up   <= turn_lower + wrap_scaled;
    lower_wrap_down <= turn_lower - wrap_scaled;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= 1'b0;
    end else begin
      turn_valid <= start;
    end
  end

  // Each angle is multiplied by B on its own, so the slope difference stays
  // out of the products. Where the difference wraps to the slope, the bounds
  // taken at the start are moved by one turn times B instead.
  assign slope_difference = (PHASE_W + 1)'(high_angle) - (PHASE_W + 1)'(low_angle);

  assign wrap_up   = slope_difference > (PHASE_W + 1)'(2 ** (PHASE_W - 1) - 1);
  assign wrap_down = slope_difference < -(PHASE_W + 1)'(2 ** (PHASE_W - 1));

  always_ff @(posedge clk) begin
    if (start) begin
      turn_apply      <= apply;
      turn_slope      <= high_angle - low_angle;
      turn_high       <= gap_t'(high_angle) * gap_t'({1'b0, coarse_b});
      turn_low        <= gap_t'(low_angle) * gap_t'({1'b0, coarse_b});
      turn_upper_used <= wrap_up ? upper_wrap_up : (wrap_down ? upper_wrap_down : turn_upper);
      turn_lower_used <= wrap_up ? lower_wrap_up : (wrap_down ? lower_wrap_down : turn_lower);
    end
  end

  // Each compare is the sign of one three-operand sum
  assign above_margin = margin_t'(turn_upper_used) - margin_t'(turn_high) + margin_t'(turn_low);
  assign below_margin = margin_t'(turn_high) - margin_t'(turn_low) - margin_t'(turn_lower_used);

  // A turned slope moves the gain by one turn times the ramp gain. The gain
  // is kept negated, so the pilot phase needs no negation after its rounding.
  assign slope_gain = gain_t'(turn_slope) * -gain_t'(RAMP_GAIN);

  // ---------------------------------------------------------------------------
  // Ramp gain and scan
  // ---------------------------------------------------------------------------
  gain_t               gain_next;
  gain_t               gain_negated[LANES];
  logic                scan_active;
  logic  [GROUP_W-1:0] scan_group;
  logic  [GROUP_W-1:0] lane_group  [LANES];
  logic  [GROUP_W-1:0] last_group;
  logic  [COUNT_W-1:0] count_less;

  assign count_less = count - 1'b1;
  assign last_group = GROUP_W'(count_less >> LANE_W);

  always_comb begin
    if (manual) begin
      gain_next = manual_gain;
    end else if (!turn_apply) begin
      gain_next = '0;
    end else if (above_margin < 0) begin
      gain_next = slope_gain + TURN_GAIN;
    end else if (below_margin < 0) begin
      gain_next = slope_gain - TURN_GAIN;
    end else begin
      gain_next = slope_gain;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_group  <= '0;
    end else if (turn_valid) begin
      scan_active <= 1'b1;
      scan_group  <= '0;
    end else if (scan_active) begin
      if (scan_group == last_group) begin
        scan_active <= 1'b0;
      end
      scan_group <= scan_group + 1'b1;
    end
  end

  // Each lane keeps its own copy of the gain and of the scan counter, because
  // one register would drive all four ramp products or all four slot selects.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_copy
    gain_t              gain;
    logic [GROUP_W-1:0] group;

    (* keep *)
    always_ff @(posedge clk) begin
      if (turn_valid) begin
        gain <= gain_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || turn_valid) begin
        group <= '0;
      end else if (scan_active) begin
        group <= group + 1'b1;
      end
    end

    assign gain_negated[lane] = gain;
    assign lane_group[lane]   = group;
  end

  // ---------------------------------------------------------------------------
  // Lane reads
  // ---------------------------------------------------------------------------
  logic                    read_valid;
  logic                    read_first;
  logic                    read_last;
  logic        [LANES-1:0] read_keep;
  logic        [LANES-1:0] read_sign;
  logic signed [BIN_W-1:0] read_bin   [LANES];
  fft_sample_t             read_i     [LANES];
  fft_sample_t             read_q     [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= scan_active;
    end
  end

  // The store holds the framed values with the reference sign removed. Putting
  // the sign back recovers the 18-bit rotator input exactly.
  always_ff @(posedge clk) begin
    if (scan_active) begin
      read_first <= (scan_group == '0);
      read_last  <= (scan_group == last_group);
      for (int lane = 0; lane < LANES; lane++) begin
        read_keep[lane] <= keep_mask[{lane_group[lane], LANE_W'(lane)}]
                        && (COUNT_W'({lane_group[lane], LANE_W'(lane)}) < count);
        read_sign[lane] <= slot_sign[{lane_group[lane], LANE_W'(lane)}];
        read_bin[lane]  <= slot_bin[{lane_group[lane], LANE_W'(lane)}];
        read_i[lane]    <= slot_sign[{lane_group[lane], LANE_W'(lane)}]
                        ? FFT_W'(-slot_frame_i[{lane_group[lane], LANE_W'(lane)}])
                        : FFT_W'(slot_frame_i[{lane_group[lane], LANE_W'(lane)}]);
        read_q[lane]    <= slot_sign[{lane_group[lane], LANE_W'(lane)}]
                        ? FFT_W'(-slot_frame_q[{lane_group[lane], LANE_W'(lane)}])
                        : FFT_W'(slot_frame_q[{lane_group[lane], LANE_W'(lane)}]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot ramp phases
  // ---------------------------------------------------------------------------
  product_t    ramp_product[LANES];
  phase_t      ramp_phase  [LANES];
  fft_sample_t ramp_i      [LANES];
  fft_sample_t ramp_q      [LANES];

  // The phase is minus the product rounded half up, which is the negated
  // product rounded half down
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ramp_product[lane] = (product_t'(gain_negated[lane]) * product_t'(read_bin[lane])
                          + product_t'(2 ** (RAMP_SHIFT - 1) - 1)) >>> RAMP_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        ramp_phase[lane] <= PHASE_W'(ramp_product[lane]);
        ramp_i[lane]     <= read_i[lane];
        ramp_q[lane]     <= read_q[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation
  // ---------------------------------------------------------------------------
  fft_sample_t turned_i[LANES];
  fft_sample_t turned_q[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rotator
    cpd_loop_rotator u_rotator (
        .clk  (clk),
        .in_i (ramp_i[lane]),
        .in_q (ramp_q[lane]),
        .phase(ramp_phase[lane]),
        .out_i(turned_i[lane]),
        .out_q(turned_q[lane])
    );
  end

  // Control beside the ramp phase register and the rotator
  localparam int unsigned TAG_DEPTH = ROTATOR_LATENCY + 1;

  logic [TAG_DEPTH-1:0] tag_valid;
  logic [TAG_DEPTH-1:0] tag_first;
  logic [TAG_DEPTH-1:0] tag_last;
  logic [    LANES-1:0] tag_keep  [TAG_DEPTH];
  logic [    LANES-1:0] tag_sign  [TAG_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[TAG_DEPTH-2:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_first   <= {tag_first[TAG_DEPTH-2:0], read_first};
    tag_last    <= {tag_last[TAG_DEPTH-2:0], read_last};
    tag_keep[0] <= read_keep;
    tag_sign[0] <= read_sign;
    for (int depth = 1; depth < TAG_DEPTH; depth++) begin
      tag_keep[depth] <= tag_keep[depth-1];
      tag_sign[depth] <= tag_sign[depth-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Sign and keep
  // ---------------------------------------------------------------------------
  logic   keep_valid;
  logic   keep_first;
  logic   keep_last;
  value_t keep_i     [LANES];
  value_t keep_q     [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_valid <= 1'b0;
    end else begin
      keep_valid <= tag_valid[TAG_DEPTH-1];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid[TAG_DEPTH-1]) begin
      keep_first <= tag_first[TAG_DEPTH-1];
      keep_last  <= tag_last[TAG_DEPTH-1];
      for (int lane = 0; lane < LANES; lane++) begin
        if (!tag_keep[TAG_DEPTH-1][lane]) begin
          keep_i[lane] <= '0;
          keep_q[lane] <= '0;
        end else if (tag_sign[TAG_DEPTH-1][lane]) begin
          keep_i[lane] <= -value_t'(turned_i[lane]);
          keep_q[lane] <= -value_t'(turned_q[lane]);
        end else begin
          keep_i[lane] <= value_t'(turned_i[lane]);
          keep_q[lane] <= value_t'(turned_q[lane]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phasor sum
  // ---------------------------------------------------------------------------
  logic signed [GROUP_SUM_W-1:0] group_i;
  logic signed [GROUP_SUM_W-1:0] group_q;

  always_comb begin
    group_i = '0;
    group_q = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_i = group_i + GROUP_SUM_W'(keep_i[lane]);
      group_q = group_q + GROUP_SUM_W'(keep_q[lane]);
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
      sum_i <= (keep_first ? sum_t'(0) : sum_i) + SUM_W'(group_i);
      sum_q <= (keep_first ? sum_t'(0) : sum_q) + SUM_W'(group_q);
    end
  end

  assign busy = turn_valid || scan_active || read_valid || (tag_valid != '0) || keep_valid;

endmodule
