// =============================================================================
// cpd_fe_dc_ratio.sv : DC report steps and their apply point
// =============================================================================

module cpd_fe_dc_ratio
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
  import cpd_fe_sine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bw6,
    input logic two_d,

    // Held pilot reports of the estimator
    input logic                            report_valid,
    input seq_t                            report_seq,
    input est_sample_t                     report_raw_i,
    input est_sample_t                     report_raw_q,
    input est_sample_t                     report_fill_i,
    input est_sample_t                     report_fill_q,
    input logic                            report_continual,
    input logic signed [DC_DISTANCE_W-1:0] report_distance,
    input logic        [    DC_TURN_W-1:0] report_turn,

    // Framed boundaries and the base of their output
    input  logic         boundary,
    input  logic         boundary_framed,
    input  seq_t         boundary_seq,
    input  elem_index_t  boundary_index,
    output elem_index_t  lookup_index,
    input  input_index_t lookup_base,

    // Accepted input samples
    input logic         sample_valid,
    input input_index_t sample_index,

    // Step K0 + d K1 at the apply sample, and the d of a step taken
    output logic                          apply,
    output logic signed [DC_OFFSET_W-1:0] apply_offset_i,
    output logic signed [DC_OFFSET_W-1:0] apply_offset_q,
    output logic signed [     DC_Q_W-1:0] apply_i,
    output logic signed [     DC_Q_W-1:0] apply_q,
    input  logic                          step_taken,
    input  logic signed [  DC_DIFF_W-1:0] step_distance_i,
    input  logic signed [  DC_DIFF_W-1:0] step_distance_q,

    // Bound checker only
    output logic busy,
    output logic update_pending,
    output logic drop_busy,
    output logic drop_full,
    output logic drop_late
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned OP_W = 24;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned DIV_W = 40;
  localparam int unsigned SHARE_W = 16;
  localparam int unsigned SHARE_FRAC = 14;
  localparam int unsigned SLOPE_W = DC_Q_W + 2;
  localparam int unsigned TOTAL_W = 30;
  localparam int unsigned KEPT_W = 18;
  localparam int unsigned UNIT_FRAC = 16;
  localparam int unsigned UPDATE_SHIFT = 8;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned QUOTIENT_BITS = DC_Q_W;
  localparam int unsigned LOW_BITS = QUOTIENT_BITS - DC_Q_FRAC;
  localparam int unsigned OFFSET_INDEX_W = 7;
  localparam int unsigned TURN_INDEX_W = 7;
  localparam int unsigned TURN_ROUND = DC_TURN_W - TURN_INDEX_W;
  localparam int unsigned TRIG_INDEX_W = 8;
  localparam int unsigned ANGLE_W = TRIG_INDEX_W + 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [ACC_W-1:0] POWER_MIN = ACC_W'(1) << DC_POWER_MIN_LOG2;
  localparam logic [QUOTIENT_BITS-1:0] QUOTIENT_MAX = {1'b0, {(QUOTIENT_BITS - 1) {1'b1}}};

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DC_Q_W-1:0] ratio_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [DC_OFFSET_W-1:0] offset_t;
  typedef logic [TOTAL_W-1:0] total_t;

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_LOOKUP   = 3'd1,
    ST_LOAD     = 3'd2,
    ST_MULTIPLY = 3'd3,
    ST_STORE    = 3'd4,
    ST_DIVIDE   = 3'd5
  } state_e;

  // Steps of an entry, in this order
  typedef enum logic [4:0] {
    STEP_UPDATE_I = 5'd0,
    STEP_UPDATE_Q = 5'd1,
    STEP_TURN     = 5'd2,
    STEP_ROTATE_I = 5'd3,
    STEP_ROTATE_Q = 5'd4,
    STEP_PILOT    = 5'd5,
    STEP_SHARE_I  = 5'd6,
    STEP_SHARE_Q  = 5'd7,
    STEP_RATIO_I  = 5'd8,
    STEP_RATIO_Q  = 5'd9,
    STEP_ENERGY   = 5'd10,
    STEP_KEPT     = 5'd11,
    STEP_BACK_I   = 5'd12,
    STEP_BACK_Q   = 5'd13,
    STEP_GAIN_I   = 5'd14,
    STEP_GAIN_Q   = 5'd15,
    STEP_HELD_I   = 5'd16,
    STEP_HELD_Q   = 5'd17,
    STEP_OFFSET_I = 5'd18,
    STEP_OFFSET_Q = 5'd19
  } step_e;

  typedef struct packed {
    offset_t offset_i;
    offset_t offset_q;
    ratio_t  gain_i;
    ratio_t  gain_q;
    offset_t held_i;
    offset_t held_q;
    ratio_t  back_i;
    ratio_t  back_q;
    total_t  total;
  } step_t;

  typedef struct packed {
    seq_t  target;
    step_t data;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Report terms
  // ---------------------------------------------------------------------------
  state_e                      state;
  step_e                       step;
  logic                        half;

  op_t                         residual_i;
  op_t                         residual_q;
  op_t                         fill_i;
  op_t                         fill_q;
  logic                        run_framed;
  logic                        taken;

  logic   [OFFSET_INDEX_W-1:0] offset_index;
  logic                        offset_below;
  logic   [  TURN_INDEX_W-1:0] turn_index;
  logic                        turn_continual;

  logic   [ DC_DISTANCE_W-1:0] distance_abs;
  logic   [     DC_TURN_W-1:0] turn_scaled;
  logic   [     DC_TURN_W-1:0] turn_step;
  seq_t                        taken_report;

  // Reports are registered once on arrival, which keeps the run range and
  // busy tests off the estimator's output paths
  logic                            arrived_valid;
  seq_t                            arrived_seq;
  est_sample_t                     arrived_raw_i;
  est_sample_t                     arrived_raw_q;
  est_sample_t                     arrived_fill_i;
  est_sample_t                     arrived_fill_q;
  logic                            arrived_continual;
  logic signed [DC_DISTANCE_W-1:0] arrived_distance;
  logic        [    DC_TURN_W-1:0] arrived_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_valid <= 1'b0;
    end else begin
      arrived_valid <= report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      arrived_seq       <= report_seq;
      arrived_raw_i     <= report_raw_i;
      arrived_raw_q     <= report_raw_q;
      arrived_fill_i    <= report_fill_i;
      arrived_fill_q    <= report_fill_q;
      arrived_continual <= report_continual;
      arrived_distance  <= report_distance;
      arrived_turn      <= report_turn;
    end
  end

  // Reports of the old run can arrive after a restart, so a report is taken
  // only for a symbol framed in this run. The symbol before the first
  // framed boundary counts, because its own boundary precedes the framing.
  seq_t run_first;
  seq_t run_last;
  seq_t run_since;
  logic in_run;

  assign run_since = arrived_seq - run_first + 1'b1;
  assign in_run = run_framed && run_since <= run_last - run_first + 1'b1;
  assign taken = arrived_valid && state == ST_IDLE && in_run;

  assign distance_abs = arrived_distance[DC_DISTANCE_W-1] ? DC_DISTANCE_W'(-arrived_distance) :
                        DC_DISTANCE_W'(arrived_distance);
  assign turn_scaled = arrived_continual ? arrived_turn : {arrived_turn[DC_TURN_W-3:0], 2'b00};

  always_ff @(posedge clk) begin
    if (taken) begin
      residual_i <= op_t'(arrived_raw_i) - op_t'(arrived_fill_i);
      residual_q <= op_t'(arrived_raw_q) - op_t'(arrived_fill_q);
      fill_i <= op_t'(arrived_fill_i);
      fill_q <= op_t'(arrived_fill_q);
      offset_index <= OFFSET_INDEX_W'((distance_abs + DC_DISTANCE_W'(16)) >> 5);
      offset_below <= arrived_distance[DC_DISTANCE_W-1];
      turn_index <= TURN_INDEX_W'((turn_scaled + DC_TURN_W'(1 << (TURN_ROUND - 1))) >> TURN_ROUND);
      turn_continual <= arrived_continual;
      turn_step <= arrived_turn;
      taken_report <= arrived_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Share tables, w = W G
  // ---------------------------------------------------------------------------
  op_t                       offset_i;
  op_t                       offset_q;
  op_t                       turn_i;
  op_t                       turn_q;
  logic signed [SHARE_W-1:0] table_offset_i;
  logic signed [SHARE_W-1:0] table_offset_q;
  logic signed [SHARE_W-1:0] table_turn_i;
  logic signed [SHARE_W-1:0] table_turn_q;

  cpd_fe_dc_offset_rom u_offset_rom (
      .index  ({bw6, offset_index}),
      .value_i(table_offset_i),
      .value_q(table_offset_q)
  );

  cpd_fe_dc_turn_rom u_turn_rom (
      .index  ({bw6, two_d, turn_continual, turn_index}),
      .value_i(table_turn_i),
      .value_q(table_turn_q)
  );

  always_ff @(posedge clk) begin
    if (state == ST_LOOKUP) begin
      offset_i <= op_t'(table_offset_i);
      offset_q <= offset_below ? -op_t'(table_offset_q) : op_t'(table_offset_q);
      turn_i   <= op_t'(table_turn_i);
      turn_q   <= op_t'(table_turn_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate of the pilot amplitude and its weight
  // ---------------------------------------------------------------------------
  op_t                         amplitude_i;
  op_t                         amplitude_q;
  total_t                      weight;
  total_t                      kept;
  logic                        pending;
  logic signed [DC_DIFF_W-1:0] pending_i;
  logic signed [DC_DIFF_W-1:0] pending_q;
  seq_t                        frame;
  seq_t                        frame_since;
  logic                        taken_valid;
  seq_t                        taken_seq;

  assign kept = weight - (weight >> 2);
  assign frame_since = taken_report - frame;

  // ---------------------------------------------------------------------------
  // Turn of the estimate since its report, cosine and sine from the NCO table
  // ---------------------------------------------------------------------------
  logic [     ANGLE_W-1:0] angle;
  logic [             1:0] quadrant;
  logic [TRIG_INDEX_W-1:0] angle_index;
  logic                    want_sine;
  logic                    trig_negative;
  logic [            15:0] trig_entry;
  op_t                     trig;

  // Only the upper ten bits of the turn are used
  assign quadrant = angle[ANGLE_W-1-:2];
  assign angle_index = angle[TRIG_INDEX_W-1:0];
  assign trig_entry = sine_entry((want_sine ^ quadrant[0]) ? angle_index : ~angle_index);
  assign trig_negative = want_sine ? quadrant[1] : (quadrant[1] ^ quadrant[0]);
  assign trig = trig_negative ? -op_t'({1'b0, trig_entry}) : op_t'({1'b0, trig_entry});

  // ---------------------------------------------------------------------------
  // Serial multiplier, one bit of the second factor a clock, LSB first
  // ---------------------------------------------------------------------------
  op_t                   share_i;
  op_t                   share_q;
  op_t                   slope_i;
  op_t                   slope_q;
  op_t                   sum_i;
  op_t                   sum_q;
  total_t                total;
  logic    [ KEPT_W-1:0] gain;
  op_t                   back_i;
  op_t                   back_q;
  op_t                   held_i;
  op_t                   held_q;
  offset_t               turned_i;
  ratio_t                factor_i;
  ratio_t                factor_q;
  offset_t               level_i;
  offset_t               level_q;
  logic    [  ACC_W-1:0] power;
  acc_t                  acc;
  acc_t                  addend;
  op_t                   factor_a;
  op_t                   factor_b;
  logic                  negate;
  logic                  single;
  logic                  loaded;
  logic    [COUNT_W-1:0] factor_bits;
  logic    [COUNT_W-1:0] count;
  op_t                   multiplier;
  acc_t                  start;
  step_t                 armed_entry;

  // The sum s + w of the ratio and the pilot's share, both Q.16
  assign sum_i = slope_i + (share_i <<< 2);
  assign sum_q = slope_q + (share_q <<< 2);

  // Factor pairs of each step, the second factor serial
  always_comb begin
    factor_a    = '0;
    factor_b    = '0;
    negate      = 1'b0;
    single      = 1'b0;
    loaded      = 1'b0;
    start       = '0;
    factor_bits = COUNT_W'(DC_Q_W);
    want_sine   = 1'b0;
    unique case (step)
      STEP_UPDATE_I: begin
        factor_a = half ? op_t'(pending_q) : op_t'(pending_i);
        factor_b = half ? op_t'(armed_entry.back_q) : op_t'(armed_entry.back_i);
        negate   = half;
      end
      STEP_UPDATE_Q: begin
        factor_a = half ? op_t'(pending_q) : op_t'(pending_i);
        factor_b = half ? op_t'(armed_entry.back_i) : op_t'(armed_entry.back_q);
      end
      STEP_TURN: begin
        factor_a    = op_t'(turn_step);
        factor_b    = op_t'(frame_since);
        single      = 1'b1;
        factor_bits = COUNT_W'(SEQ_W + 1);
      end
      STEP_ROTATE_I: begin
        factor_a    = half ? amplitude_q : amplitude_i;
        factor_b    = trig;
        want_sine   = half;
        negate      = half;
        factor_bits = COUNT_W'(TRIG_W);
        start       = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_ROTATE_Q: begin
        factor_a    = half ? amplitude_q : amplitude_i;
        factor_b    = trig;
        want_sine   = !half;
        factor_bits = COUNT_W'(TRIG_W);
        start       = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_PILOT: begin
        factor_a    = half ? fill_q : fill_i;
        factor_b    = half ? fill_q : fill_i;
        factor_bits = COUNT_W'(EST_W);
      end
      STEP_SHARE_I: begin
        factor_a    = half ? offset_q : offset_i;
        factor_b    = half ? turn_q : turn_i;
        negate      = half;
        factor_bits = COUNT_W'(SHARE_W);
        start       = acc_t'(1) <<< (SHARE_FRAC - 1);
      end
      STEP_SHARE_Q: begin
        factor_a    = half ? offset_q : offset_i;
        factor_b    = half ? turn_i : turn_q;
        factor_bits = COUNT_W'(SHARE_W);
        start       = acc_t'(1) <<< (SHARE_FRAC - 1);
      end
      STEP_RATIO_I: begin
        factor_a    = half ? residual_q : residual_i;
        factor_b    = half ? fill_q : fill_i;
        factor_bits = COUNT_W'(EST_W);
      end
      STEP_RATIO_Q: begin
        factor_a    = half ? residual_i : residual_q;
        factor_b    = half ? fill_q : fill_i;
        negate      = half;
        factor_bits = COUNT_W'(EST_W);
      end
      STEP_ENERGY: begin
        factor_a    = half ? sum_q : sum_i;
        factor_b    = half ? sum_q : sum_i;
        factor_bits = COUNT_W'(DC_Q_W + 2);
      end
      STEP_KEPT, STEP_BACK_I, STEP_BACK_Q: begin
        loaded = 1'b1;
      end
      STEP_GAIN_I: begin
        factor_a = half ? slope_q : slope_i;
        factor_b = half ? back_q : back_i;
        negate   = half;
        start    = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_GAIN_Q: begin
        factor_a = half ? slope_q : slope_i;
        factor_b = half ? back_i : back_q;
        start    = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_HELD_I: begin
        factor_a    = amplitude_i;
        factor_b    = op_t'(gain);
        single      = 1'b1;
        factor_bits = COUNT_W'(KEPT_W);
        start       = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_HELD_Q: begin
        factor_a    = amplitude_q;
        factor_b    = op_t'(gain);
        single      = 1'b1;
        factor_bits = COUNT_W'(KEPT_W);
        start       = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      STEP_OFFSET_I: begin
        factor_a = half ? held_q : held_i;
        factor_b = half ? slope_q : slope_i;
        negate   = half;
        start    = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
      default: begin
        factor_a = half ? held_q : held_i;
        factor_b = half ? slope_i : slope_q;
        start    = acc_t'(1) <<< (UNIT_FRAC - 1);
      end
    endcase
  end

  // The sign bit of the second factor weighs -2^(n-1), so its partial
  // product is subtracted.
  logic last_bit;
  logic subtract;
  acc_t numerator;
  acc_t rounded;

  assign last_bit = count == factor_bits - 1'b1;
  assign subtract = last_bit ^ negate;
  assign rounded  = acc >>> UNIT_FRAC;

  always_comb begin
    unique case (step)
      STEP_KEPT:   numerator = acc_t'(kept);
      STEP_BACK_I: numerator = acc_t'(sum_i);
      default:     numerator = acc_t'(sum_q);
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      addend     <= acc_t'(factor_a);
      multiplier <= factor_b;
      if (loaded) begin
        acc <= numerator;
      end else if (!half) begin
        acc <= start;
      end
    end else if (state == ST_MULTIPLY) begin
      if (multiplier[0]) begin
        acc <= subtract ? acc - addend : acc + addend;
      end
      addend     <= addend <<< 1;
      multiplier <= multiplier >>> 1;
    end
  end

  // Bits of a product, then steps of a division
  always_ff @(posedge clk) begin
    if (state == ST_LOAD || state == ST_STORE) begin
      count <= '0;
    end else if (state == ST_MULTIPLY || state == ST_DIVIDE) begin
      count <= count + 1'b1;
    end
  end

  function automatic offset_t saturate_offset(input acc_t value);
    if (value > acc_t'({1'b0, {(DC_OFFSET_W - 1) {1'b1}}})) begin
      return {1'b0, {(DC_OFFSET_W - 1) {1'b1}}};
    end else if (value < -acc_t'({1'b0, {(DC_OFFSET_W - 1) {1'b1}}}) - 1) begin
      return {1'b1, {(DC_OFFSET_W - 1) {1'b0}}};
    end
    return offset_t'(value);
  endfunction

  function automatic ratio_t saturate_ratio(input acc_t value);
    if (value > acc_t'(QUOTIENT_MAX)) begin
      return ratio_t'(QUOTIENT_MAX);
    end else if (value < -acc_t'(QUOTIENT_MAX) - 1) begin
      return {1'b1, {(DC_Q_W - 1) {1'b0}}};
    end
    return ratio_t'(value);
  endfunction

  acc_t updated_i;
  acc_t updated_q;

  assign updated_i = acc_t'(armed_entry.held_i) + (acc >>> UPDATE_SHIFT);
  assign updated_q = acc_t'(armed_entry.held_q) + (acc >>> UPDATE_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amplitude_i <= '0;
      amplitude_q <= '0;
      weight      <= '0;
      frame       <= '0;
    end else if (state == ST_STORE && step == STEP_UPDATE_I) begin
      amplitude_i <= op_t'(saturate_offset(updated_i));
    end else if (state == ST_STORE && step == STEP_UPDATE_Q) begin
      amplitude_q <= op_t'(saturate_offset(updated_q));
      weight      <= armed_entry.total;
      frame       <= taken_seq - seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
    end else if (state == ST_STORE && step == STEP_ROTATE_Q) begin
      amplitude_i <= op_t'(turned_i);
      amplitude_q <= op_t'(saturate_offset(rounded));
      frame       <= taken_report;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_STORE) begin
      unique case (step)
        STEP_TURN:     angle <= acc[DC_TURN_W-1-:ANGLE_W];
        STEP_ROTATE_I: turned_i <= saturate_offset(rounded);
        STEP_PILOT:    power <= acc;
        STEP_SHARE_I:  share_i <= op_t'(acc >>> SHARE_FRAC);
        STEP_SHARE_Q:  share_q <= op_t'(acc >>> SHARE_FRAC);
        STEP_ENERGY:   total <= kept + total_t'(acc >>> UNIT_FRAC);
        STEP_GAIN_I:   factor_i <= saturate_ratio(rounded);
        STEP_GAIN_Q:   factor_q <= saturate_ratio(rounded);
        STEP_HELD_I:   held_i <= op_t'(rounded);
        STEP_HELD_Q:   held_q <= op_t'(rounded);
        STEP_OFFSET_I: level_i <= saturate_offset(rounded);
        STEP_OFFSET_Q: level_q <= saturate_offset(rounded);
        default:       ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Serial division, floor(abs(n) 2^16 / m) one quotient bit a clock
  // ---------------------------------------------------------------------------
  logic   [        DIV_W-1:0] divisor;
  logic   [        DIV_W-1:0] remainder;
  logic   [     LOW_BITS-1:0] low;
  logic   [QUOTIENT_BITS-2:0] quotient;
  logic   [QUOTIENT_BITS-1:0] quotient_next;
  logic                       negative;
  logic                       saturated;
  logic   [          DIV_W:0] shifted;
  logic   [        DIV_W+1:0] trial;
  logic                       fits;
  logic   [        ACC_W-1:0] numerator_abs;
  logic                       divide;
  logic                       divide_done;
  ratio_t                     magnitude;
  ratio_t                     quotient_signed;

  // The store loads abs(n) >> 4 and its low bits, and counts 0 to 19 decide
  // the quotient bits of 2^19 down to 2^0. A first remainder at or above m,
  // or a set bit 2^19, saturates.
  assign divide = step == STEP_RATIO_I || step == STEP_RATIO_Q || step == STEP_KEPT ||
                  step == STEP_BACK_I || step == STEP_BACK_Q;
  assign numerator_abs = acc[ACC_W-1] ? ACC_W'(-acc) : ACC_W'(acc);
  assign shifted = {remainder, low[LOW_BITS-1]};
  assign trial = {1'b0, shifted} - {2'b00, divisor};
  assign fits = !trial[DIV_W+1];
  assign quotient_next = {quotient, fits};
  assign divide_done = state == ST_DIVIDE && count == COUNT_W'(QUOTIENT_BITS - 1);
  assign magnitude = (saturated || quotient_next[QUOTIENT_BITS-1]) ? ratio_t'(QUOTIENT_MAX) :
                     ratio_t'(quotient_next);
  assign quotient_signed = negative ? -magnitude : magnitude;

  always_ff @(posedge clk) begin
    if (state == ST_STORE && divide) begin
      divisor <= (step == STEP_RATIO_I || step == STEP_RATIO_Q) ? DIV_W'(power) : DIV_W'(total);
      remainder <= DIV_W'(numerator_abs >> LOW_BITS);
      low <= numerator_abs[LOW_BITS-1:0];
      negative <= acc[ACC_W-1];
      quotient <= '0;
      saturated <= (numerator_abs >> LOW_BITS) >=
                   ((step == STEP_RATIO_I || step == STEP_RATIO_Q) ? power : ACC_W'(total));
    end else if (state == ST_DIVIDE) begin
      remainder <= fits ? trial[DIV_W-1:0] : shifted[DIV_W-1:0];
      low       <= {low[LOW_BITS-2:0], 1'b0};
      quotient  <= quotient_next[QUOTIENT_BITS-2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (divide_done) begin
      unique case (step)
        STEP_RATIO_I: slope_i <= op_t'(quotient_signed);
        STEP_RATIO_Q: slope_q <= op_t'(quotient_signed);
        STEP_KEPT:    gain <= KEPT_W'(quotient_signed);
        STEP_BACK_I:  back_i <= op_t'(quotient_signed);
        default:      back_q <= -op_t'(quotient_signed);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic formed;
  seq_t formed_target;
  logic product_done;
  logic store_drop;
  logic step_last;

  assign product_done = state == ST_MULTIPLY && last_bit;
  assign step_last = step == STEP_OFFSET_Q;
  assign store_drop = state == ST_STORE &&
                      ((step == STEP_PILOT && acc < acc_t'(POWER_MIN)) ||
                       (step == STEP_ENERGY && kept + total_t'(acc >>> UNIT_FRAC) == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= ST_IDLE;
      step   <= STEP_PILOT;
      half   <= 1'b0;
      formed <= 1'b0;
    end else begin
      formed <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          half <= 1'b0;
          if (taken) begin
            step  <= pending ? STEP_UPDATE_I : STEP_TURN;
            state <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          state <= ST_LOAD;
        end
        ST_LOAD: begin
          state <= loaded ? ST_STORE : ST_MULTIPLY;
        end
        ST_MULTIPLY: begin
          if (product_done) begin
            if (single || half) begin
              half  <= 1'b0;
              state <= ST_STORE;
            end else begin
              half  <= 1'b1;
              state <= ST_LOAD;
            end
          end
        end
        ST_STORE: begin
          if (store_drop) begin
            state <= ST_IDLE;
          end else if (divide) begin
            state <= ST_DIVIDE;
          end else if (step_last) begin
            state  <= ST_IDLE;
            formed <= 1'b1;
          end else begin
            step  <= step_e'(step + 1'b1);
            state <= ST_LOAD;
          end
        end
        ST_DIVIDE: begin
          if (divide_done) begin
            step  <= step_e'(step + 1'b1);
            state <= ST_LOAD;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (taken) begin
      formed_target <= arrived_seq + seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
    end
  end

  assign busy      = state != ST_IDLE;
  assign drop_busy = arrived_valid && in_run && busy;

  // ---------------------------------------------------------------------------
  // Waiting entries, matched to their framed boundary
  // ---------------------------------------------------------------------------
  entry_t                   queue        [QUEUE_DEPTH];
  entry_t                   formed_entry;
  logic   [QUEUE_CNT_W-1:0] queue_count;
  logic                     pop;
  logic                     push;
  logic                     push_slot;
  seq_t                     head_ahead;
  seq_t                     head_source;
  seq_t                     head_since;
  logic                     head_due;
  logic                     head_passed;
  logic                     framed;

  // Boundary decisions take two clocks: the comparisons with the head are
  // registered a clock after the boundary and acted on in the clock after
  // that, so no subtraction drives the enables of the armed entry. Boundaries
  // lie a symbol apart, and only a push into an empty queue can change the head
  // in between, which the judged count then excludes.
  logic                     judge;
  seq_t                     judge_seq;
  input_index_t             judge_base;
  logic                     judge_head;
  logic                     judge_stale;
  logic                     act_due;
  logic                     act_pop;
  logic                     act_passed;

  assign formed_entry = '{
          target: formed_target,
          data: '{
              offset_i: level_i,
              offset_q: level_q,
              gain_i: factor_i,
              gain_q: factor_q,
              held_i: offset_t'(held_i),
              held_q: offset_t'(held_q),
              back_i: ratio_t'(back_i),
              back_q: ratio_t'(back_q),
              total: total
          }
      };

  // A report measures the D in use at its own symbol, so an entry whose
  // symbol lies before the last step taken would repeat that step.
  assign framed = boundary && boundary_framed;
  assign head_ahead = judge_seq - queue[0].target;
  assign head_source = queue[0].target - seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
  assign head_since = head_source - taken_seq;
  assign judge_head = judge && queue_count != '0;
  assign judge_stale = taken_valid && head_since[SEQ_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judge      <= 1'b0;
      act_due    <= 1'b0;
      act_pop    <= 1'b0;
      act_passed <= 1'b0;
    end else begin
      judge      <= framed;
      act_due    <= judge_head && head_ahead == '0 && !judge_stale;
      act_pop    <= judge_head && head_ahead == '0;
      act_passed <= judge_head && !head_ahead[SEQ_W-1] && head_ahead != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (framed) begin
      judge_seq  <= boundary_seq;
      judge_base <= lookup_base;
    end
  end

  assign head_due = act_due;
  assign head_passed = act_passed;
  assign pop = act_pop || act_passed;
  assign push = formed && (queue_count != QUEUE_CNT_W'(QUEUE_DEPTH) || pop);
  assign push_slot = queue_count[0] ^ pop;
  assign lookup_index = boundary_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      run_framed  <= 1'b0;
      taken_valid <= 1'b0;
    end else begin
      queue_count <= queue_count + QUEUE_CNT_W'(push) - QUEUE_CNT_W'(pop);
      if (framed) begin
        run_framed <= 1'b1;
      end
      if (head_due) begin
        taken_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (framed) begin
      run_last <= boundary_seq;
      if (!run_framed) begin
        run_first <= boundary_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_due) begin
      taken_seq <= judge_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue[0] <= queue[1];
    end
    if (push) begin
      queue[push_slot] <= formed_entry;
    end
  end

  assign drop_full = formed && !push;
  assign drop_late = head_passed;

  // ---------------------------------------------------------------------------
  // Armed entry, applied at its input sample
  // ---------------------------------------------------------------------------
  logic         armed;
  input_index_t armed_index;

  assign apply = armed && sample_valid && sample_index == armed_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (head_due) begin
      armed <= 1'b1;
    end else if (apply) begin
      armed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_due) begin
      armed_index <= judge_base;
      armed_entry <= queue[0].data;
    end
  end

  assign apply_offset_i = armed_entry.offset_i;
  assign apply_offset_q = armed_entry.offset_q;
  assign apply_i        = armed_entry.gain_i;
  assign apply_q        = armed_entry.gain_q;

  // The estimate takes the step's own d before the next entry is formed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (step_taken) begin
      pending <= 1'b1;
    end else if (state == ST_STORE && step == STEP_UPDATE_Q) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_taken) begin
      pending_i <= step_distance_i;
      pending_q <= step_distance_q;
    end
  end

  assign update_pending = pending;

endmodule
