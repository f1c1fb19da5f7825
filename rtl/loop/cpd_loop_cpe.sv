// =============================================================================
// cpd_loop_cpe.sv : continual-pilot store, outlier rejection and phasor sums
// =============================================================================

module cpd_loop_cpe
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // continual-pilot beats
    input  logic        cp_valid,
    input  logic        cp_first,
    input  logic        cp_last,
    input  fft_sample_t cp_i,
    input  fft_sample_t cp_q,
    input  logic        cp_sign,
    input  logic        cp_low,
    // phasor sums of the kept pilots, whole span and each half
    output logic        sum_valid,
    output sum_t        sum_i,
    output sum_t        sum_q,
    output sum_t        low_i,
    output sum_t        low_q,
    output sum_t        high_i,
    output sum_t        high_q,
    output logic        low_kept,
    output logic        high_kept
);

  // ---------------------------------------------------------------------------
  // Beat capture
  // ---------------------------------------------------------------------------
  logic                      beat_valid;
  logic                      beat_first;
  logic                      beat_last;
  logic                      beat_low;
  value_t                    beat_i;
  value_t                    beat_q;
  power_t                    square_i;
  power_t                    square_q;
  logic signed [POWER_W-1:0] product_i;
  logic signed [POWER_W-1:0] product_q;

  assign product_i = cp_i * cp_i;
  assign product_q = cp_q * cp_q;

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
      beat_first <= cp_first;
      beat_last  <= cp_last;
      beat_low   <= cp_low;
      beat_i     <= cp_sign ? -value_t'(cp_i) : value_t'(cp_i);
      beat_q     <= cp_sign ? -value_t'(cp_q) : value_t'(cp_q);
      square_i   <= power_t'(product_i);
      square_q   <= power_t'(product_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot store
  // ---------------------------------------------------------------------------
  value_t               slot_i     [CP_SLOTS];
  value_t               slot_q     [CP_SLOTS];
  power_t               slot_power [CP_SLOTS];
  logic                 slot_low   [CP_SLOTS];
  logic   [COUNT_W-1:0] count;
  logic   [TOTAL_W-1:0] total;
  logic                 collecting;
  power_t               beat_power;
  logic                 pass_beat;
  logic                 store;
  logic                 pass_end;
  logic   [ SLOT_W-1:0] store_slot;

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
        total <= (beat_first ? '0 : total) + TOTAL_W'(beat_power);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      slot_i[store_slot]     <= beat_i;
      slot_q[store_slot]     <= beat_q;
      slot_power[store_slot] <= beat_power;
      slot_low[store_slot]   <= beat_low;
    end
  end

  // ---------------------------------------------------------------------------
  // Rejection scan, LANES slots per clock
  // ---------------------------------------------------------------------------
  logic                scan_active;
  logic [ GROUP_W-1:0] scan_group;
  logic [ GROUP_W-1:0] last_group;
  logic [ COUNT_W-1:0] count_less;
  logic [FACTOR_W-1:0] factor;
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

  // The count is final one clock after the last beat, and the products use
  // the factor two clocks later, so it is registered to keep the adder out of
  // the multiplier path.
  always_ff @(posedge clk) begin
    factor <= count + FACTOR_W'(REJECT_RATIO - 1);
  end

  // Lane reads
  logic               read_valid;
  logic               read_first;
  logic               read_last;
  logic   [LANES-1:0] read_live;
  logic   [LANES-1:0] read_low;
  power_t             read_power [LANES];
  value_t             read_i     [LANES];
  value_t             read_q     [LANES];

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
      for (int lane = 0; lane < LANES; lane++) begin
        read_live[lane]  <= COUNT_W'({scan_group, LANE_W'(lane)}) < count;
        read_power[lane] <= slot_power[{scan_group, LANE_W'(lane)}];
        read_low[lane]   <= slot_low[{scan_group, LANE_W'(lane)}];
        read_i[lane]     <= slot_i[{scan_group, LANE_W'(lane)}];
        read_q[lane]     <= slot_q[{scan_group, LANE_W'(lane)}];
      end
    end
  end

  // Lane products
  logic                  lane_valid;
  logic                  lane_first;
  logic                  lane_last;
  logic   [   LANES-1:0] lane_live;
  logic   [   LANES-1:0] lane_low;
  logic   [SCALED_W-1:0] lane_scaled[LANES];
  value_t                lane_i     [LANES];
  value_t                lane_q     [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      lane_first <= read_first;
      lane_last  <= read_last;
      lane_live  <= read_live;
      lane_low   <= read_low;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_scaled[lane] <= factor * read_power[lane];
        lane_i[lane]      <= read_i[lane];
        lane_q[lane]      <= read_q[lane];
      end
    end
  end

  // Kept pilots
  logic               keep_valid;
  logic               keep_first;
  logic               keep_last;
  value_t             keep_i     [LANES];
  value_t             keep_q     [LANES];
  logic   [LANES-1:0] keep_low;
  logic   [LANES-1:0] keep_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_valid <= 1'b0;
    end else begin
      keep_valid <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      keep_first <= lane_first;
      keep_last  <= lane_last;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_live[lane] && (BOUND_W'(lane_scaled[lane]) <= bound)) begin
          keep_i[lane]    <= lane_i[lane];
          keep_q[lane]    <= lane_q[lane];
          keep_low[lane]  <= lane_low[lane];
          keep_high[lane] <= !lane_low[lane];
        end else begin
          keep_i[lane]    <= '0;
          keep_q[lane]    <= '0;
          keep_low[lane]  <= 1'b0;
          keep_high[lane] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phasor sum
  // ---------------------------------------------------------------------------
  logic signed [GROUP_SUM_W-1:0] group_i;
  logic signed [GROUP_SUM_W-1:0] group_q;
  logic signed [GROUP_SUM_W-1:0] group_low_i;
  logic signed [GROUP_SUM_W-1:0] group_low_q;
  logic signed [GROUP_SUM_W-1:0] group_high_i;
  logic signed [GROUP_SUM_W-1:0] group_high_q;

  always_comb begin
    group_i      = '0;
    group_q      = '0;
    group_low_i  = '0;
    group_low_q  = '0;
    group_high_i = '0;
    group_high_q = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_i = group_i + GROUP_SUM_W'(keep_i[lane]);
      group_q = group_q + GROUP_SUM_W'(keep_q[lane]);
      if (keep_low[lane]) begin
        group_low_i = group_low_i + GROUP_SUM_W'(keep_i[lane]);
        group_low_q = group_low_q + GROUP_SUM_W'(keep_q[lane]);
      end else begin
        group_high_i = group_high_i + GROUP_SUM_W'(keep_i[lane]);
        group_high_q = group_high_q + GROUP_SUM_W'(keep_q[lane]);
      end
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
      low_i <= (keep_first ? sum_t'(0) : low_i) + SUM_W'(group_low_i);
      low_q <= (keep_first ? sum_t'(0) : low_q) + SUM_W'(group_low_q);
      high_i <= (keep_first ? sum_t'(0) : high_i) + SUM_W'(group_high_i);
      high_q <= (keep_first ? sum_t'(0) : high_q) + SUM_W'(group_high_q);
      low_kept <= (!keep_first && low_kept) || (keep_low != '0);
      high_kept <= (!keep_first && high_kept) || (keep_high != '0);
    end
  end

endmodule
