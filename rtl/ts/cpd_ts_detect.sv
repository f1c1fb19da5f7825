// =============================================================================
// cpd_ts_detect.sv : guard decision, timing average and offset report
// =============================================================================

module cpd_ts_detect
  import cpd_pkg::*;
#(
    localparam int unsigned POS_W       = 13,
    localparam int unsigned ENERGY_W    = 23,
    localparam int unsigned MAGNITUDE_W = 24
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         guard_auto,
    input  logic                         guard_gi128,
    input  logic       [           15:0] threshold,
    // window peaks
    input  logic                         peak_valid,
    input  logic                         peak_gi128,
    input  logic       [      POS_W-1:0] peak_position,
    input  logic       [MAGNITUDE_W-1:0] peak_magnitude,
    input  logic       [   ENERGY_W-1:0] peak_energy,
    input  phase_t                       peak_angle,
    // report
    output ts_status_t                   status,
    output logic                         guard_event,
    output logic       [      POS_W-1:0] event_first
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned DIST_W = POS_W + 1;
  localparam int unsigned AVERAGE_W = POS_W + 3;
  localparam int unsigned TOLERANCE = 4;

  localparam logic [POS_W-1:0] NS_64 = POS_W'(FFT_N + NG_1_64);
  localparam logic [POS_W-1:0] NS_128 = POS_W'(FFT_N + NG_1_128);
  localparam logic [POS_W-1:0] GUARD_64 = POS_W'(NG_1_64);
  localparam logic [POS_W-1:0] GUARD_128 = POS_W'(NG_1_128);

  // ---------------------------------------------------------------------------
  // Normalized peak, one divider per guard
  // ---------------------------------------------------------------------------

  // ratio = 2 |P| / E in Q0.16, which is |P| over the mean energy of the two
  // correlated segments
  logic                 ratio_done   [2];
  logic   [RATIO_W-1:0] ratio_value  [2];
  logic   [  POS_W-1:0] held_position[2];
  phase_t               held_angle   [2];

  for (genvar guard = 0; guard < 2; guard++) begin : g_ratio
    logic start;

    assign start = peak_valid && (peak_gi128 == 1'(guard));

    cpd_ts_ratio #(
        .NUM_W(MAGNITUDE_W + 1),
        .DEN_W(ENERGY_W)
    ) u_ratio (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (start),
        .numerator  ({peak_magnitude, 1'b0}),
        .denominator(peak_energy),
        .done       (ratio_done[guard]),
        .ratio      (ratio_value[guard])
    );

    always_ff @(posedge clk) begin
      if (start) begin
        held_position[guard] <= peak_position;
        held_angle[guard]    <= peak_angle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window measurement
  // ---------------------------------------------------------------------------

  // The dividers have equal latency and their starts are never in the same
  // clock, so at most one result is taken per clock.
  logic             take;
  logic             take_guard;
  logic [POS_W-1:0] take_symbol;
  logic [POS_W-1:0] take_ng;
  logic [POS_W-1:0] take_position;
  logic [POS_W-1:0] take_first;

  assign take          = ratio_done[0] || ratio_done[1];
  assign take_guard    = ratio_done[1];
  assign take_symbol   = take_guard ? NS_128 : NS_64;
  assign take_ng       = take_guard ? GUARD_128 : GUARD_64;
  assign take_position = held_position[take_guard];

  // First useful sample: the sum ending on the last useful sample peaks, so
  // the symbol starts Ng + 1 samples after the peak, modulo Ns.
  logic [POS_W:0] first_raw;

  assign first_raw = (POS_W + 1)'(take_position) + (POS_W + 1)'(take_ng) + 1'b1;
  assign take_first = (first_raw >= (POS_W + 1)'(take_symbol))
                    ? POS_W'(first_raw - (POS_W + 1)'(take_symbol)) : POS_W'(first_raw);

  logic                 m_valid;
  logic                 m_guard;
  logic   [RATIO_W-1:0] m_ratio;
  logic   [  POS_W-1:0] m_position;
  logic   [  POS_W-1:0] m_first;
  phase_t               m_angle;
  logic                 m_above;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      m_guard    <= take_guard;
      m_ratio    <= ratio_value[take_guard];
      m_position <= take_position;
      m_first    <= take_first;
      m_angle    <= held_angle[take_guard];
      m_above    <= (ratio_value[take_guard] >= threshold);
    end
  end

  // ---------------------------------------------------------------------------
  // Distance to the previous window of the same guard
  // ---------------------------------------------------------------------------

  // A window's peak is consistent when it lies within TOLERANCE samples of
  // the previous window's peak, measured the short way round the symbol.
  logic                      last_above   [2];
  logic        [  POS_W-1:0] last_position[2];
  logic                      last_qualify [2];
  logic        [RATIO_W-1:0] last_ratio   [2];

  logic signed [ DIST_W-1:0] step_raw;
  logic signed [ DIST_W-1:0] step_wrapped;
  logic        [  POS_W-1:0] m_symbol;
  logic                      m_close;

  assign m_symbol = m_guard ? NS_128 : NS_64;
  assign step_raw = $signed({1'b0, m_position}) - $signed({1'b0, last_position[m_guard]});

  always_comb begin
    step_wrapped = step_raw;
    if (step_raw > $signed(DIST_W'(m_symbol >> 1))) begin
      step_wrapped = step_raw - $signed({1'b0, m_symbol});
    end else if (step_raw < -$signed(DIST_W'(m_symbol >> 1))) begin
      step_wrapped = step_raw + $signed({1'b0, m_symbol});
    end
  end

  assign m_close = (step_wrapped <= $signed(
      DIST_W'(TOLERANCE)
  )) && (step_wrapped >= -$signed(
      DIST_W'(TOLERANCE)
  ));

  // ---------------------------------------------------------------------------
  // Timing error against the average
  // ---------------------------------------------------------------------------

  // The average keeps two fraction bits and moves a quarter of the way to
  // each new measurement, with the error taken the short way round as well.
  logic        [AVERAGE_W-1:0] average;
  logic        [AVERAGE_W-1:0] average_span;
  logic signed [  AVERAGE_W:0] error_raw;
  logic signed [  AVERAGE_W:0] error_wrapped;

  assign average_span = AVERAGE_W'({m_symbol, 2'b00});
  assign error_raw    = $signed({2'b00, m_first, 2'b00}) - $signed({1'b0, average});

  always_comb begin
    error_wrapped = error_raw;
    if (error_raw >= $signed({3'b000, m_symbol, 1'b0})) begin
      error_wrapped = error_raw - $signed({1'b0, average_span});
    end else if (error_raw < -$signed({3'b000, m_symbol, 1'b0})) begin
      error_wrapped = error_raw + $signed({1'b0, average_span});
    end
  end

  logic                      d_valid;
  logic                      d_guard;
  logic        [RATIO_W-1:0] d_ratio;
  logic        [  POS_W-1:0] d_position;
  logic        [  POS_W-1:0] d_first;
  phase_t                    d_angle;
  logic                      d_above;
  logic                      d_close;
  logic signed [AVERAGE_W:0] d_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid) begin
      d_guard    <= m_guard;
      d_ratio    <= m_ratio;
      d_position <= m_position;
      d_first    <= m_first;
      d_angle    <= m_angle;
      d_above    <= m_above;
      d_close    <= m_close;
      d_error    <= error_wrapped >>> 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Guard decision and report
  // ---------------------------------------------------------------------------
  logic found;
  logic found_gi128;
  logic qualify;
  logic allowed;
  logic outranked;
  logic shadowed;
  logic paired;
  logic acquire;
  logic track;

  // An Ng = 64 signal also gives Ng = 32 peaks near 1 that can stay close by
  // chance, so an Ng = 32 result needs an Ng = 64 result of about the same
  // samples that is clearly weaker. One Ng = 32 window in 130 has none and waits.
  logic [RATIO_W+1:0] shadow_weight;
  logic [RATIO_W+1:0] shadow_limit;

  assign shadow_weight = {last_ratio[0], 2'b00};
  assign shadow_limit  = {1'b0, d_ratio, 1'b0} + {2'b00, d_ratio};

  assign qualify   = d_above && d_close && last_above[d_guard];
  assign allowed   = guard_auto || (d_guard == guard_gi128);
  assign outranked = guard_auto && last_qualify[!d_guard] && (last_ratio[!d_guard] > d_ratio);
  assign shadowed  = guard_auto && d_guard && (!paired || (shadow_weight >= shadow_limit));
  assign acquire   = d_valid && !found && qualify && allowed && !outranked && !shadowed;
  assign track     = d_valid && found && (d_guard == found_gi128) && d_above;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_above[0]   <= 1'b0;
      last_above[1]   <= 1'b0;
      last_qualify[0] <= 1'b0;
      last_qualify[1] <= 1'b0;
      paired          <= 1'b0;
    end else if (d_valid) begin
      last_above[d_guard]   <= d_above;
      last_qualify[d_guard] <= qualify;
      paired                <= !d_guard;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid) begin
      last_position[d_guard] <= d_position;
      last_ratio[d_guard]    <= d_ratio;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found       <= 1'b0;
      found_gi128 <= 1'b0;
      guard_event <= 1'b0;
    end else begin
      guard_event <= acquire;
      if (acquire) begin
        found       <= 1'b1;
        found_gi128 <= d_guard;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_first <= '0;
    end else if (acquire) begin
      event_first <= d_first;
    end
  end

  phase_t               frac_cfo;
  logic   [RATIO_W-1:0] corr_metric;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_cfo    <= '0;
      corr_metric <= '0;
    end else if (acquire || track) begin
      frac_cfo    <= -d_angle;
      corr_metric <= d_ratio;
    end else if (d_valid && !found) begin
      corr_metric <= d_ratio;
    end
  end

  // ---------------------------------------------------------------------------
  // Timing average
  // ---------------------------------------------------------------------------
  logic                        update_valid;
  logic                        update_first;
  logic signed [  AVERAGE_W:0] update_error;
  logic signed [  AVERAGE_W:0] average_next;
  logic        [AVERAGE_W-1:0] found_span;
  logic        [AVERAGE_W-1:0] rounded;
  logic        [ TIMING_W-1:0] timing;

  assign found_span = found_gi128 ? AVERAGE_W'({NS_128, 2'b00}) : AVERAGE_W'({NS_64, 2'b00});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= acquire || track;
    end
  end

  always_ff @(posedge clk) begin
    if (acquire || track) begin
      update_first <= acquire;
      update_error <= acquire ? $signed({2'b00, d_first, 2'b00}) : d_error;
    end
  end

  always_comb begin
    if (update_first) begin
      average_next = update_error;
    end else begin
      average_next = $signed({1'b0, average}) + update_error;
      if (average_next < 0) begin
        average_next = average_next + $signed({1'b0, found_span});
      end else if (average_next >= $signed({1'b0, found_span})) begin
        average_next = average_next - $signed({1'b0, found_span});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      average <= '0;
    end else if (update_valid) begin
      average <= AVERAGE_W'(average_next);
    end
  end

  // Round to whole samples, where the top half of the last sample wraps to 0
  assign rounded = average + AVERAGE_W'(2);
  assign timing = (!found || (rounded >= found_span)) ? '0 : TIMING_W'(rounded >> 2);

  assign status = '{
          guard_found: found,
          gi128: found_gi128,
          timing: timing,
          frac_cfo: frac_cfo,
          corr_metric: corr_metric
      };

endmodule
