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
  // Step k takes the rotations s = 2k and t = 2k + 1 in one clock. Because
  // (u + v) >>> t is (u >>> t) + (v >>> t) plus the carry into bit t of u + v,
  // each result is a carry-save sum of shifted registers, added once for each
  // value of that carry, and the sums of the first rotation only pick one.
  localparam int unsigned COPIES = 8;
  localparam int unsigned COPY_X_S = 0;
  localparam int unsigned COPY_Y_S = 1;
  localparam int unsigned COPY_X_T = 2;
  localparam int unsigned COPY_Y_T = 3;
  localparam int unsigned COPY_X_ST = 4;
  localparam int unsigned COPY_Y_ST = 5;
  localparam int unsigned COPY_BITS = 6;
  localparam int unsigned COPY_TURNS = 7;

  work_t                   work_x;
  work_t                   work_y;
  angle_t                  work_z;
  logic                    zero;
  logic                    running;
  logic   [    ITER_W-1:0] step;
  logic   [ATAN_STEPS-1:0] select  [COPIES];

  // value >>> (step * scale + offset), as an AND-OR of the fixed shifts rather
  // than a barrel shifter
  function automatic work_t step_shift(input work_t value, input int unsigned scale,
                                       input int unsigned offset,
                                       input logic [ATAN_STEPS-1:0] onehot);
    work_t part;
    step_shift = '0;
    for (int s = 0; s < ATAN_STEPS; s++) begin
      part       = value >>> (s * scale + offset);
      step_shift = step_shift | (part & {WORK_W{onehot[s]}});
    end
  endfunction

  // Bit t of the step
  function automatic logic step_bit(input work_t value, input logic [ATAN_STEPS-1:0] onehot);
    step_bit = 1'b0;
    for (int s = 0; s < ATAN_STEPS; s++) begin
      step_bit = step_bit | (value[s*ROTATIONS_PER_CLOCK+1] & onehot[s]);
    end
  endfunction

  // Angle of both rotations of the step for the given directions
  function automatic angle_t step_angle(input logic first_up, input logic second_up,
                                        input logic [ATAN_STEPS-1:0] onehot);
    angle_t first;
    angle_t second;
    step_angle = '0;
    for (int s = 0; s < ATAN_STEPS; s++) begin
      first = ATAN[s*ROTATIONS_PER_CLOCK];
      second = ATAN[s*ROTATIONS_PER_CLOCK+1];
      step_angle = step_angle | (((first_up ? first : -first) + (second_up ? second : -second))
                                 & {ANGLE_W{onehot[s]}});
    end
  endfunction

  // Three-to-two compressor, with a spare bit in the carry LSB
  function automatic logic [2*WORK_W-1:0] compress(input work_t a, input work_t b, input work_t c,
                                                   input logic spare);
    work_t              sum;
    logic  [WORK_W-2:0] majority;
    sum      = a ^ b ^ c;
    majority = (WORK_W - 1)'((a & b) | (a & c) | (b & c));
    return {sum, majority, spare};
  endfunction

  // Sum of a and b plus a carry in, its upper part formed for both carries
  // out of the lower part and picked by it
  localparam int unsigned LOW_SUM_W = WORK_W / 2;
  localparam int unsigned HIGH_SUM_W = WORK_W - LOW_SUM_W;

  function automatic work_t split_sum(input work_t a, input work_t b, input logic carry_in);
    logic [    WORK_W-1:0] a_bits;
    logic [    WORK_W-1:0] b_bits;
    logic [   LOW_SUM_W:0] low;
    logic [HIGH_SUM_W-1:0] high_plain;
    logic [HIGH_SUM_W-1:0] high_carried;
    a_bits = a;
    b_bits = b;
    low          = {1'b0, a_bits[LOW_SUM_W-1:0]} + {1'b0, b_bits[LOW_SUM_W-1:0]}
                 + (LOW_SUM_W + 1)'(carry_in);
    high_plain = a_bits[WORK_W-1:LOW_SUM_W] + b_bits[WORK_W-1:LOW_SUM_W];
    high_carried = a_bits[WORK_W-1:LOW_SUM_W] + b_bits[WORK_W-1:LOW_SUM_W] + HIGH_SUM_W'(1);
    return {low[LOW_SUM_W] ? high_carried : high_plain, low[LOW_SUM_W-1:0]};
  endfunction

  // The sign of y steers about 150 operand bits, so it is kept in register
  // copies of its own beside work_y
  localparam int unsigned SIGNS = 3;
  localparam int unsigned SIGN_X = 0;
  localparam int unsigned SIGN_Y = 1;
  localparam int unsigned SIGN_TURNS = 2;

  logic [SIGNS-1:0] first_up;

  // First rotation, summed in both directions, so the sign of y only picks a
  // sum. The angle takes its pick from a sign copy of its own, which keeps
  // the x and y selects off the angle path.
  work_t x_by_s;
  work_t y_by_s;
  work_t x_step;
  work_t y_step;
  logic x_carry_in;
  logic y_carry_in;
  work_t x_if_up;
  work_t x_if_down;
  work_t y_if_up;
  work_t y_if_down;
  work_t first_x;
  work_t first_y;
  logic second_up;
  logic turn_second_up;
  logic x_carry;
  logic y_carry;

  assign x_by_s         = step_shift(work_x, ROTATIONS_PER_CLOCK, 0, select[COPY_X_S]);
  assign y_by_s         = step_shift(work_y, ROTATIONS_PER_CLOCK, 0, select[COPY_Y_S]);
  assign x_step         = first_up[SIGN_X] ? y_by_s : ~y_by_s;
  assign y_step         = first_up[SIGN_Y] ? ~x_by_s : x_by_s;
  assign x_carry_in     = !first_up[SIGN_X];
  assign y_carry_in     = first_up[SIGN_Y];
  assign x_if_up        = split_sum(work_x, y_by_s, 1'b0);
  assign x_if_down      = split_sum(work_x, ~y_by_s, 1'b1);
  assign y_if_up        = split_sum(work_y, ~x_by_s, 1'b1);
  assign y_if_down      = split_sum(work_y, x_by_s, 1'b0);
  assign first_x        = first_up[SIGN_X] ? x_if_up : x_if_down;
  assign first_y        = first_up[SIGN_Y] ? y_if_up : y_if_down;
  assign second_up      = (first_y >= 0);
  assign turn_second_up = first_up[SIGN_TURNS] ? (y_if_up >= 0) : (y_if_down >= 0);
  assign x_carry        = step_bit(first_x ^ work_x ^ x_step, select[COPY_BITS]);
  assign y_carry        = step_bit(first_y ^ work_y ^ y_step, select[COPY_BITS]);

  // Shifted parts of the first sums
  work_t x_by_t;
  work_t y_by_t;
  work_t x_by_st;
  work_t y_by_st;
  work_t x_step_high;
  work_t y_step_high;

  assign x_by_t      = step_shift(work_x, ROTATIONS_PER_CLOCK, 1, select[COPY_X_T]);
  assign y_by_t      = step_shift(work_y, ROTATIONS_PER_CLOCK, 1, select[COPY_Y_T]);
  assign x_by_st     = step_shift(work_x, 2 * ROTATIONS_PER_CLOCK, 1, select[COPY_X_ST]);
  assign y_by_st     = step_shift(work_y, 2 * ROTATIONS_PER_CLOCK, 1, select[COPY_Y_ST]);
  assign x_step_high = first_up[SIGN_X] ? y_by_st : ~y_by_st;
  assign y_step_high = first_up[SIGN_Y] ? ~x_by_st : x_by_st;

  // Second rotation, both directions and both carries
  logic  [2*WORK_W-1:0] x_up_first;
  logic  [2*WORK_W-1:0] x_up_second;
  logic  [2*WORK_W-1:0] x_down_first;
  logic  [2*WORK_W-1:0] x_down_second;
  logic  [2*WORK_W-1:0] y_up_first;
  logic  [2*WORK_W-1:0] y_up_second;
  logic  [2*WORK_W-1:0] y_down_first;
  logic  [2*WORK_W-1:0] y_down_second;
  work_t                x_up          [2];
  work_t                x_down        [2];
  work_t                y_up          [2];
  work_t                y_down        [2];

  // x1 + (y1 >>> t) and x1 - (y1 >>> t), y1 - (x1 >>> t) and y1 + (x1 >>> t)
  assign x_up_first = compress(work_x, x_step, y_by_t, x_carry_in);
  assign x_up_second = compress(
      x_up_first[2*WORK_W-1-:WORK_W], x_up_first[WORK_W-1:0], y_step_high, 1'b0
  );
  assign x_down_first = compress(work_x, x_step, ~y_by_t, x_carry_in);
  assign x_down_second = compress(
      x_down_first[2*WORK_W-1-:WORK_W], x_down_first[WORK_W-1:0], ~y_step_high, 1'b1
  );
  assign y_up_first = compress(work_y, y_step, ~x_by_t, y_carry_in);
  assign y_up_second = compress(
      y_up_first[2*WORK_W-1-:WORK_W], y_up_first[WORK_W-1:0], ~x_step_high, 1'b1
  );
  assign y_down_first = compress(work_y, y_step, x_by_t, y_carry_in);
  assign y_down_second = compress(
      y_down_first[2*WORK_W-1-:WORK_W], y_down_first[WORK_W-1:0], x_step_high, 1'b0
  );

  always_comb begin
    for (int carry = 0; carry < 2; carry++) begin
      x_up[carry] = x_up_second[2*WORK_W-1-:WORK_W] + x_up_second[WORK_W-1:0] + work_t'(carry);
      x_down[carry] = x_down_second[2*WORK_W-1-:WORK_W] + x_down_second[WORK_W-1:0]
                    + work_t'(carry);
      y_up[carry] = y_up_second[2*WORK_W-1-:WORK_W] + y_up_second[WORK_W-1:0] + work_t'(carry);
      y_down[carry] = y_down_second[2*WORK_W-1-:WORK_W] + y_down_second[WORK_W-1:0]
                    + work_t'(carry);
    end
  end

  // Pick by the sign of y1 and the carries into bit t. A carry adds one to the
  // shifted first sum, so a subtracted one takes the sum without the extra one.
  work_t  next_x;
  work_t  next_y;
  angle_t turn_up;
  angle_t turn_down;
  angle_t next_z;

  assign next_x = second_up ? x_up[y_carry] : x_down[!y_carry];
  assign next_y = second_up ? y_up[!x_carry] : y_down[x_carry];

  assign turn_up   = step_angle(first_up[SIGN_TURNS], 1'b1, select[COPY_TURNS]);
  assign turn_down = step_angle(first_up[SIGN_TURNS], 1'b0, select[COPY_TURNS]);
  assign next_z    = turn_second_up ? work_z + turn_up : work_z + turn_down;

  work_t load_y;

  assign load_y = work_t'(fold_y) <<< shift;

  always_ff @(posedge clk) begin
    if (fold_valid) begin
      work_x <= work_t'(fold_x) <<< shift;
      work_y <= load_y;
      work_z <= fold_half ? HALF_TURN + ROUND_HALF : ROUND_HALF;
      zero   <= (magnitude == '0);
    end else if (running) begin
      work_x <= next_x;
      work_y <= next_y;
      work_z <= next_z;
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

  for (genvar copy = 0; copy < SIGNS; copy++) begin : g_sign
    logic up;

    (* keep *)
    always_ff @(posedge clk) begin
      if (fold_valid) begin
        up <= (load_y >= 0);
      end else if (running) begin
        up <= (next_y >= 0);
      end
    end

    assign first_up[copy] = up;
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_select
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
  assign rounded = PHASE_W'(next_z >> ROUND_SHIFT);

  // A zero sum has no direction and reads as no phase error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle <= '0;
    end else if (running && (step == ITER_W'(ATAN_STEPS - 1))) begin
      angle <= zero ? '0 : phase_t'(rounded);
    end
  end

endmodule
