// =============================================================================
// cpd_est_residual.sv : pilot residual energy in cell noise units
// =============================================================================

module cpd_est_residual
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [FCLASS_SEL_W-1:0] fclass,
    input  logic                           two_d,
    input  logic        [ GRID_STEP_W-1:0] step,
    input  logic        [             1:0] comb,
    input  logic                           valid,
    input  residual_e                      kind,
    input  logic                           standout,
    input  logic                           touched,
    input  span_t                          span,
    input  logic                           head_live,
    input  span_t                          head_stop,
    input  logic                           tail_live,
    input  span_t                          tail_start,
    input  diff_t                          ref_i,
    input  diff_t                          ref_q,
    input  est_sample_t                    estimate_i,
    input  est_sample_t                    estimate_q,
    input  logic                           reference_valid,
    input  logic        [     NOISE_W-1:0] reference,
    output logic                           out_valid,
    output logic                           out_skip,
    output logic                           out_cp,
    output logic                           out_replaced,
    output logic                           out_measured,
    output logic        [     NOISE_W-1:0] out_value
);

  localparam int unsigned SCALED_W = ENERGY_W + NOISE_SCALE_W;
  localparam int unsigned LAST_SPAN = SPAN_CELLS - 1;

  // ---------------------------------------------------------------------------
  // Windows past a span end
  // ---------------------------------------------------------------------------
  // A grid pilot whose leave-one-out window reaches past the span inside its
  // own segment is counted but not applied, so the pending count in the back
  // end still balances.
  span_t low_limit;
  span_t high_limit;
  logic  past_end;

  always_comb begin
    unique case (step)
      GRID_STEP_W'(DX_1_64): begin
        low_limit  = span_t'(7 * DX_1_64);
        high_limit = span_t'(LAST_SPAN - 8 * DX_1_64);
      end
      GRID_STEP_W'(DX_1_128): begin
        low_limit  = span_t'(7 * DX_1_128);
        high_limit = span_t'(LAST_SPAN - 8 * DX_1_128);
      end
      GRID_STEP_W'(DX_1_64 * DY): begin
        low_limit  = span_t'(7 * DX_1_64 * DY);
        high_limit = span_t'(LAST_SPAN - 8 * DX_1_64 * DY);
      end
      default: begin
        low_limit  = span_t'(7 * DX_1_128 * DY);
        high_limit = span_t'(LAST_SPAN - 8 * DX_1_128 * DY);
      end
    endcase
  end

  assign past_end = (kind == RES_NEAR || kind == RES_FULL) &&
                    ((head_live && span < low_limit && span <= head_stop) ||
                     (tail_live && span > high_limit && span >= tail_start));

  // A residual that a pilot standing out spreads into is counted but not
  // applied as well.
  logic left_out;

  assign left_out = past_end || touched;

  // ---------------------------------------------------------------------------
  // Difference
  // ---------------------------------------------------------------------------
  // A grid pilot arrives with its leave-one-out difference already taken. A
  // continual pilot is compared with its own estimate here.
  logic            r1_valid;
  logic            r1_skip;
  logic            r1_standout;
  residual_e       r1_kind;
  logic      [1:0] r1_comb;
  diff_t           r1_i;
  diff_t           r1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= valid && kind != RES_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      r1_kind <= kind;
      r1_skip <= left_out;
      r1_standout <= standout;
      r1_comb <= comb;
      if (kind == RES_CP) begin
        r1_i <= ref_i - diff_t'(estimate_i);
        r1_q <= ref_q - diff_t'(estimate_q);
      end else begin
        r1_i <= ref_i;
        r1_q <= ref_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Energy and scale
  // ---------------------------------------------------------------------------
  logic                          r2_valid;
  logic                          r2_skip;
  logic                          r2_standout;
  residual_e                     r2_kind;
  logic      [     ENERGY_W-1:0] r2_energy;
  logic      [NOISE_SCALE_W-1:0] r2_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      r2_kind     <= r1_kind;
      r2_skip     <= r1_skip;
      r2_standout <= r1_standout;
      r2_energy   <= ENERGY_W'(r1_i * r1_i) + ENERGY_W'(r1_q * r1_q);
      unique case (r1_kind)
        RES_NEAR: r2_scale <= two_d ? LOO_NEAR_SCALE_2D[fclass][r1_comb] : LOO_NEAR_SCALE[fclass];
        RES_FULL: r2_scale <= two_d ? LOO_FULL_SCALE_2D[fclass][r1_comb] : LOO_FULL_SCALE[fclass];
        default:  r2_scale <= NOISE_SCALE_W'(CP_NOISE_SCALE);
      endcase
    end
  end

  logic                     r3_valid;
  logic                     r3_skip;
  logic                     r3_standout;
  residual_e                r3_kind;
  logic      [SCALED_W-1:0] r3_scaled;
  logic      [SCALED_W-1:0] r3_rounded;
  logic      [ NOISE_W-1:0] r3_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) begin
      r3_kind     <= r2_kind;
      r3_skip     <= r2_skip;
      r3_standout <= r2_standout;
      r3_scaled   <= SCALED_W'(r2_energy) * SCALED_W'(r2_scale);
    end
  end

  assign r3_rounded = (r3_scaled + SCALED_W'(1 << (NOISE_SCALE_FRAC - 1))) >> NOISE_SCALE_FRAC;
  assign r3_value   = (r3_rounded > SCALED_W'({NOISE_W{1'b1}})) ? '1 : NOISE_W'(r3_rounded);

  // ---------------------------------------------------------------------------
  // Smaller of the two leave-one-out residuals
  // ---------------------------------------------------------------------------
  // The near pass of a grid pilot always arrives just ahead of its full pass.
  logic [NOISE_W-1:0] near_value;

  always_ff @(posedge clk) begin
    if (r3_valid && r3_kind == RES_NEAR) begin
      near_value <= r3_value;
    end
  end

  logic               r4_valid;
  logic               r4_skip;
  logic               r4_grid;
  logic               r4_standout;
  logic [NOISE_W-1:0] r4_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r4_valid <= 1'b0;
    end else begin
      r4_valid <= r3_valid && r3_kind != RES_NEAR;
    end
  end

  always_ff @(posedge clk) begin
    if (r3_valid && r3_kind != RES_NEAR) begin
      r4_skip     <= r3_skip;
      r4_grid     <= r3_kind == RES_FULL;
      r4_standout <= r3_standout;
      r4_value    <= (r3_kind == RES_FULL && near_value < r3_value) ? near_value : r3_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Limit by the CP reference on the Dx*Dy grid
  // ---------------------------------------------------------------------------
  localparam int unsigned LIMIT_W = NOISE_W + 3;

  logic               limit;
  logic [LIMIT_W-1:0] reference_wide;
  logic [LIMIT_W-1:0] ramp_end;
  logic [NOISE_W-1:0] replacement;

  // Above 4R the replacement falls as 8R - e and stays at R from 7R on
  assign reference_wide = LIMIT_W'(reference);
  assign ramp_end = (reference_wide << 3) - reference_wide;
  assign replacement = (LIMIT_W'(r4_value) >= ramp_end) ? reference :
                       NOISE_W'((reference_wide << 3) - LIMIT_W'(r4_value));

  // A pilot that stands out below the outlier rule keeps its own residual,
  // because that residual measures what the filter spreads into its group.
  assign limit = r4_grid && !two_d && !r4_standout && reference_valid &&
                 LIMIT_W'(r4_value) > (LIMIT_W'(reference) << 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= r4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r4_valid) begin
      out_skip     <= r4_skip;
      out_cp       <= !r4_grid;
      out_replaced <= limit;
      out_measured <= !r4_grid || r4_standout;
      out_value    <= limit ? replacement : r4_value;
    end
  end

endmodule
