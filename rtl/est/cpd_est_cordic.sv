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
  localparam int unsigned SHIFTERS = 3;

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

  // value >>> step as an AND-OR of the fixed shifts, with the step one-hot.
  // Each shift is taken into a signed variable first, because the unsigned
  // mask would make it a logical shift.
  function automatic work_t step_shift(input work_t value, input logic [STEPS-1:0] onehot);
    work_t part;
    step_shift = '0;
    for (int s = 0; s < STEPS; s++) begin
      part       = value >>> s;
      step_shift = step_shift | (part & {WORK_W{onehot[s]}});
    end
  endfunction

  function automatic phase_t step_angle(input logic [STEPS-1:0] onehot);
    step_angle = '0;
    for (int s = 0; s < STEPS; s++) begin
      step_angle = step_angle | (ATAN[s] & {PHASE_W{onehot[s]}});
    end
  endfunction

  work_t                     work_x;
  work_t                     work_y;
  phase_t                    work_z;
  logic   [STEP_COUNT_W-1:0] step;
  logic                      running;
  logic                      zero;
  logic   [       STEPS-1:0] select    [SHIFTERS];
  work_t                     shifted_x;
  work_t                     shifted_y;
  phase_t                    turn;
  logic                      clockwise;

  // Step number one-hot, one copy for each shifter and one for the angle
  for (genvar copy = 0; copy < SHIFTERS; copy++) begin : g_select
    logic [STEPS-1:0] onehot;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        onehot <= STEPS'(1);
      end else if (running) begin
        onehot <= onehot << 1;
      end
    end

    assign select[copy] = onehot;
  end

  // Both directions are formed and the sign of y picks one, so the sign does
  // not steer the adders
  assign shifted_x = step_shift(work_x, select[0]);
  assign shifted_y = step_shift(work_y, select[1]);
  assign turn = step_angle(select[2]);
  assign clockwise = !work_y[WORK_W-1];

  always_ff @(posedge clk) begin
    if (start) begin
      work_x <= (x < 0) ? -work_t'(x) : work_t'(x);
      work_y <= (x < 0) ? -work_t'(y) : work_t'(y);
      work_z <= (x < 0) ? 16'h8000 : '0;
      zero   <= (x == '0) && (y == '0);
    end else if (running) begin
      work_x <= clockwise ? work_x + shifted_y : work_x - shifted_y;
      work_y <= clockwise ? work_y - shifted_x : work_y + shifted_x;
      work_z <= clockwise ? work_z + turn : work_z - turn;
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
