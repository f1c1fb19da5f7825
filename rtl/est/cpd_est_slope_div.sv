// =============================================================================
// cpd_est_slope_div.sv : serial divide of a phase step by a distance
// =============================================================================

module cpd_est_slope_div
  import cpd_pkg::*;
  import cpd_est_pkg::*;
#(
    parameter int unsigned SLOPE_W = 45
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  phase_t                    angle,
    input  pos_t                      distance,
    output logic                      done,
    output logic signed [SLOPE_W-1:0] slope
);

  // A segment with fewer than two grid pilots spans less than two grid intervals
  localparam int unsigned SHORT_DIST_W = 8;
  localparam int unsigned NUMER_W = PHASE_W + RECIP_FRAC;
  localparam int unsigned COUNT_W = $clog2(NUMER_W);
  localparam int unsigned REM_W = SHORT_DIST_W + 1;

  logic [     NUMER_W-1:0] numer;
  logic [     NUMER_W-1:0] quotient;
  logic [SHORT_DIST_W-1:0] remainder;
  logic [       REM_W-1:0] trial;
  logic [SHORT_DIST_W-1:0] divisor;
  logic [     PHASE_W-1:0] magnitude;
  logic [      COUNT_W-1:0] step;
  logic                    negative;
  logic                    running;
  logic                    zero;

  assign trial = {remainder, numer[NUMER_W-1]};
  assign magnitude = (angle < 0) ? PHASE_W'(-angle) : PHASE_W'(angle);

  // ---------------------------------------------------------------------------
  // Restoring division of abs(angle) * 2^22, one quotient bit a clock
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (start) begin
      numer     <= {magnitude, RECIP_FRAC'(0)};
      quotient  <= '0;
      remainder <= '0;
      divisor   <= SHORT_DIST_W'(distance);
      negative  <= angle < 0;
      zero      <= distance <= 0;
    end else if (running) begin
      numer <= numer << 1;
      if (trial >= REM_W'(divisor)) begin
        remainder <= SHORT_DIST_W'(trial - REM_W'(divisor));
        quotient  <= {quotient[NUMER_W-2:0], 1'b1};
      end else begin
        remainder <= SHORT_DIST_W'(trial);
        quotient  <= {quotient[NUMER_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      done    <= 1'b0;
    end else begin
      done <= running && (step == COUNT_W'(NUMER_W - 1));
      if (start) begin
        running <= 1'b1;
        step    <= '0;
      end else if (running) begin
        if (step == COUNT_W'(NUMER_W - 1)) begin
          running <= 1'b0;
        end
        step <= step + 1'b1;
      end
    end
  end

  // A single pilot or none gives no slope
  always_comb begin
    if (zero) begin
      slope = '0;
    end else if (negative) begin
      slope = -SLOPE_W'(quotient);
    end else begin
      slope = SLOPE_W'(quotient);
    end
  end

endmodule
