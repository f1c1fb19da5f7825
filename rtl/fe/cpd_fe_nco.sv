// =============================================================================
// cpd_fe_nco.sv : carrier NCO phase and sine, cosine generation
// =============================================================================

module cpd_fe_nco
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    advance,
    input logic                    boundary,
    input logic signed [NCO_W-1:0] word_next,
    input logic                    word_take,
    input logic signed [NCO_W-1:0] word_taken,

    output logic  trig_valid,
    output trig_t cosine,
    output trig_t sine
);

  localparam int unsigned PRODUCT_W = DELTA_W + SINE_W + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic signed [       NCO_W-1:0] word;
  logic        [       NCO_W-1:0] theta;
  logic        [PHASE_USED_W-1:0] phase;
  logic        [      SINE_W-1:0] table_sine;
  logic        [      SINE_W-1:0] table_cosine;
  logic signed [      FINE_W-1:0] fine;
  logic signed [     DELTA_W-1:0] delta;

  logic                           look_valid;
  logic        [      QUAD_W-1:0] look_quadrant;
  logic        [      SINE_W-1:0] look_sine;
  logic        [      SINE_W-1:0] look_cosine;
  logic signed [     DELTA_W-1:0] look_delta;

  logic                           taylor_valid;
  logic        [      QUAD_W-1:0] taylor_quadrant;
  logic        [      SINE_W-1:0] taylor_sine;
  logic        [      SINE_W-1:0] taylor_cosine;
  product_t                       slope_sine;
  product_t                       slope_cosine;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      theta <= '0;
    end else if (advance) begin
      theta <= theta + word;
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter-wave lookup
  // ---------------------------------------------------------------------------
  assign phase = theta[NCO_W-1-:PHASE_USED_W];
  assign fine  = {~phase[FINE_W-1], phase[FINE_W-2:0]};
  assign delta = fine * $signed({1'b0, PI_Q});

  cpd_fe_sine_rom u_rom_sine (
      .index(phase[SINE_ADDR_W+FINE_W-1:FINE_W]),
      .value(table_sine)
  );

  cpd_fe_sine_rom u_rom_cosine (
      .index(~phase[SINE_ADDR_W+FINE_W-1:FINE_W]),
      .value(table_cosine)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      look_quadrant <= phase[PHASE_USED_W-1-:QUAD_W];
      look_sine     <= table_sine;
      look_cosine   <= table_cosine;
      look_delta    <= delta;
    end
  end

  // ---------------------------------------------------------------------------
  // First-order correction
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (look_valid) begin
      taylor_quadrant <= look_quadrant;
      taylor_sine     <= look_sine;
      taylor_cosine   <= look_cosine;
      slope_sine      <= look_delta * $signed({1'b0, look_cosine});
      slope_cosine    <= look_delta * $signed({1'b0, look_sine});
    end
  end

  assign fine_sine = trig_t'(taylor_sine) + trig_t'(round_shift(wide_t'(slope_sine), TAYLOR_SHIFT));
  assign fine_cosine = trig_t'(taylor_cosine) - trig_t'(round_shift(
      wide_t'(slope_cosine), TAYLOR_SHIFT
  ));

  // Quadrant fold
  always_ff @(posedge clk) begin
    if (taylor_valid) begin
      case (taylor_quadrant)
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
