// =============================================================================
// cpd_meas_log.sv : base-2 logarithm in 1/256 octave
// =============================================================================

module cpd_meas_log #(
    parameter  int unsigned WIDTH = 40,
    parameter  int unsigned TAG_W = 1,
    localparam int unsigned MSB_W = $clog2(WIDTH),
    localparam int unsigned LOG_W = MSB_W + 9
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] value,
    input  logic [TAG_W-1:0] in_tag,
    output logic             out_valid,
    output logic             out_zero,
    output logic [LOG_W-1:0] out_log,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned FRAC_W = 8;
  localparam int unsigned PAD_W = WIDTH + FRAC_W;

  function automatic logic [MSB_W-1:0] leading_one(input logic [WIDTH-1:0] x);
    leading_one = '0;
    for (int b = 0; b < WIDTH; b++) begin
      if (x[b]) begin
        leading_one = MSB_W'(b);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: leading one
  // ---------------------------------------------------------------------------
  logic             valid_1_q;
  logic             zero_1_q;
  logic [WIDTH-1:0] value_1_q;
  logic [MSB_W-1:0] msb_1_q;
  logic [TAG_W-1:0] tag_1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
    end else if (en) begin
      valid_1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      zero_1_q  <= (value == '0);
      value_1_q <= value;
      msb_1_q   <= leading_one(value);
      tag_1_q   <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: eight bits below the leading one
  // ---------------------------------------------------------------------------
  logic              valid_2_q;
  logic              zero_2_q;
  logic [ MSB_W-1:0] msb_2_q;
  logic [FRAC_W-1:0] fraction_2_q;
  logic [ TAG_W-1:0] tag_2_q;
  logic [ PAD_W-1:0] padded;
  logic [FRAC_W-1:0] fraction;

  assign padded   = {value_1_q, {FRAC_W{1'b0}}};
  assign fraction = FRAC_W'(padded >> msb_1_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2_q <= 1'b0;
    end else if (en) begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      zero_2_q     <= zero_1_q;
      msb_2_q      <= msb_1_q;
      fraction_2_q <= fraction;
      tag_2_q      <= tag_1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: table
  // ---------------------------------------------------------------------------
  logic [FRAC_W:0] table_value;

  cpd_meas_log_rom u_rom (
      .index(fraction_2_q),
      .value(table_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= valid_2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_zero <= zero_2_q;
      out_log  <= zero_2_q ? '0 : {msb_2_q, {FRAC_W{1'b0}}} + LOG_W'(table_value);
      out_tag  <= tag_2_q;
    end
  end

endmodule
