// =============================================================================
// cpd_loop_atan.sv : normalized vectoring CORDIC, phase of the pilot sum
// =============================================================================

module cpd_loop_atan
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   start,
    input  sum_t   x,
    input  sum_t   y,
    output logic   done,
    output phase_t angle
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MAGNITUDE_W = SUM_W - 1;
  localparam int unsigned SHIFT_W = $clog2(SUM_W);
  localparam int unsigned ITER_W = $clog2(ATAN_STEPS);
  localparam int unsigned SHIFTERS = 2 * ROTATIONS_PER_CLOCK;
  localparam int unsigned ROUND_SHIFT = ANGLE_W - PHASE_W;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic [ANGLE_W-1:0] angle_t;

  localparam angle_t HALF_TURN = angle_t'(1) << (ANGLE_W - 1);
  localparam angle_t ROUND_HALF = angle_t'(1) << (ROUND_SHIFT - 1);

  // round(atan(2^-i) / (2 pi) * 2^22)
  localparam angle_t ATAN[ROTATIONS] = '{
      22'd524288,
      22'd309505,
      22'd163534,
      22'd83012,
      22'd41667,
      22'd20854,
      22'd10430,
      22'd5215,
      22'd2608,
      22'd1304,
      22'd652,
      22'd326,
      22'd163,
      22'd81,
      22'd41,
      22'd20,
      22'd10,
      22'd5
  };

  // ---------------------------------------------------------------------------
  // Fold into the right half-plane
  // ---------------------------------------------------------------------------
  logic fold_valid;
  sum_t fold_x;
  sum_t fold_y;
  logic fold_half;

  (* keep *) always_ff @(posedge clk) begin  // apart from other instances' copies
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fold_x    <= (x < 0) ? -x : x;
      fold_y    <= (x < 0) ? -y : y;
      fold_half <= (x < 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [    SHIFT_W-1:0] shift;
  logic [MAGNITUDE_W-1:0] abs_y;

  assign abs_y = MAGNITUDE_W'((fold_y < 0) ? -fold_y : fold_y);
  assign magnitude = MAGNITUDE_W'(fold_x) | abs_y;

  // The highest set bit wins, so the loop runs from the bottom
  always_comb begin
    shift = '0;
    for (int bit_index = 0; bit_index < MAGNITUDE_W; bit_index++) begin
      if (magnitude[bit_index]) begin
        shift = SHIFT_W'(MAGNITUDE_W - 1 - bit_index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  work_t                work_x;
  work_t                work_y;
  angle_t               work_z;
  logic                 zero;
  logic                 running;
  logic   [ ITER_W-1:0] step;
  work_t                next_x  [ROTATIONS_PER_CLOCK+1];
  work_t                next_y  [ROTATIONS_PER_CLOCK+1];
  angle_t               next_z  [ROTATIONS_PER_CLOCK+1];
  work_t                shifted_x;
  work_t                shifted_y;
  angle_t               turn;
  logic                 clockwise;

  // Step number one-hot, one copy per shifter
  logic   [ATAN_STEPS-1:0] select[SHIFTERS];

  // value >>> (step * ROTATIONS_PER_CLOCK + rotation), as an AND-OR of the
  // fixed shifts rather than a barrel shifter
  function automatic work_t step_shift(input work_t value, input int unsigned rotation,
                                       input logic [ATAN_STEPS-1:0] onehot);
    work_t part;
    step_shift = '0;
    for (int s = 0; s < ATAN_STEPS; s++) begin
      part       = value >>> (s * ROTATIONS_PER_CLOCK + rotation);
      step_shift = step_shift | (part & {WORK_W{onehot[s]}});
    end
  endfunction

  function automatic angle_t step_angle(input int unsigned rotation,
                                        input logic [ATAN_STEPS-1:0] onehot);
    step_angle = '0;
    for (int s = 0; s < ATAN_STEPS; s++) begin
      step_angle = step_angle | (ATAN[s*ROTATIONS_PER_CLOCK+rotation] & {ANGLE_W{onehot[s]}});
    end
  endfunction

  // Both directions of every micro-rotation are formed, and the sign of y
  // picks one through an AND-OR, so that the sign of the first rotation does
  // not steer the adders of the second.
  function automatic work_t pick_work(input logic use_one, input work_t one,
                                      input work_t other);
    return (one & {WORK_W{use_one}}) | (other & {WORK_W{!use_one}});
  endfunction

  function automatic angle_t pick_angle(input logic use_one, input angle_t one,
                                        input angle_t other);
    return (one & {ANGLE_W{use_one}}) | (other & {ANGLE_W{!use_one}});
  endfunction

  always_comb begin
    next_x[0] = work_x;
    next_y[0] = work_y;
    next_z[0] = work_z;
    for (int rotation = 0; rotation < ROTATIONS_PER_CLOCK; rotation++) begin
      shifted_y = step_shift(next_y[rotation], rotation, select[2*rotation]);
      shifted_x = step_shift(next_x[rotation], rotation, select[2*rotation+1]);
      turn      = step_angle(rotation, select[2*rotation]);
      clockwise = next_y[rotation] >= 0;
      next_x[rotation+1] = pick_work(clockwise, next_x[rotation] + shifted_y,
                                     next_x[rotation] - shifted_y);
      next_y[rotation+1] = pick_work(clockwise, next_y[rotation] - shifted_x,
                                     next_y[rotation] + shifted_x);
      next_z[rotation+1] = pick_angle(clockwise, next_z[rotation] + turn,
                                      next_z[rotation] - turn);
    end
  end

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      work_x <= work_t'(fold_x) <<< shift;
      work_y <= work_t'(fold_y) <<< shift;
      work_z <= fold_half ? HALF_TURN + ROUND_HALF : ROUND_HALF;
      zero   <= (magnitude == '0);
    end else if (running) begin
      work_x <= next_x[ROTATIONS_PER_CLOCK];
      work_y <= next_y[ROTATIONS_PER_CLOCK];
      work_z <= next_z[ROTATIONS_PER_CLOCK];
    end
  end

  (* keep *) always_ff @(posedge clk) begin  // apart from other instances' copies
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      done    <= 1'b0;
    end else begin
      done <= running && (step == ITER_W'(ATAN_STEPS - 1));
      if (fold_valid) begin
        running <= 1'b1;
        step    <= '0;
      end else if (running) begin
        if (step == ITER_W'(ATAN_STEPS - 1)) begin
          running <= 1'b0;
        end
        step <= step + 1'b1;
      end
    end
  end

  for (genvar copy = 0; copy < SHIFTERS; copy++) begin : g_select
    logic [ATAN_STEPS-1:0] onehot;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n || fold_valid) begin
        onehot <= ATAN_STEPS'(1);
      end else if (running) begin
        onehot <= onehot << 1;
      end
    end

    assign select[copy] = onehot;
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  logic [PHASE_W-1:0] rounded;

  // The half LSB of the output is added when z is loaded, so the rounding
  // adder stays out of the paths that take the angle. The angle is registered
  // with the last micro-rotation, so the products that take it start at a flop.
  assign rounded = PHASE_W'(next_z[ROTATIONS_PER_CLOCK] >> ROUND_SHIFT);

  // A zero sum has no direction and reads as no phase error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle <= '0;
    end else if (running && (step == ITER_W'(ATAN_STEPS - 1))) begin
      angle <= zero ? '0 : phase_t'(rounded);
    end
  end

endmodule
