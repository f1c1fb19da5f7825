// =============================================================================
// cpd_fe_dc_ratio.sv : DC report ratio and its apply point
// =============================================================================

module cpd_fe_dc_ratio
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic two_d,

    // Held pilot reports of the estimator
    input logic        report_valid,
    input seq_t        report_seq,
    input est_sample_t report_raw_i,
    input est_sample_t report_raw_q,
    input est_sample_t report_fill_i,
    input est_sample_t report_fill_q,
    input logic        report_continual,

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

    output logic                    apply,
    output logic                    apply_continual,
    output logic signed [DC_Q_W-1:0] apply_i,
    output logic signed [DC_Q_W-1:0] apply_q,

    // Bound checker only
    output logic drop_busy,
    output logic drop_full,
    output logic drop_late
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DIFF_W = EST_W + 1;
  localparam int unsigned LEVEL_W = EST_W + 2;
  localparam int unsigned CROSS_W = DIFF_W + LEVEL_W + 1;
  localparam int unsigned ENERGY_W = 2 * LEVEL_W;
  localparam int unsigned QUOTIENT_BITS = DC_Q_W;
  localparam int unsigned COUNT_W = $clog2(QUOTIENT_BITS + 1);
  localparam int unsigned REM_W = ENERGY_W + QUOTIENT_BITS;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [ENERGY_W-1:0] POWER_MIN = ENERGY_W'(1) << DC_POWER_MIN_LOG2;
  localparam logic [QUOTIENT_BITS-1:0] QUOTIENT_MAX = {1'b0, {(QUOTIENT_BITS - 1) {1'b1}}};

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [DC_Q_W-1:0] ratio_t;

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_PRODUCT = 2'd1,
    ST_DIVIDE  = 2'd2
  } state_e;

  typedef struct packed {
    seq_t   target;
    logic   continual;
    ratio_t ratio_i;
    ratio_t ratio_q;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Report products, r conj(R) and |R|^2
  // ---------------------------------------------------------------------------
  state_e               state;
  level_t               reference_i;
  level_t               reference_q;
  diff_t                residual_i;
  diff_t                residual_q;
  seq_t                 seq;
  logic                 continual;
  logic                 formed_continual;
  cross_t               cross_i;
  cross_t               cross_q;
  logic   [ENERGY_W-1:0] power;
  logic                 part;
  logic   [COUNT_W-1:0] count;
  logic   [  REM_W-1:0] remainder;
  logic   [  REM_W-1:0] divisor;
  logic   [QUOTIENT_BITS-1:0] quotient;
  logic                 negative;
  ratio_t               ratio_i;
  logic                 formed;
  ratio_t               formed_i;
  ratio_t               formed_q;
  seq_t                 formed_target;

  // A scattered pilot is in the input mean in one symbol of four, so its
  // reference is the residual plus a quarter of the pilot.
  diff_t residual_now_i;
  diff_t residual_now_q;

  assign residual_now_i = diff_t'(report_raw_i) - diff_t'(report_fill_i);
  assign residual_now_q = diff_t'(report_raw_q) - diff_t'(report_fill_q);

  always_ff @(posedge clk) begin
    if (report_valid && state == ST_IDLE) begin
      residual_i <= residual_now_i;
      residual_q <= residual_now_q;
      seq        <= report_seq;
      continual  <= report_continual;
      if (report_continual) begin
        reference_i <= level_t'(report_raw_i);
        reference_q <= level_t'(report_raw_q);
      end else begin
        reference_i <= level_t'(residual_now_i) + (level_t'(report_fill_i) >>> 2);
        reference_q <= level_t'(residual_now_q) + (level_t'(report_fill_q) >>> 2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_PRODUCT) begin
      cross_i <= cross_t'(residual_i) * cross_t'(reference_i) + cross_t'(residual_q) * cross_t'(reference_q);
      cross_q <= cross_t'(residual_q) * cross_t'(reference_i) - cross_t'(residual_i) * cross_t'(reference_q);
      power   <= ENERGY_W'(reference_i * reference_i) + ENERGY_W'(reference_q * reference_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Serial division, I then Q, one quotient bit a clock
  // ---------------------------------------------------------------------------
  cross_t             numerator;
  cross_t             numerator_abs;
  logic   [REM_W-1:0] trial;
  logic               fits;
  logic               saturated;
  ratio_t             magnitude;

  assign numerator     = part ? cross_q : cross_i;
  assign numerator_abs = (numerator < 0) ? -numerator : numerator;
  assign trial     = remainder - divisor;
  assign fits      = remainder >= divisor;
  assign magnitude = saturated ? ratio_t'(QUOTIENT_MAX) : ratio_t'(quotient);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= ST_IDLE;
      formed <= 1'b0;
    end else begin
      formed <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (report_valid) begin
            state <= ST_PRODUCT;
          end
        end
        ST_PRODUCT: begin
          state <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (count == COUNT_W'(QUOTIENT_BITS + 1) && part) begin
            state  <= ST_IDLE;
            formed <= power >= POWER_MIN;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Count 0 loads the operands, counts 1 to 20 decide the quotient bits of
  // 2^19 down to 2^0 and count 21 stores the part. A set bit 2^19 saturates.
  always_ff @(posedge clk) begin
    if (state != ST_DIVIDE) begin
      part  <= 1'b0;
      count <= '0;
    end else if (count == COUNT_W'(QUOTIENT_BITS + 1)) begin
      part  <= 1'b1;
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_DIVIDE) begin
      if (count == '0) begin
        negative  <= numerator < 0;
        remainder <= REM_W'(numerator_abs) << DC_Q_FRAC;
        divisor   <= REM_W'(power) << (QUOTIENT_BITS - 1);
        quotient  <= '0;
        saturated <= 1'b0;
      end else if (count <= COUNT_W'(QUOTIENT_BITS)) begin
        if (fits) begin
          remainder <= trial;
        end
        if (fits && count == COUNT_W'(1)) begin
          saturated <= 1'b1;
        end
        divisor  <= divisor >> 1;
        quotient <= {quotient[QUOTIENT_BITS-2:0], fits};
      end else if (!part) begin
        ratio_i <= negative ? -magnitude : magnitude;
      end else begin
        formed_i      <= ratio_i;
        formed_q      <= negative ? -magnitude : magnitude;
        formed_target <= seq + seq_t'(two_d ? DC_REPORT_LEAD_2D : DC_REPORT_LEAD);
        formed_continual <= continual;
      end
    end
  end

  assign drop_busy = report_valid && state != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Waiting ratios, matched to their framed boundary
  // ---------------------------------------------------------------------------
  entry_t                 queue       [QUEUE_DEPTH];
  logic   [QUEUE_CNT_W-1:0] queue_count;
  logic                   pop;
  logic                   push;
  logic                   push_slot;
  seq_t                   head_ahead;
  logic                   head_due;
  logic                   head_passed;
  logic                   framed;

  assign framed       = boundary && boundary_framed;
  assign head_ahead   = boundary_seq - queue[0].target;
  assign head_due     = framed && queue_count != '0 && head_ahead == '0;
  assign head_passed  = framed && queue_count != '0 && !head_ahead[SEQ_W-1] && head_ahead != '0;
  assign pop          = head_due || head_passed;
  assign push         = formed && (queue_count != QUEUE_CNT_W'(QUEUE_DEPTH) || pop);
  assign push_slot    = queue_count[0] ^ pop;
  assign lookup_index = boundary_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + QUEUE_CNT_W'(push) - QUEUE_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue[0] <= queue[1];
    end
    if (push) begin
      queue[push_slot] <= '{
          target: formed_target,
          continual: formed_continual,
          ratio_i: formed_i,
          ratio_q: formed_q
      };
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
      apply_continual <= queue[0].continual;
    end
  end

endmodule
