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
    input  logic                     clk,
    input  logic                     rst_n,
    // CORDIC output with its tag
    input  logic                     in_valid,
    input  logic   [   CORDIC_W-1:0] in_magnitude,
    input  logic   [    ANGLE_W-1:0] in_angle,
    input  logic                     in_gi128,
    input  logic   [   ENERGY_W-1:0] in_energy,
    input  logic   [      POS_W-1:0] in_position,
    input  logic                     in_window_end,
    // last useful sample of a framed symbol
    input  logic                     frame_pending,
    input  logic                     frame_gi128,
    input  logic   [      POS_W-1:0] frame_position,
    output logic                     frame_hit,
    output logic   [MAGNITUDE_W-1:0] frame_magnitude,
    output logic   [   ENERGY_W-1:0] frame_energy,
    // strongest point of each finished window
    output logic                     peak_valid,
    output logic                     peak_gi128,
    output logic   [      POS_W-1:0] peak_position,
    output logic   [MAGNITUDE_W-1:0] peak_magnitude,
    output logic   [   ENERGY_W-1:0] peak_energy,
    output phase_t                   peak_angle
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
  // Metric of a framed symbol's last useful sample
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_hit <= 1'b0;
    end else begin
      frame_hit <= metric_valid && frame_pending && (metric_gi128 == frame_gi128)
                && (metric_position == frame_position);
    end
  end

  always_ff @(posedge clk) begin
    if (metric_valid) begin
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else begin
      peak_valid <= metric_valid && metric_window_end;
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
