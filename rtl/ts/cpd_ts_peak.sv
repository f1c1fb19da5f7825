// =============================================================================
// cpd_ts_peak.sv : timing metric and peak search per guard window
// =============================================================================

module cpd_ts_peak
  import cpd_pkg::*;
#(
    localparam int unsigned POS_W       = 13,
    localparam int unsigned ENERGY_W    = 23,
    localparam int unsigned CORDIC_W    = 25,
    localparam int unsigned ANGLE_W     = 20,
    localparam int unsigned MAGNITUDE_W = 24
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // CORDIC output with its tag
    input  logic                          in_valid,
    input  logic        [   CORDIC_W-1:0] in_magnitude,
    input  logic        [    ANGLE_W-1:0] in_angle,
    input  logic                          in_gi128,
    input  logic        [   ENERGY_W-1:0] in_energy,
    input  logic        [      POS_W-1:0] in_position,
    input  logic                          in_window_end,
    // last useful sample of a framed symbol
    input  logic                          frame_pending,
    input  logic                          frame_gi128,
    input  logic        [      POS_W-1:0] frame_position,
    output logic                          frame_hit,
    output logic signed [  TS_PEAK_W-1:0] frame_offset,
    output logic        [MAGNITUDE_W-1:0] frame_magnitude,
    output logic        [   ENERGY_W-1:0] frame_energy,
    // strongest point of each finished window
    output logic                          peak_valid,
    output logic                          peak_gi128,
    output logic        [      POS_W-1:0] peak_position,
    output logic        [MAGNITUDE_W-1:0] peak_magnitude,
    output logic        [   ENERGY_W-1:0] peak_energy,
    output phase_t                        peak_angle
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned PRODUCT_W = CORDIC_W + GAIN_W;
  localparam int unsigned METRIC_W = MAGNITUDE_W + 1;
  localparam int unsigned ANGLE_DROP = ANGLE_W - PHASE_W;

  // Reciprocal of the CORDIC gain, 2^16 / 1.6467602
  localparam logic [GAIN_W-1:0] INVERSE_GAIN = 16'd39797;

  // ---------------------------------------------------------------------------
  // Metric
  // ---------------------------------------------------------------------------

  // The metric is |P| - E / 2, the maximum-likelihood form for a high SNR.
  logic        [MAGNITUDE_W-1:0] scaled;
  phase_t                        rounded_angle;

  logic                          gain_valid;
  logic                          gain_gi128;
  logic        [MAGNITUDE_W-1:0] gain_magnitude;
  logic        [   ENERGY_W-1:0] gain_energy;
  logic        [      POS_W-1:0] gain_position;
  logic                          gain_window_end;
  phase_t                        gain_angle;

  logic                          metric_valid;
  logic                          metric_gi128;
  logic signed [   METRIC_W-1:0] metric;
  logic        [MAGNITUDE_W-1:0] metric_magnitude;
  logic        [   ENERGY_W-1:0] metric_energy;
  logic        [      POS_W-1:0] metric_position;
  logic                          metric_window_end;
  phase_t                        metric_angle;

  assign scaled = MAGNITUDE_W'((PRODUCT_W'(in_magnitude) * PRODUCT_W'(INVERSE_GAIN)) >> GAIN_W);
  assign rounded_angle = PHASE_W'((in_angle + ANGLE_W'(1 << (ANGLE_DROP - 1))) >> ANGLE_DROP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_valid   <= 1'b0;
      metric_valid <= 1'b0;
    end else begin
      gain_valid   <= in_valid;
      metric_valid <= gain_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      gain_gi128      <= in_gi128;
      gain_magnitude  <= scaled;
      gain_energy     <= in_energy;
      gain_position   <= in_position;
      gain_window_end <= in_window_end;
      gain_angle      <= rounded_angle;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid) begin
      metric_gi128 <= gain_gi128;
      metric_magnitude <= gain_magnitude;
      metric <= $signed({1'b0, gain_magnitude}) - $signed({2'b00, gain_energy[ENERGY_W-1:1]});
      metric_energy <= gain_energy;
      metric_position <= gain_position;
      metric_window_end <= gain_window_end;
      metric_angle <= gain_angle;
    end
  end

  // ---------------------------------------------------------------------------
  // Metric around a framed symbol's last useful sample
  // ---------------------------------------------------------------------------

  // The search covers SEARCH samples either side of the last useful sample.
  // M and E are kept from its centre, and the first largest metric gives the
  // offset.
  localparam int unsigned SEARCH = TS_PEAK_SEARCH;
  localparam logic [POS_W-1:0] NS_64 = POS_W'(FFT_N + NG_1_64);
  localparam logic [POS_W-1:0] NS_128 = POS_W'(FFT_N + NG_1_128);

  typedef logic signed [TS_PEAK_W-1:0] offset_t;

  logic        [   POS_W-1:0] frame_length;
  logic        [   POS_W-1:0] search_first;
  logic                       search_take;
  logic                       search_open;
  logic                       search_active;
  offset_t                    search_step;
  offset_t                    best_offset;
  logic signed [METRIC_W-1:0] best_metric;
  logic                       search_better;

  assign frame_length = frame_gi128 ? NS_128 : NS_64;
  assign search_first = (frame_position >= POS_W'(SEARCH)) ? (frame_position - POS_W'(SEARCH))
                                                            : (frame_position + frame_length
                                                               - POS_W'(SEARCH));
  assign search_take = metric_valid && frame_pending && (metric_gi128 == frame_gi128);
  assign search_open = search_take && !search_active && (metric_position == search_first);
  assign search_better = search_active && (metric > best_metric);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_active <= 1'b0;
      search_step   <= '0;
      frame_hit     <= 1'b0;
    end else begin
      frame_hit <= 1'b0;
      if (search_open) begin
        search_active <= 1'b1;
        search_step   <= offset_t'(1 - int'(SEARCH));
      end else if (search_take && search_active) begin
        search_step <= search_step + 1'b1;
        if (search_step == offset_t'(SEARCH)) begin
          search_active <= 1'b0;
          frame_hit     <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_open) begin
      best_metric <= metric;
      best_offset <= offset_t'(-int'(SEARCH));
    end else if (search_take && search_better) begin
      best_metric <= metric;
      best_offset <= search_step;
    end
  end

  assign frame_offset = best_offset;

  always_ff @(posedge clk) begin
    if (search_take && search_active && (search_step == '0)) begin
      frame_magnitude <= metric_magnitude;
      frame_energy    <= metric_energy;
    end
  end

  // ---------------------------------------------------------------------------
  // Peak per guard
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [METRIC_W-1:0] metric;
    logic [POS_W-1:0]           position;
    logic [MAGNITUDE_W-1:0]     magnitude;
    logic [ENERGY_W-1:0]        energy;
    phase_t                     angle;
  } peak_t;

  peak_t best    [2];
  logic  fresh   [2];
  peak_t current;
  peak_t chosen;
  logic  guard;
  logic  better;

  assign guard = metric_gi128;
  assign current = '{
          metric: metric,
          position: metric_position,
          magnitude: metric_magnitude,
          energy: metric_energy,
          angle: metric_angle
      };
  assign better = fresh[guard] || (metric > best[guard].metric);
  assign chosen = better ? current : best[guard];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh[0] <= 1'b1;
      fresh[1] <= 1'b1;
    end else if (metric_valid) begin
      fresh[guard] <= metric_window_end;
    end
  end

  always_ff @(posedge clk) begin
    if (metric_valid) begin
      best[guard] <= chosen;
    end
  end

  // ---------------------------------------------------------------------------
  // Window result
  // ---------------------------------------------------------------------------

  // Window 0 is dropped. Its sums hold fewer than Ng terms and read a ratio
  // near 1 at any timing, which would pass for a guard.
  logic started[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started[0] <= 1'b0;
      started[1] <= 1'b0;
    end else if (metric_valid && metric_window_end) begin
      started[guard] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else begin
      peak_valid <= metric_valid && metric_window_end && started[guard];
    end
  end

  always_ff @(posedge clk) begin
    if (metric_valid && metric_window_end) begin
      peak_gi128     <= guard;
      peak_position  <= chosen.position;
      peak_magnitude <= chosen.magnitude;
      peak_energy    <= chosen.energy;
      peak_angle     <= chosen.angle;
    end
  end

endmodule
