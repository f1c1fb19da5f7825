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

  // Three-to-two compressor, with a spare bit in the carry LSB
  function automatic logic [2*PILOT_WORK_W-1:0] compress(input work_t a, input work_t b,
                                                         input work_t c, input logic spare);
    work_t                    sum;
    logic  [PILOT_WORK_W-2:0] majority;
    sum      = a ^ b ^ c;
    majority = (PILOT_WORK_W - 1)'((a & b) | (a & c) | (b & c));
    return {sum, majority, spare};
  endfunction

  // Stage k takes the rotations 2k and 2k + 1 as the arctangent of the pilot
  // sums does, the second one summed in carry-save form from shifted registers
  // once for each value of the carry into bit 2k + 1 of the first sums.
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned FIRST = 2 * s;
    localparam int unsigned SECOND = 2 * s + 1;

    logic                        first_up;
    work_t                       x_by_first;
    work_t                       y_by_first;
    work_t                       x_step;
    work_t                       y_step;
    logic                        x_carry_in;
    logic                        y_carry_in;
    work_t                       first_x;
    work_t                       first_y;
    logic                        second_up;
    logic                        x_carry;
    logic                        y_carry;
    work_t                       x_by_second;
    work_t                       y_by_second;
    work_t                       x_by_both;
    work_t                       y_by_both;
    work_t                       x_step_high;
    work_t                       y_step_high;
    logic   [2*PILOT_WORK_W-1:0] x_up_first;
    logic   [2*PILOT_WORK_W-1:0] x_up_second;
    logic   [2*PILOT_WORK_W-1:0] x_down_first;
    logic   [2*PILOT_WORK_W-1:0] x_down_second;
    logic   [2*PILOT_WORK_W-1:0] y_up_first;
    logic   [2*PILOT_WORK_W-1:0] y_up_second;
    logic   [2*PILOT_WORK_W-1:0] y_down_first;
    logic   [2*PILOT_WORK_W-1:0] y_down_second;
    work_t                       x_up          [2];
    work_t                       x_down        [2];
    work_t                       y_up          [2];
    work_t                       y_down        [2];
    work_t                       end_x;
    work_t                       end_y;
    angle_t                      end_z;

    // First rotation
    assign first_up = (stage_y[s] >= 0);
    assign x_by_first = stage_x[s] >>> FIRST;
    assign y_by_first = stage_y[s] >>> FIRST;
    assign x_step = first_up ? y_by_first : ~y_by_first;
    assign y_step = first_up ? ~x_by_first : x_by_first;
    assign x_carry_in = !first_up;
    assign y_carry_in = first_up;
    assign first_x = stage_x[s] + x_step + work_t'(x_carry_in);
    assign first_y = stage_y[s] + y_step + work_t'(y_carry_in);
    assign second_up = (first_y >= 0);
    assign x_carry = first_x[SECOND] ^ stage_x[s][SECOND] ^ x_step[SECOND];
    assign y_carry = first_y[SECOND] ^ stage_y[s][SECOND] ^ y_step[SECOND];

    // Shifted parts of the first sums
    assign x_by_second = stage_x[s] >>> SECOND;
    assign y_by_second = stage_y[s] >>> SECOND;
    assign x_by_both = stage_x[s] >>> (FIRST + SECOND);
    assign y_by_both = stage_y[s] >>> (FIRST + SECOND);
    assign x_step_high = first_up ? y_by_both : ~y_by_both;
    assign y_step_high = first_up ? ~x_by_both : x_by_both;

    // Second rotation, both directions and both carries
    assign x_up_first = compress(stage_x[s], x_step, y_by_second, x_carry_in);
    assign x_up_second = compress(
        x_up_first[2*PILOT_WORK_W-1-:PILOT_WORK_W], x_up_first[PILOT_WORK_W-1:0], y_step_high, 1'b0
    );
    assign x_down_first = compress(stage_x[s], x_step, ~y_by_second, x_carry_in);
    assign x_down_second = compress(
        x_down_first[2*PILOT_WORK_W-1-:PILOT_WORK_W],
        x_down_first[PILOT_WORK_W-1:0],
        ~y_step_high,
        1'b1
    );
    assign y_up_first = compress(stage_y[s], y_step, ~x_by_second, y_carry_in);
    assign y_up_second = compress(
        y_up_first[2*PILOT_WORK_W-1-:PILOT_WORK_W], y_up_first[PILOT_WORK_W-1:0], ~x_step_high, 1'b1
    );
    assign y_down_first = compress(stage_y[s], y_step, x_by_second, y_carry_in);
    assign y_down_second = compress(
        y_down_first[2*PILOT_WORK_W-1-:PILOT_WORK_W],
        y_down_first[PILOT_WORK_W-1:0],
        x_step_high,
        1'b0
    );

    always_comb begin
      for (int carry = 0; carry < 2; carry++) begin
        x_up[carry] = x_up_second[2*PILOT_WORK_W-1-:PILOT_WORK_W]
                    + x_up_second[PILOT_WORK_W-1:0] + work_t'(carry);
        x_down[carry] = x_down_second[2*PILOT_WORK_W-1-:PILOT_WORK_W]
                      + x_down_second[PILOT_WORK_W-1:0] + work_t'(carry);
        y_up[carry] = y_up_second[2*PILOT_WORK_W-1-:PILOT_WORK_W]
                    + y_up_second[PILOT_WORK_W-1:0] + work_t'(carry);
        y_down[carry] = y_down_second[2*PILOT_WORK_W-1-:PILOT_WORK_W]
                      + y_down_second[PILOT_WORK_W-1:0] + work_t'(carry);
      end
    end

    // A carry adds one to the shifted first sum, so a subtracted one takes the
    // sum without the extra one
    assign end_x = second_up ? x_up[y_carry] : x_down[!y_carry];
    assign end_y = second_up ? y_up[!x_carry] : y_down[x_carry];
    assign end_z = stage_z[s] + (first_up ? ATAN[FIRST] : -ATAN[FIRST])
                 + (second_up ? ATAN[SECOND] : -ATAN[SECOND]);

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
