// =============================================================================
// cpd_fe_dc_ratio.sv : DC report ratio and its apply point
// =============================================================================

module cpd_fe_dc_ratio
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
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

    output logic                     apply,
    output logic signed [DC_Q_W-1:0] apply_i,
    output logic signed [DC_Q_W-1:0] apply_q,

    // Bound checker only
    output logic busy,
    output logic drop_busy,
    output logic drop_full,
    output logic drop_late
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DIFF_W = EST_W + 1;
  localparam int unsigned LEVEL_W = EST_W + 2;
  localparam int unsigned SHARE_W = 16;
  localparam int unsigned SHARE_FRAC = 14;
  localparam int unsigned ACC_W = 2 * LEVEL_W + 2;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned QUOTIENT_BITS = DC_Q_W;
  localparam int unsigned LOW_BITS = QUOTIENT_BITS - DC_Q_FRAC;
  localparam int unsigned OFFSET_INDEX_W = 7;
  localparam int unsigned TURN_INDEX_W = 7;
  localparam int unsigned TURN_ROUND = DC_TURN_W - TURN_INDEX_W;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [ACC_W-1:0] POWER_MIN = ACC_W'(1) << DC_POWER_MIN_LOG2;
  localparam logic [ACC_W-1:0] SHARE_HALF = ACC_W'(1) << (SHARE_FRAC - 1);
  localparam logic [QUOTIENT_BITS-1:0] QUOTIENT_MAX = {1'b0, {(QUOTIENT_BITS - 1) {1'b1}}};
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SHARE_W-1:0] share_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DC_Q_W-1:0] ratio_t;

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_LOOKUP   = 3'd1,
    ST_LOAD     = 3'd2,
    ST_MULTIPLY = 3'd3,
    ST_STORE    = 3'd4,
    ST_DIVIDE   = 3'd5
  } state_e;

  // Sums of two products, formed in this order
  typedef enum logic [2:0] {
    SUM_PILOT   = 3'd0,
    SUM_SHARE_I = 3'd1,
    SUM_SHARE_Q = 3'd2,
    SUM_REF_I   = 3'd3,
    SUM_REF_Q   = 3'd4,
    SUM_POWER   = 3'd5,
    SUM_CROSS_I = 3'd6,
    SUM_CROSS_Q = 3'd7
  } sum_e;

  typedef struct packed {
    seq_t   target;
    ratio_t ratio_i;
    ratio_t ratio_q;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Report terms
  // ---------------------------------------------------------------------------
  state_e                      state;
  sum_e                        sum;
  logic                        half;

  level_t                      residual_i;
  level_t                      residual_q;
  level_t                      fill_i;
  level_t                      fill_q;
  seq_t                        seq;
  logic                        run_framed;
  logic                        taken;

  logic   [OFFSET_INDEX_W-1:0] offset_index;
  logic                        offset_below;
  logic   [  TURN_INDEX_W-1:0] turn_index;
  logic                        turn_continual;

  logic   [ DC_DISTANCE_W-1:0] distance_abs;
  logic   [     DC_TURN_W-1:0] turn_scaled;

  // Reports of the old run can arrive after a restart, so none is taken
  // before the run frames its first boundary.
  assign taken = report_valid && state == ST_IDLE && run_framed;

  assign distance_abs = report_distance[DC_DISTANCE_W-1] ? DC_DISTANCE_W'(-report_distance) :
                        DC_DISTANCE_W'(report_distance);
  assign turn_scaled = report_continual ? report_turn : {report_turn[DC_TURN_W-3:0], 2'b00};

  always_ff @(posedge clk) begin
    if (taken) begin
      residual_i <= level_t'(diff_t'(report_raw_i) - diff_t'(report_fill_i));
      residual_q <= level_t'(diff_t'(report_raw_q) - diff_t'(report_fill_q));
      fill_i <= level_t'(report_fill_i);
      fill_q <= level_t'(report_fill_q);
      seq <= report_seq;
      offset_index <= OFFSET_INDEX_W'((distance_abs + DC_DISTANCE_W'(16)) >> 5);
      offset_below <= report_distance[DC_DISTANCE_W-1];
      turn_index <= TURN_INDEX_W'((turn_scaled + DC_TURN_W'(1 << (TURN_ROUND - 1))) >> TURN_ROUND);
      turn_continual <= report_continual;
    end
  end

  // ---------------------------------------------------------------------------
  // Share tables, w = W G
  // ---------------------------------------------------------------------------
  level_t offset_i;
  level_t offset_q;
  level_t turn_i;
  level_t turn_q;
  share_t table_offset_i;
  share_t table_offset_q;
  share_t table_turn_i;
  share_t table_turn_q;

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
      offset_i <= level_t'(table_offset_i);
      offset_q <= offset_below ? -level_t'(table_offset_q) : level_t'(table_offset_q);
      turn_i   <= level_t'(table_turn_i);
      turn_q   <= level_t'(table_turn_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Serial multiplier, one bit of the second factor a clock, LSB first
  // ---------------------------------------------------------------------------
  level_t               share_i;
  level_t               share_q;
  level_t               reference_i;
  level_t               reference_q;
  logic   [  ACC_W-1:0] power;
  acc_t                 acc;
  acc_t                 addend;
  level_t               factor_a;
  level_t               factor_b;
  logic                 negate;
  logic   [COUNT_W-1:0] factor_bits;
  logic   [COUNT_W-1:0] count;
  level_t               multiplier;
  acc_t                 rounded;

  // Factor pairs of each sum, the second factor serial
  always_comb begin
    factor_a    = '0;
    factor_b    = '0;
    negate      = 1'b0;
    factor_bits = COUNT_W'(SHARE_W);
    unique case (sum)
      SUM_PILOT: begin
        factor_a    = half ? fill_q : fill_i;
        factor_b    = half ? fill_q : fill_i;
        factor_bits = COUNT_W'(EST_W);
      end
      SUM_SHARE_I: begin
        factor_a = half ? offset_q : offset_i;
        factor_b = half ? turn_q : turn_i;
        negate   = half;
      end
      SUM_SHARE_Q: begin
        factor_a = half ? offset_q : offset_i;
        factor_b = half ? turn_i : turn_q;
      end
      SUM_REF_I: begin
        factor_a = half ? fill_q : fill_i;
        factor_b = half ? share_q : share_i;
        negate   = half;
      end
      SUM_REF_Q: begin
        factor_a = half ? fill_i : fill_q;
        factor_b = half ? share_q : share_i;
      end
      SUM_POWER: begin
        factor_a    = half ? reference_q : reference_i;
        factor_b    = half ? reference_q : reference_i;
        factor_bits = COUNT_W'(LEVEL_W);
      end
      SUM_CROSS_I: begin
        factor_a    = half ? residual_q : residual_i;
        factor_b    = half ? reference_q : reference_i;
        factor_bits = COUNT_W'(LEVEL_W);
      end
      default: begin
        factor_a    = half ? residual_i : residual_q;
        factor_b    = half ? reference_q : reference_i;
        negate      = half;
        factor_bits = COUNT_W'(LEVEL_W);
      end
    endcase
  end

  // The sign bit of the second factor weighs -2^(n-1), so its partial
  // product is subtracted.
  logic last_bit;
  logic subtract;

  assign last_bit = count == factor_bits - 1'b1;
  assign subtract = last_bit ^ negate;
  assign rounded  = acc >>> SHARE_FRAC;

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      addend     <= acc_t'(factor_a);
      multiplier <= factor_b;
      if (!half) begin
        acc <= (sum >= SUM_SHARE_I && sum <= SUM_REF_Q) ? acc_t'(SHARE_HALF) : '0;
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

  function automatic level_t saturate_level(input acc_t value);
    if (value > acc_t'(LEVEL_MAX)) begin
      return LEVEL_MAX;
    end else if (value < acc_t'(LEVEL_MIN)) begin
      return LEVEL_MIN;
    end
    return level_t'(value);
  endfunction

  acc_t reference_sum_i;
  acc_t reference_sum_q;

  assign reference_sum_i = acc_t'(residual_i) + rounded;
  assign reference_sum_q = acc_t'(residual_q) + rounded;

  always_ff @(posedge clk) begin
    if (state == ST_STORE) begin
      unique case (sum)
        SUM_SHARE_I: share_i <= level_t'(rounded);
        SUM_SHARE_Q: share_q <= level_t'(rounded);
        SUM_REF_I:   reference_i <= saturate_level(reference_sum_i);
        SUM_REF_Q:   reference_q <= saturate_level(reference_sum_q);
        SUM_POWER:   power <= acc;
        default:     ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Serial division of abs(Z) 2^16 by p, one quotient bit a clock
  // ---------------------------------------------------------------------------
  logic   [        ACC_W-2:0] remainder;
  logic   [     LOW_BITS-1:0] low;
  logic   [QUOTIENT_BITS-2:0] quotient;
  logic   [QUOTIENT_BITS-1:0] quotient_next;
  logic                       negative;
  logic                       saturated;
  logic   [        ACC_W-1:0] shifted;
  logic   [          ACC_W:0] trial;
  logic                       fits;
  logic   [        ACC_W-1:0] cross_abs;
  logic                       divide_done;
  logic                       part;
  ratio_t                     magnitude;
  ratio_t                     ratio_i;

  // The store of Z loads abs(Z) >> 4 and its low bits, and counts 0 to 19
  // decide the quotient bits of 2^19 down to 2^0. A first remainder at or
  // above p, or a set bit 2^19, saturates.
  assign cross_abs = acc[ACC_W-1] ? ACC_W'(-acc) : ACC_W'(acc);
  assign shifted = {remainder, low[LOW_BITS-1]};
  assign trial = {1'b0, shifted} - {1'b0, power};
  assign fits = !trial[ACC_W];
  assign quotient_next = {quotient, fits};
  assign divide_done = state == ST_DIVIDE && count == COUNT_W'(QUOTIENT_BITS - 1);
  assign magnitude     = (saturated || quotient_next[QUOTIENT_BITS-1]) ? ratio_t'(QUOTIENT_MAX) :
                         ratio_t'(quotient_next);

  always_ff @(posedge clk) begin
    if (state == ST_STORE) begin
      remainder <= (ACC_W - 1)'(cross_abs >> LOW_BITS);
      low       <= cross_abs[LOW_BITS-1:0];
      negative  <= acc[ACC_W-1];
      quotient  <= '0;
      saturated <= (cross_abs >> LOW_BITS) >= power;
    end else if (state == ST_DIVIDE) begin
      remainder <= fits ? trial[ACC_W-2:0] : shifted[ACC_W-2:0];
      low       <= {low[LOW_BITS-2:0], 1'b0};
      quotient  <= quotient_next[QUOTIENT_BITS-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic   formed;
  ratio_t formed_i;
  ratio_t formed_q;
  seq_t   formed_target;
  logic   product_done;
  logic   store_drop;

  assign product_done = state == ST_MULTIPLY && last_bit;
  assign store_drop   = state == ST_STORE &&
                        ((sum == SUM_PILOT && acc < acc_t'(POWER_MIN)) ||
                         (sum == SUM_POWER && acc == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= ST_IDLE;
      sum    <= SUM_PILOT;
      half   <= 1'b0;
      part   <= 1'b0;
      formed <= 1'b0;
    end else begin
      formed <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          sum  <= SUM_PILOT;
          half <= 1'b0;
          part <= 1'b0;
          if (taken) begin
            state <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          state <= ST_LOAD;
        end
        ST_LOAD: begin
          state <= ST_MULTIPLY;
        end
        ST_MULTIPLY: begin
          if (product_done) begin
            half  <= !half;
            state <= half ? ST_STORE : ST_LOAD;
          end
        end
        ST_STORE: begin
          if (store_drop) begin
            state <= ST_IDLE;
          end else if (sum == SUM_CROSS_I || sum == SUM_CROSS_Q) begin
            state <= ST_DIVIDE;
          end else begin
            sum   <= sum_e'(sum + 1'b1);
            state <= ST_LOAD;
          end
        end
        ST_DIVIDE: begin
          if (divide_done) begin
            if (part) begin
              state  <= ST_IDLE;
              formed <= 1'b1;
            end else begin
              part  <= 1'b1;
              sum   <= SUM_CROSS_Q;
              state <= ST_LOAD;
            end
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (divide_done) begin
      if (!part) begin
        ratio_i <= negative ? -magnitude : magnitude;
      end else begin
        formed_i      <= ratio_i;
        formed_q      <= negative ? -magnitude : magnitude;
        formed_target <= seq + seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
      end
    end
  end

  assign busy      = state != ST_IDLE;
  assign drop_busy = report_valid && run_framed && busy;

  // ---------------------------------------------------------------------------
  // Waiting ratios, matched to their framed boundary
  // ---------------------------------------------------------------------------
  entry_t                   queue       [QUEUE_DEPTH];
  logic   [QUEUE_CNT_W-1:0] queue_count;
  logic                     pop;
  logic                     push;
  logic                     push_slot;
  seq_t                     head_ahead;
  seq_t                     head_source;
  seq_t                     head_since;
  logic                     head_due;
  logic                     head_stale;
  logic                     head_passed;
  logic                     framed;
  logic                     taken_valid;
  seq_t                     taken_seq;

  // A report measures the D in use at its own symbol, so a ratio whose symbol
  // lies before the last step taken would repeat that step.
  assign framed       = boundary && boundary_framed;
  assign head_ahead   = boundary_seq - queue[0].target;
  assign head_source  = queue[0].target - seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
  assign head_since   = head_source - taken_seq;
  assign head_stale   = taken_valid && head_since[SEQ_W-1];
  assign head_due     = framed && queue_count != '0 && head_ahead == '0 && !head_stale;
  assign head_passed  = framed && queue_count != '0 && !head_ahead[SEQ_W-1] && head_ahead != '0;
  assign pop          = (framed && queue_count != '0 && head_ahead == '0) || head_passed;
  assign push         = formed && (queue_count != QUEUE_CNT_W'(QUEUE_DEPTH) || pop);
  assign push_slot    = queue_count[0] ^ pop;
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
    if (head_due) begin
      taken_seq <= boundary_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue[0] <= queue[1];
    end
    if (push) begin
      queue[push_slot] <= '{target: formed_target, ratio_i: formed_i, ratio_q: formed_q};
    end
  end

  assign drop_full = formed && !push;
  assign drop_late = head_passed;

  // ---------------------------------------------------------------------------
  // Armed ratio, applied at its input sample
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
      armed_index <= lookup_base;
      apply_i     <= queue[0].ratio_i;
      apply_q     <= queue[0].ratio_q;
    end
  end

endmodule
