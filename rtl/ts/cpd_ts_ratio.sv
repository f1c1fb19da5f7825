// =============================================================================
// cpd_ts_ratio.sv : serial fraction divider for the correlation ratio
// =============================================================================

module cpd_ts_ratio #(
    parameter  int unsigned NUM_W   = 25,
    parameter  int unsigned DEN_W   = 23,
    localparam int unsigned RATIO_W = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [  NUM_W-1:0] numerator,
    input  logic [  DEN_W-1:0] denominator,
    output logic               done,
    output logic [RATIO_W-1:0] ratio
);

  // ---------------------------------------------------------------------------
  // Restoring division, one quotient bit per clock
  // ---------------------------------------------------------------------------

  // The quotient has one integer bit and RATIO_W fraction bits. A numerator
  // of twice the denominator or more would need a second integer bit, so it
  // is flagged at the start and the result saturates.
  localparam int unsigned STEPS = RATIO_W + 1;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned REM_W = DEN_W + 2;

  logic               busy;
  logic [COUNT_W-1:0] count;
  logic [  REM_W-1:0] remainder;
  logic [  DEN_W-1:0] divisor;
  logic [  STEPS-1:0] quotient;
  logic               saturate;
  logic               zero;
  logic               fits;
  logic [  REM_W-2:0] reduced;

  assign fits    = (NUM_W + 1)'(numerator) < (NUM_W + 1)'({denominator, 1'b0});
  assign reduced = (REM_W - 1)'(remainder - REM_W'(divisor));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      count <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy  <= 1'b1;
        count <= '0;
      end else if (busy) begin
        count <= count + 1'b1;
        if (count == COUNT_W'(STEPS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= fits ? REM_W'(numerator) : '0;
      divisor   <= denominator;
      quotient  <= '0;
      zero      <= (denominator == '0);
      saturate  <= !fits;
    end else if (busy) begin
      if (remainder >= REM_W'(divisor)) begin
        remainder <= {reduced, 1'b0};
        quotient  <= {quotient[STEPS-2:0], 1'b1};
      end else begin
        remainder <= {remainder[REM_W-2:0], 1'b0};
        quotient  <= {quotient[STEPS-2:0], 1'b0};
      end
    end
  end

  always_comb begin
    if (zero) begin
      ratio = '0;
    end else if (saturate || quotient[STEPS-1]) begin
      ratio = '1;
    end else begin
      ratio = quotient[RATIO_W-1:0];
    end
  end

endmodule
