// =============================================================================
// cpd_fe_nco.sv : carrier NCO phase and sine, cosine generation
// =============================================================================

module cpd_fe_nco
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
  import cpd_fe_sine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    advance,
    input logic                    boundary,
    input logic signed [NCO_W-1:0] word_next,
    input logic                    word_take,
    input logic signed [NCO_W-1:0] word_taken,

    output logic signed [NCO_W-1:0] word_in_use,

    output logic  trig_valid,
    output trig_t cosine,
    output trig_t sine
);

  localparam int unsigned PRODUCT_W = DELTA_W + SINE_W + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Table entries and first-order terms of phase 0, in place after a reset
  localparam logic [SINE_W-1:0] SINE_AT_ZERO = sine_entry('0);
  localparam logic [SINE_W-1:0] COSINE_AT_ZERO = sine_entry('1);
  localparam logic signed [DELTA_W-1:0] DELTA_AT_ZERO = DELTA_W'(-(2 ** (FINE_W - 1)) * int'(PI_Q));
  localparam product_t SLOPE_SINE_AT_ZERO = product_t'(DELTA_AT_ZERO) * product_t'($signed(
      {1'b0, COSINE_AT_ZERO}
  ));
  localparam product_t SLOPE_COSINE_AT_ZERO = product_t'(DELTA_AT_ZERO) * product_t'($signed(
      {1'b0, SINE_AT_ZERO}
  ));

  logic signed [       NCO_W-1:0] word;
  logic        [       NCO_W-1:0] theta;
  logic        [PHASE_USED_W-1:0] phase;
  logic        [ SINE_ADDR_W-1:0] address;
  logic        [      SINE_W-1:0] table_value;
  logic signed [      FINE_W-1:0] fine;
  logic signed [     DELTA_W-1:0] delta;

  logic                           look_valid;
  logic                           taylor_valid;

  logic        [      QUAD_W-1:0] next_quadrant;
  logic        [      SINE_W-1:0] next_sine;
  logic        [      SINE_W-1:0] next_cosine;
  logic signed [     DELTA_W-1:0] next_delta;
  product_t                       next_slope_sine;
  product_t                       next_slope_cosine;
  logic        [      SINE_W-1:0] slope_entry;
  product_t                       slope_product;

  trig_t                          fine_sine;
  trig_t                          fine_cosine;

  // ---------------------------------------------------------------------------
  // Phase accumulator
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || boundary) begin
      word <= word_next;
    end else if (word_take) begin
      word <= word_taken;
    end
  end

  assign word_in_use = word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      theta <= '0;
    end else if (advance) begin
      theta <= theta + word;
    end
  end

  // ---------------------------------------------------------------------------
  // Table and first-order terms of the next sample
  // ---------------------------------------------------------------------------

  // The phase of the next sample is fixed from the clock after an advance, and
  // samples are at least four clocks apart. One table and one multiplier
  // therefore prepare its terms in the three clocks after the advance: sine
  // entry, cosine entry with the cosine term, then the sine term.
  assign phase = theta[NCO_W-1-:PHASE_USED_W];
  assign fine = {~phase[FINE_W-1], phase[FINE_W-2:0]};
  assign delta = fine * $signed({1'b0, PI_Q});
  assign address = taylor_valid ? ~phase[SINE_ADDR_W+FINE_W-1:FINE_W]
                                : phase[SINE_ADDR_W+FINE_W-1:FINE_W];
  assign table_value = sine_entry(address);
  assign slope_product = next_delta * $signed({1'b0, slope_entry});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_quadrant     <= '0;
      next_sine         <= SINE_AT_ZERO;
      next_cosine       <= COSINE_AT_ZERO;
      next_delta        <= DELTA_AT_ZERO;
      next_slope_sine   <= SLOPE_SINE_AT_ZERO;
      next_slope_cosine <= SLOPE_COSINE_AT_ZERO;
    end else begin
      if (look_valid) begin
        next_quadrant <= phase[PHASE_USED_W-1-:QUAD_W];
        next_sine     <= table_value;
        next_delta    <= delta;
      end
      if (taylor_valid) begin
        next_cosine       <= table_value;
        next_slope_cosine <= slope_product;
      end
      if (trig_valid) begin
        next_slope_sine <= slope_product;
      end
    end
  end

  // Multiplier operand, the sine entry and then the cosine entry. It repeats
  // the table output in a register of its own to keep the strobe select off
  // the multiplier input.
  always_ff @(posedge clk) begin
    if (look_valid || taylor_valid) begin
      slope_entry <= table_value;
    end
  end

  // ---------------------------------------------------------------------------
  // First-order correction
  // ---------------------------------------------------------------------------
  assign fine_sine = trig_t'(next_sine) + trig_t'(round_shift(
      wide_t'(next_slope_sine), TAYLOR_SHIFT
  ));
  assign fine_cosine = trig_t'(next_cosine) - trig_t'(round_shift(
      wide_t'(next_slope_cosine), TAYLOR_SHIFT
  ));

  // The fold is registered a clock ahead of the sample at the mixer, so that
  // the mixer can start on the in-phase part early. It holds until the next
  // sample's fold, at least four clocks later.
  // Quadrant fold
  always_ff @(posedge clk) begin
    if (look_valid) begin
      case (next_quadrant)
        2'd0: begin
          cosine <= fine_cosine;
          sine   <= fine_sine;
        end
        2'd1: begin
          cosine <= -fine_sine;
          sine   <= fine_cosine;
        end
        2'd2: begin
          cosine <= -fine_cosine;
          sine   <= -fine_sine;
        end
        default: begin
          cosine <= fine_sine;
          sine   <= -fine_cosine;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid   <= 1'b0;
      taylor_valid <= 1'b0;
      trig_valid   <= 1'b0;
    end else begin
      look_valid   <= advance;
      taylor_valid <= look_valid;
      trig_valid   <= taylor_valid;
    end
  end

endmodule
