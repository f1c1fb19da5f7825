// =============================================================================
// cpd_est_cordic.sv : iterative vectoring CORDIC, angle of a complex sum
// =============================================================================

module cpd_est_cordic
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic signed [PAIR_W-1:0] x,
    input  logic signed [PAIR_W-1:0] y,
    output logic                     done,
    output phase_t                   angle
);

  localparam int unsigned STEPS = 15;
  localparam int unsigned STEP_COUNT_W = 4;
  localparam int unsigned WORK_W = PAIR_W + 2;

  // round(atan(2^-i) * 2^16 / (2 pi))
  localparam logic [PHASE_W-1:0] ATAN[STEPS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1
  };

  typedef logic signed [WORK_W-1:0] work_t;

  work_t                     work_x;
  work_t                     work_y;
  phase_t                    work_z;
  logic   [STEP_COUNT_W-1:0] step;
  logic                      running;
  logic                      zero;

  always_ff @(posedge clk) begin
    if (start) begin
      work_x <= (x < 0) ? -work_t'(x) : work_t'(x);
      work_y <= (x < 0) ? -work_t'(y) : work_t'(y);
      work_z <= (x < 0) ? 16'h8000 : '0;
      zero   <= (x == '0) && (y == '0);
    end else if (running) begin
      if (work_y >= 0) begin
        work_x <= work_x + (work_y >>> step);
        work_y <= work_y - (work_x >>> step);
        work_z <= work_z + ATAN[step];
      end else begin
        work_x <= work_x - (work_y >>> step);
        work_y <= work_y + (work_x >>> step);
        work_z <= work_z - ATAN[step];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      done    <= 1'b0;
    end else begin
      done <= running && (step == STEP_COUNT_W'(STEPS - 1));
      if (start) begin
        running <= 1'b1;
        step    <= '0;
      end else if (running) begin
        if (step == STEP_COUNT_W'(STEPS - 1)) begin
          running <= 1'b0;
        end
        step <= step + 1'b1;
      end
    end
  end

  // A zero sum has no direction and must give no slope
  assign angle = zero ? '0 : work_z;

endmodule
