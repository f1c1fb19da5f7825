// =============================================================================
// cpd_ts.sv : time synchronizer, guard correlator and FFT framing
// =============================================================================

module cpd_ts
  import cpd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          cpd_cfg_if.ts      cfg_bus,
          cpd_sample_if.snk  in,
          cpd_fftw_if.framer fftw,
          cpd_loop_if.framer loop
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned POS_W = 13;
  localparam int unsigned CORR_W = 23;
  localparam int unsigned ENERGY_W = 23;
  localparam int unsigned CORDIC_W = CORR_W + 2;
  localparam int unsigned ANGLE_W = 20;
  localparam int unsigned MAGNITUDE_W = 24;

  typedef struct packed {
    logic                gi128;
    logic [ENERGY_W-1:0] energy;
    logic [POS_W-1:0]    position;
    logic                window_end;
  } sum_tag_t;

  // A restart of the chain resets the unit like the datapath reset, except
  // for the framer's sequence number.
  logic run_rst_n;

  assign run_rst_n = rst_n && !loop.restart;

  // ---------------------------------------------------------------------------
  // Guard correlation sums
  // ---------------------------------------------------------------------------
  logic                     sum_valid;
  logic signed [CORR_W-1:0] sum_re;
  logic signed [CORR_W-1:0] sum_im;
  sum_tag_t                 sum_tag;

  cpd_ts_corr u_corr (
      .clk           (clk),
      .rst_n         (run_rst_n),
      .sample_valid  (in.valid),
      .sample_i      (in.i),
      .sample_q      (in.q),
      .sum_valid     (sum_valid),
      .sum_gi128     (sum_tag.gi128),
      .sum_re        (sum_re),
      .sum_im        (sum_im),
      .sum_energy    (sum_tag.energy),
      .sum_position  (sum_tag.position),
      .sum_window_end(sum_tag.window_end)
  );

  // ---------------------------------------------------------------------------
  // Magnitude and angle
  // ---------------------------------------------------------------------------
  logic                    cordic_valid;
  logic     [CORDIC_W-1:0] cordic_magnitude;
  logic     [ ANGLE_W-1:0] cordic_angle;
  sum_tag_t                cordic_tag;

  cpd_ts_cordic #(
      .IN_W (CORR_W),
      .TAG_W($bits(sum_tag_t))
  ) u_cordic (
      .clk          (clk),
      .rst_n        (run_rst_n),
      .in_valid     (sum_valid),
      .in_x         (sum_re),
      .in_y         (sum_im),
      .in_tag       (sum_tag),
      .out_valid    (cordic_valid),
      .out_magnitude(cordic_magnitude),
      .out_angle    (cordic_angle),
      .out_tag      (cordic_tag)
  );

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  logic                     peak_valid;
  logic                     peak_gi128;
  logic   [      POS_W-1:0] peak_position;
  logic   [MAGNITUDE_W-1:0] peak_magnitude;
  logic   [   ENERGY_W-1:0] peak_energy;
  phase_t                   peak_angle;

  logic                     last_pending;
  logic                     last_gi128;
  logic   [      POS_W-1:0] last_position;
  seq_t                     last_seq;
  logic                     frame_hit;
  logic   [  TS_PEAK_W-1:0] frame_offset;
  logic   [MAGNITUDE_W-1:0] frame_magnitude;
  logic   [   ENERGY_W-1:0] frame_energy;

  cpd_ts_peak u_peak (
      .clk            (clk),
      .rst_n          (run_rst_n),
      .in_valid       (cordic_valid),
      .in_magnitude   (cordic_magnitude),
      .in_angle       (cordic_angle),
      .in_gi128       (cordic_tag.gi128),
      .in_energy      (cordic_tag.energy),
      .in_position    (cordic_tag.position),
      .in_window_end  (cordic_tag.window_end),
      .frame_pending  (last_pending),
      .frame_gi128    (last_gi128),
      .frame_position (last_position),
      .frame_hit      (frame_hit),
      .frame_offset   (frame_offset),
      .frame_magnitude(frame_magnitude),
      .frame_energy   (frame_energy),
      .peak_valid     (peak_valid),
      .peak_gi128     (peak_gi128),
      .peak_position  (peak_position),
      .peak_magnitude (peak_magnitude),
      .peak_energy    (peak_energy),
      .peak_angle     (peak_angle)
  );

  // ---------------------------------------------------------------------------
  // Guard decision and report
  // ---------------------------------------------------------------------------

  // With guard_auto off, only the configured guard can be acquired
  ts_status_t             status;
  logic                   guard_event;
  logic       [POS_W-1:0] event_first;

  cpd_ts_detect u_detect (
      .clk           (clk),
      .rst_n         (run_rst_n),
      .guard_auto    (cfg_bus.cfg.guard_auto),
      .guard_gi128   (cfg_bus.cfg.gi128),
      .threshold     (cfg_bus.cfg.guard_threshold),
      .peak_valid    (peak_valid),
      .peak_gi128    (peak_gi128),
      .peak_position (peak_position),
      .peak_magnitude(peak_magnitude),
      .peak_energy   (peak_energy),
      .peak_angle    (peak_angle),
      .status        (status),
      .guard_event   (guard_event),
      .event_first   (event_first)
  );

  assign cfg_bus.ts_status = status;

  // Fractional offset of the window result that acquired the guard
  phase_t acquired_frac;
  phase_t start_frac;

  always_ff @(posedge clk) begin
    if (!run_rst_n) begin
      acquired_frac <= '0;
    end else if (guard_event) begin
      acquired_frac <= status.frac_cfo;
    end
  end

  assign start_frac = guard_event ? status.frac_cfo : acquired_frac;

  always_comb begin
    cfg_bus.ts_events           = '0;
    cfg_bus.ts_events[EV_GUARD] = guard_event;
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  cpd_ts_framer u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (loop.restart),
      .sample_valid (in.valid),
      .sample_i     (in.i),
      .sample_q     (in.q),
      .manual       (cfg_bus.cfg.manual),
      .man_gi128    (cfg_bus.cfg.gi128),
      .man_timing   (cfg_bus.cfg.man_timing),
      .found_event  (guard_event),
      .found_gi128  (status.gi128),
      .found_first  (event_first),
      .found_frac   (start_frac),
      .slip_valid   (loop.slip_valid),
      .slip_late    (loop.slip_late),
      .slip_count   (loop.slip_count),
      .fftw_valid   (fftw.valid),
      .fftw_i       (fftw.i),
      .fftw_q       (fftw.q),
      .fftw_index   (fftw.index),
      .fftw_start   (fftw.start),
      .fftw_desc    (fftw.desc),
      .boundary     (loop.boundary),
      .period_mark  (loop.period_mark),
      .bnd_framed   (loop.bnd_framed),
      .bnd_seq      (loop.bnd_seq),
      .bnd_index    (loop.bnd_index),
      .bnd_next     (loop.bnd_next),
      .bnd_woff     (loop.bnd_woff),
      .bnd_gi128    (loop.bnd_gi128),
      .bnd_frac     (loop.bnd_frac),
      .last_pending (last_pending),
      .last_gi128   (last_gi128),
      .last_position(last_position),
      .last_seq     (last_seq),
      .last_taken   (frame_hit)
  );

  // ---------------------------------------------------------------------------
  // Correlation ratio of each framed symbol
  // ---------------------------------------------------------------------------
  seq_t                        ratio_seq;
  logic signed [TS_PEAK_W-1:0] ratio_offset;

  always_ff @(posedge clk) begin
    if (frame_hit) begin
      ratio_seq    <= last_seq;
      ratio_offset <= frame_offset;
    end
  end

  cpd_ts_ratio #(
      .NUM_W(MAGNITUDE_W + 1),
      .DEN_W(ENERGY_W)
  ) u_frame_ratio (
      .clk        (clk),
      .rst_n      (run_rst_n),
      .start      (frame_hit),
      .numerator  ({frame_magnitude, 1'b0}),
      .denominator(frame_energy),
      .done       (loop.ratio_valid),
      .ratio      (loop.ratio)
  );

  assign loop.ratio_seq    = ratio_seq;
  assign loop.ratio_offset = ratio_offset;

endmodule
