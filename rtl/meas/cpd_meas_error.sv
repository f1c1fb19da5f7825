// =============================================================================
// cpd_meas_error.sv : decision-directed error energy of one cell
// =============================================================================

module cpd_meas_error
  import cpd_pkg::*;
#(
    parameter  int unsigned TAG_W    = 1,
    localparam int unsigned ENERGY_W = 25
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [         2:0] order,       // h, 2 to 6: 4^h-QAM
    input  logic                       in_valid,
    input  logic                       in_pilot,
    input  out_sample_t                in_i,
    input  out_sample_t                in_q,
    input  logic        [   TAG_W-1:0] in_tag,
    output logic                       out_valid,
    output logic        [ENERGY_W-1:0] out_energy,
    output logic        [   TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned POINT_W = 21;
  localparam int unsigned SCALED_W = OUT_W + RECIP_W + 1;
  localparam int unsigned LEVEL_W = 7;
  localparam int unsigned ERROR_W = 27;
  localparam int unsigned QUARTER_W = 13;
  localparam int unsigned SQUARE_W = 24;
  localparam int signed ERROR_LIMIT = 4095;
  localparam logic [POINT_W-1:0] PILOT_POINT = 21'd1223339;  // 7/3 of unit amplitude

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [QUARTER_W-1:0] quarter_t;
  typedef logic [POINT_W-1:0] point_t;

  // ---------------------------------------------------------------------------
  // Constellation constants
  // ---------------------------------------------------------------------------
  logic   [RECIP_W-1:0] reciprocal;
  point_t               point;
  level_t               level_low;
  level_t               level_high;

  always_comb begin
    unique case (order)
      3'd2: begin
        reciprocal = 18'd12953;
        point      = 21'd165794;
      end
      3'd3: begin
        reciprocal = 18'd26545;
        point      = 21'd80899;
      end
      3'd4: begin
        reciprocal = 18'd53405;
        point      = 21'd40211;
      end
      3'd5: begin
        reciprocal = 18'd106968;
        point      = 21'd20076;
      end
      default: begin
        reciprocal = 18'd214014;
        point      = 21'd10034;
      end
    endcase
  end

  assign level_low  = -level_t'(1 << (order - 3'd1));
  assign level_high = level_t'(1 << (order - 3'd1)) - level_t'(1);

  // ---------------------------------------------------------------------------
  // Side information
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int s = 1; s < STAGES; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Stages 1 to 4, one per axis
  // ---------------------------------------------------------------------------
  logic     pilot_1_q;
  quarter_t quarter_q [2];

  always_ff @(posedge clk) begin
    pilot_1_q <= in_pilot;
  end

  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    out_sample_t sample;
    out_sample_t sample_1_q;
    out_sample_t sample_2_q;
    scaled_t     scaled_1_q;
    level_t      level_2_q;
    level_t      level;
    point_t      point_2_q;
    scaled_t     index;
    error_t      error_3_q;
    error_t      rounded;

    assign sample = (axis == 0) ? in_i : in_q;

    // decision variable
    always_ff @(posedge clk) begin
      sample_1_q <= sample;
      scaled_1_q <= scaled_t'(sample) * scaled_t'({1'b0, reciprocal});
    end

    // nearest level, or the pilot's sign
    // A pilot is taken as level 0 or -1 on the real axis with the boosted point, and
    // its imaginary axis is measured against a point of zero.
    assign index = scaled_1_q >>> 24;
    always_comb begin
      if (pilot_1_q) begin
        level = sample_1_q[OUT_W-1] ? -level_t'(1) : '0;
      end else if (index < scaled_t'(level_low)) begin
        level = level_low;
      end else if (index > scaled_t'(level_high)) begin
        level = level_high;
      end else begin
        level = level_t'(index);
      end
    end

    always_ff @(posedge clk) begin
      sample_2_q <= sample_1_q;
      level_2_q  <= level;
      if (!pilot_1_q) begin
        point_2_q <= point;
      end else if (axis == 0) begin
        point_2_q <= PILOT_POINT;
      end else begin
        point_2_q <= '0;
      end
    end

    // error in 1/256 LSB
    always_ff @(posedge clk) begin
      error_3_q <= (error_t'(sample_2_q) <<< 8)
                 - error_t'(signed'({level_2_q, 1'b1})) * error_t'({1'b0, point_2_q});
    end

    // quarter LSB, saturated
    assign rounded = (error_3_q + error_t'(32)) >>> 6;
    always_ff @(posedge clk) begin
      if (rounded > error_t'(ERROR_LIMIT)) begin
        quarter_q[axis] <= quarter_t'(ERROR_LIMIT);
      end else if (rounded < -error_t'(ERROR_LIMIT)) begin
        quarter_q[axis] <= -quarter_t'(ERROR_LIMIT);
      end else begin
        quarter_q[axis] <= quarter_t'(rounded);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 5 and 6: energy
  // ---------------------------------------------------------------------------
  typedef logic signed [SQUARE_W:0] wide_t;

  logic [SQUARE_W-1:0] square_q[2];

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < 2; axis++) begin
      square_q[axis] <= SQUARE_W'(wide_t'(quarter_q[axis]) * wide_t'(quarter_q[axis]));
    end
    out_energy <= ENERGY_W'(square_q[0]) + ENERGY_W'(square_q[1]);
  end

endmodule
