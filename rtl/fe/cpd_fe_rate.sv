// =============================================================================
// cpd_fe_rate.sv : input strobe spacing check
// =============================================================================

module cpd_fe_rate
  import cpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input in_sample_t in_i,
    input in_sample_t in_q,

    output logic       out_valid,
    output in_sample_t out_i,
    output in_sample_t out_q,
    output logic       drop
);

  localparam int unsigned HOLD_W = 2;
  localparam logic [HOLD_W-1:0] HOLD_CLOCKS = 2'd3;

  logic [HOLD_W-1:0] hold;
  logic              accept;

  assign accept = in_valid && (hold == '0);

  // Spacing counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold      <= '0;
      out_valid <= 1'b0;
      drop      <= 1'b0;
    end else begin
      out_valid <= accept;
      drop      <= in_valid && !accept;
      if (accept) begin
        hold <= HOLD_CLOCKS;
      end else if (hold != '0) begin
        hold <= hold - 1'b1;
      end
    end
  end

  // Accepted sample
  always_ff @(posedge clk) begin
    if (accept) begin
      out_i <= in_i;
      out_q <= in_q;
    end
  end

endmodule
