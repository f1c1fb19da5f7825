// =============================================================================
// cpd_meas_ratio.sv : MER of an error sum over a cell count
// =============================================================================

module cpd_meas_ratio #(
    parameter int unsigned COUNT_W = 14,
    parameter int unsigned SUM_W   = 39,
    parameter int unsigned TAG_W   = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      en,
    input  logic                      in_valid,
    input  logic        [COUNT_W-1:0] count,
    input  logic        [  SUM_W-1:0] sum,
    input  logic        [  TAG_W-1:0] in_tag,
    output logic                      out_valid,
    output logic signed [       15:0] out_mer,
    output logic        [  TAG_W-1:0] out_tag
);

  localparam int unsigned COUNT_LOG_W = $clog2(COUNT_W) + 9;
  localparam int unsigned SUM_LOG_W = $clog2(SUM_W) + 9;
  localparam int unsigned DIFF_W = 18;
  localparam int unsigned PRODUCT_W = DIFF_W + 16;
  localparam int signed REFERENCE = 6656;  // 2^26 in the units of the error energy
  localparam int signed DB_SCALE = 19266;  // 1000 log10(2) / 256 * 2^14
  localparam int unsigned DB_FRAC = 14;
  localparam int signed MER_MAX = 32767;
  localparam int signed MER_MIN = -32768;

  // ---------------------------------------------------------------------------
  // Logarithms, three stages
  // ---------------------------------------------------------------------------
  logic                   count_valid;
  logic                   count_zero;
  logic [COUNT_LOG_W-1:0] count_log;
  logic [      TAG_W-1:0] count_tag;
  logic                   sum_valid;
  logic                   sum_zero;
  logic [  SUM_LOG_W-1:0] sum_log;
  logic                   unused_sum_tag;

  cpd_meas_log #(
      .WIDTH(COUNT_W),
      .TAG_W(TAG_W)
  ) u_count_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .value    (count),
      .in_tag   (in_tag),
      .out_valid(count_valid),
      .out_zero (count_zero),
      .out_log  (count_log),
      .out_tag  (count_tag)
  );

  cpd_meas_log #(
      .WIDTH(SUM_W),
      .TAG_W(1)
  ) u_sum_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .value    (sum),
      .in_tag   (1'b0),
      .out_valid(sum_valid),
      .out_zero (sum_zero),
      .out_log  (sum_log),
      .out_tag  (unused_sum_tag)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: level difference
  // ---------------------------------------------------------------------------
  logic                     valid_4_q;
  logic                     count_zero_4_q;
  logic                     sum_zero_4_q;
  logic signed [DIFF_W-1:0] difference_4_q;
  logic        [ TAG_W-1:0] tag_4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4_q <= 1'b0;
    end else if (en) begin
      valid_4_q <= count_valid && sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      count_zero_4_q <= count_zero;
      sum_zero_4_q <= sum_zero;
      difference_4_q <= DIFF_W'(signed'({1'b0, count_log})) - DIFF_W'(signed'({1'b0, sum_log}))
                      + DIFF_W'(REFERENCE);
      tag_4_q <= count_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: 0.01 dB
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] decibel;

  assign product = PRODUCT_W'(difference_4_q) * PRODUCT_W'(DB_SCALE);
  assign decibel = (product + PRODUCT_W'(2 ** (DB_FRAC - 1))) >>> DB_FRAC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= valid_4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_tag <= tag_4_q;
      if (count_zero_4_q) begin
        out_mer <= '0;
      end else if (sum_zero_4_q) begin
        out_mer <= 16'(MER_MAX);
      end else if (decibel > PRODUCT_W'(MER_MAX)) begin
        out_mer <= 16'(MER_MAX);
      end else if (decibel < PRODUCT_W'(MER_MIN)) begin
        out_mer <= 16'(MER_MIN);
      end else begin
        out_mer <= 16'(decibel);
      end
    end
  end

endmodule
