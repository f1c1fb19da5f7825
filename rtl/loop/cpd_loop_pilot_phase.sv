// =============================================================================
// cpd_loop_pilot_phase.sv : pipelined short CORDIC, phase of one pilot
// =============================================================================

module cpd_loop_pilot_phase
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  value_t       in_i,
    input  value_t       in_q,
    output logic         out_valid,
    output pilot_phase_t phase
);

  localparam int unsigned STAGES = PILOT_ROTATIONS / 2;
  localparam int unsigned MAGNITUDE_W = PILOT_NORM_MSB + 1;
  localparam int unsigned SHIFT_W = $clog2(MAGNITUDE_W);
  localparam int unsigned ROUND_SHIFT = PILOT_ANGLE_W - PILOT_PHASE_W;

  typedef logic signed [PILOT_WORK_W-1:0] work_t;
  typedef logic [PILOT_ANGLE_W-1:0] angle_t;

  localparam angle_t HALF_TURN = angle_t'(1) << (PILOT_ANGLE_W - 1);
  localparam angle_t ROUND_HALF = angle_t'(1) << (ROUND_SHIFT - 1);

  // round(atan(2^-i) / (2 pi) * 2^14)
  localparam angle_t ATAN[PILOT_ROTATIONS] = '{
      14'd2048,
      14'd1209,
      14'd639,
      14'd324,
      14'd163,
      14'd81,
      14'd41,
      14'd20,
      14'd10,
      14'd5
  };

  // ---------------------------------------------------------------------------
  // Fold into the right half-plane
  // ---------------------------------------------------------------------------
  logic   fold_valid;
  value_t fold_x;
  value_t fold_y;
  logic   fold_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fold_x    <= (in_i < 0) ? -in_i : in_i;
      fold_y    <= (in_i < 0) ? -in_q : in_q;
      fold_half <= (in_i < 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [MAGNITUDE_W-1:0] abs_y;
  logic [    SHIFT_W-1:0] shift;

  assign abs_y = MAGNITUDE_W'((fold_y < 0) ? -fold_y : fold_y);
  assign magnitude = MAGNITUDE_W'(fold_x) | abs_y;

  always_comb begin
    shift = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_W; bit_index++) begin
      if (magnitude[bit_index]) begin
        shift = SHIFT_W'(MAGNITUDE_W - 1 - bit_index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations, two per stage
  // ---------------------------------------------------------------------------
  logic   [STAGES:0] stage_valid;
  logic   [STAGES:0] stage_zero;
  work_t             stage_x     [STAGES+1];
  work_t             stage_y     [STAGES+1];
  angle_t            stage_z     [STAGES+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      stage_x[0]    <= work_t'(fold_x) <<< shift;
      stage_y[0]    <= work_t'(fold_y) <<< shift;
      stage_z[0]    <= fold_half ? HALF_TURN : '0;
      stage_zero[0] <= (magnitude == '0);
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    work_t  mid_x;
    work_t  mid_y;
    angle_t mid_z;
    work_t  end_x;
    work_t  end_y;
    angle_t end_z;

    always_comb begin
      if (stage_y[s] >= 0) begin
        mid_x = stage_x[s] + (stage_y[s] >>> (2 * s));
        mid_y = stage_y[s] - (stage_x[s] >>> (2 * s));
        mid_z = stage_z[s] + ATAN[2*s];
      end else begin
        mid_x = stage_x[s] - (stage_y[s] >>> (2 * s));
        mid_y = stage_y[s] + (stage_x[s] >>> (2 * s));
        mid_z = stage_z[s] - ATAN[2*s];
      end
      if (mid_y >= 0) begin
        end_x = mid_x + (mid_y >>> (2 * s + 1));
        end_y = mid_y - (mid_x >>> (2 * s + 1));
        end_z = mid_z + ATAN[2*s+1];
      end else begin
        end_x = mid_x - (mid_y >>> (2 * s + 1));
        end_y = mid_y + (mid_x >>> (2 * s + 1));
        end_z = mid_z - ATAN[2*s+1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[s+1] <= 1'b0;
      end else begin
        stage_valid[s+1] <= stage_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[s]) begin
        stage_x[s+1]    <= end_x;
        stage_y[s+1]    <= end_y;
        stage_z[s+1]    <= end_z;
        stage_zero[s+1] <= stage_zero[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  // The fraction bits below the output are only needed for the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  angle_t rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded   = stage_z[STAGES] + ROUND_HALF;
  assign out_valid = stage_valid[STAGES];
  assign phase     = stage_zero[STAGES] ? '0 : rounded[PILOT_ANGLE_W-1:ROUND_SHIFT];

endmodule
