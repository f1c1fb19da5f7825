// =============================================================================
// cpd_est_pkg.sv : channel estimator widths and records
// =============================================================================

package cpd_est_pkg;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Interpolation filters
  // ---------------------------------------------------------------------------
  localparam int unsigned FILTER_TAPS = 16;
  localparam int unsigned FILTER_PHASES = 96;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned FCLASS_SEL_W = 2;
  localparam int unsigned VIRTUAL_SIDE = 8;  // virtual grid points per segment end
  localparam int unsigned PRED_PILOTS = 14;  // pilots behind a span-end prediction
  localparam int unsigned PRED_POINT_W = 3;
  localparam int unsigned PRED_PILOT_W = 4;
  localparam int unsigned PRED_FRAC = 12;

  typedef logic signed [COEF_W-1:0] coef_t;

  // ---------------------------------------------------------------------------
  // Rotators
  // ---------------------------------------------------------------------------
  localparam int unsigned SINE_INDEX_W = 9;
  localparam int unsigned SINE_W = 18;
  localparam int unsigned SINE_FRAC = 16;
  localparam int unsigned ROT_LATENCY = 4;

  // ---------------------------------------------------------------------------
  // Grid, positions and buffers
  // ---------------------------------------------------------------------------
  localparam int unsigned GRID_W = 10;  // signed grid index, up to 300 at P = 12
  localparam int unsigned POS_W = 14;  // signed span position of a grid point
  localparam int unsigned GRID_STEP_W = 7;  // P, 12 to 96
  localparam int unsigned TAU_W = 8;  // centre delay, samples, up to 128
  localparam int unsigned BANK_DEPTH = 64;  // grid bank entries
  localparam int unsigned BANK_PTR_W = 6;
  localparam int unsigned BANK_COUNT_W = 10;  // entries written in one symbol
  localparam int unsigned LINE_DEPTH = 1024;
  localparam int unsigned LINE_COUNT_W = 11;
  localparam int unsigned SEG_DEPTH = 16;
  localparam int unsigned NUM_GROUPS = SPAN_CELLS / NOISE_GROUP;
  localparam int unsigned GROUP_W = 7;
  localparam int unsigned GROUP_POS_W = 6;
  localparam int unsigned NOISE_W = 32;  // noise variance state, cell units squared
  localparam int unsigned NOISE_ALIGN_LIMIT = 2;  // largest exponent step a state survives
  localparam int unsigned ZONE_REACH_W = DC_ZONE_W + 2;  // zone bound against the held carrier
  localparam int unsigned LOO_FULL_ROW = 49;  // leave-one-out rows of the coefficient table
  localparam int unsigned LOO_NEAR_ROW = 50;
  localparam int unsigned DIFF_W = EST_W + 1;  // pilot residual
  localparam int unsigned ENERGY_W = 2 * DIFF_W;
  localparam int unsigned NOISE_SCALE_W = 19;
  localparam int unsigned NOISE_SCALE_FRAC = 16;
  localparam int unsigned CP_NOISE_SCALE = 356807;  // 2^16 * 49/9
  localparam int unsigned GROUP_SHIFT = 2;
  localparam int unsigned GLOBAL_SHIFT = 4;
  localparam int unsigned GLOBAL_CLIP = 2;  // residuals above 4x the global average are clipped
  localparam int unsigned REFERENCE_SHIFT = 2;
  localparam int unsigned REFERENCE_CLIP = 1;  // CP residuals above 2x the reference are clipped
  localparam int unsigned GLOBAL_HELD = 2;  // residuals held before the global state starts
  localparam int unsigned GLOBAL_YOUNG = 16;  // residuals after the start with the fast gain
  localparam int unsigned GLOBAL_YOUNG_SHIFT = 2;
  localparam int unsigned CP_OUTLIER_SHIFT = 4;  // CP residuals above 16x the reference
  localparam int unsigned LEVEL_FRAC = 4;  // level fraction bits, sixteenths of an octave
  localparam int unsigned LEVEL_IN_W = 40;
  localparam int unsigned LEVEL_MSB_W = 6;
  localparam int unsigned LEVEL_W = LEVEL_MSB_W + LEVEL_FRAC;
  localparam int unsigned FALL_FACTOR_W = 16;
  localparam int unsigned FALL_FACTOR_FRAC = 15;
  localparam int unsigned EXPORT_VALUES = 1024;
  localparam int unsigned EXPORT_INDEX_W = 10;
  localparam int unsigned EXPORT_DEPTH = 76;  // grid indices 0 to 75 at P = 48
  localparam int unsigned EXPORT_ADDR_W = 7;
  localparam int unsigned DROP_W = 8;
  localparam int unsigned LS_SCALE = 56174;  // 3/7 * 2^17
  localparam int unsigned LS_FRAC = 17;
  localparam int signed SPAN_CENTRE = 1800;
  localparam int unsigned SLOPE_PILOTS = 5;  // pilots per segment end for the phase slope
  localparam int unsigned SCREEN_TAPS = 3;  // segment-end screen, pilots per prediction
  localparam int unsigned SCREEN_HOLD = SLOPE_PILOTS + 2 + SCREEN_TAPS;  // pilots it reads
  localparam int unsigned SCREEN_COUNT_W = 4;
  localparam int unsigned SCREEN_COEF_W = 18;
  localparam int unsigned SCREEN_FRAC = 14;
  localparam int unsigned SCREEN_PHASE_W = 7;
  localparam int unsigned BLOCK_POS_W = 12;  // carrier position within a KL1 block
  localparam int unsigned SCREEN_GRID_PHASE = 96;  // screen row of a whole grid interval
  localparam int unsigned PAIR_W = 40;  // sum of four pilot pair products
  localparam int unsigned DIST_W = 11;  // anchor to virtual point, carriers
  localparam int unsigned RECIP_12 = 349525;  // 2^22 / 12
  localparam int unsigned RECIP_24 = 174763;  // 2^22 / 24
  localparam int unsigned RECIP_48 = 87381;  // 2^22 / 48
  localparam int unsigned RECIP_96 = 43691;  // 2^22 / 96
  localparam int unsigned RECIP_FRAC = 22;

  // Leave-one-out residual to cell noise, 2^16 * (49/9) / (1 + sum of squared taps)
  localparam logic [NOISE_SCALE_W-1:0] LOO_FULL_SCALE[4] = '{
      19'd56399, 19'd76029, 19'd141920, 19'd212781
  };
  localparam logic [NOISE_SCALE_W-1:0] LOO_NEAR_SCALE[4] = '{
      19'd67895, 19'd75080, 19'd139621, 19'd210641
  };

  // The same on time-interpolated pilots, by class and by the centre's comb offset j
  localparam logic [NOISE_SCALE_W-1:0] LOO_FULL_SCALE_2D[4][4] = '{
      '{19'd82023, 19'd82038, 19'd82042, 19'd82036},
      '{19'd110203, 19'd110851, 19'd110974, 19'd110326},
      '{19'd181869, 19'd205040, 19'd238635, 19'd207853},
      '{19'd250222, 19'd319284, 19'd380001, 19'd316051}
  };
  localparam logic [NOISE_SCALE_W-1:0] LOO_NEAR_SCALE_2D[4][4] = '{
      '{19'd98657, 19'd98855, 19'd98807, 19'd98707},
      '{19'd108879, 19'd109422, 19'd109552, 19'd108977},
      '{19'd179814, 19'd203558, 19'd233260, 19'd202626},
      '{19'd248423, 19'd314784, 19'd376462, 19'd312803}
  };

  // Largest delay spread each class takes, by P = 12, 24, 48, 96 and class 1 to 3
  localparam int unsigned SPREAD_W = 12;
  localparam logic [SPREAD_W-1:0] CLASS_LIMIT[4][3] = '{
      '{12'd180, 12'd116, 12'd52},
      '{12'd90, 12'd58, 12'd26},
      '{12'd33, 12'd17, 12'd1},
      '{12'd16, 12'd8, 12'd0}
  };

  // Fall factors 2^15 * 2^(-r/16)
  localparam logic [FALL_FACTOR_W-1:0] FALL_FACTOR[16] = '{
      16'd32768, 16'd31379, 16'd30048, 16'd28774, 16'd27554, 16'd26386, 16'd25268, 16'd24196,
      16'd23170, 16'd22188, 16'd21247, 16'd20347, 16'd19484, 16'd18658, 16'd17867, 16'd17109
  };

  typedef logic [LEVEL_W-1:0] level_t;

  typedef logic signed [SCREEN_COEF_W-1:0] screen_coef_t;
  typedef logic signed [GRID_W-1:0] grid_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Pilot residual taken by a filter pass
  typedef enum logic [1:0] {
    RES_NONE = 2'd0,
    RES_NEAR = 2'd1,
    RES_FULL = 2'd2,
    RES_CP   = 2'd3
  } residual_e;
  typedef logic signed [POS_W-1:0] pos_t;

  typedef struct packed {
    est_sample_t i;
    est_sample_t q;
  } complex_t;

  // Look-ahead line entry
  typedef struct packed {
    fft_sample_t i;
    fft_sample_t q;
    cell_class_e cls;
    span_t       span;
    logic        live;
    logic        sign;
  } line_t;

  // Segment record from the grid writer to the filter
  typedef struct packed {
    logic [BANK_COUNT_W-1:0] base;
    grid_t                   first_grid;
  } segment_t;

  // ---------------------------------------------------------------------------
  // Input derotation offset
  // ---------------------------------------------------------------------------
  // The framer rotates the back-off of an automatic window out of the FFT
  // input, so the estimator adds it back to place the first path at delay B.
  function automatic woff_t derotation_woff(input woff_t woff, input logic gi128,
                                            input logic manual);
    if (manual) begin
      return woff;
    end
    return woff + (gi128 ? woff_t'(NG_1_128 / 16) : woff_t'(NG_1_64 / 16));
  endfunction

  // ---------------------------------------------------------------------------
  // Level of a positive value
  // ---------------------------------------------------------------------------
  // The leading one's position with the four bits below it as a linear
  // fraction, so 16 * (n - 1) + m. Zero and one both have level 0.
  function automatic level_t level_of(input logic [LEVEL_IN_W-1:0] value);
    logic [LEVEL_MSB_W-1:0] msb;
    logic [ LEVEL_FRAC-1:0] fraction;
    msb = '0;
    for (int b = 0; b < LEVEL_IN_W; b++) begin
      if (value[b]) begin
        msb = LEVEL_MSB_W'(b);
      end
    end
    fraction = LEVEL_FRAC'({value, LEVEL_FRAC'(0)} >> msb);
    level_of = {msb, fraction};
  endfunction

  localparam int unsigned TERM_REM_W = 7;  // held carrier modulo 96

endpackage
