// =============================================================================
// cpd_est_hold_count.sv : grid carrier counter of the symbol timeline
// =============================================================================

module cpd_est_hold_count
  import cpd_pkg::*;
  import cpd_est_hold_pkg::*;
#(
    localparam int unsigned CARRIER_COUNT_W = $clog2(HOLD_CARRIERS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic                        gi128,
    input  logic  [      HOLD_DX_W-1:0] first_phase,
    input  logic  [                1:0] first_comb,
    input  span_t                       span,
    output logic  [      HOLD_DX_W-1:0] phase,
    output logic  [                1:0] comb,
    output logic  [CARRIER_COUNT_W-1:0] carrier
);

  logic [      HOLD_DX_W-1:0] dx_last;
  logic [      HOLD_DX_W-1:0] last_phase;
  logic [                1:0] last_comb;
  logic [CARRIER_COUNT_W-1:0] last_count;
  logic                       wraps;

  assign dx_last = gi128 ? HOLD_DX_W'(DX_1_128 - 1) : HOLD_DX_W'(DX_1_64 - 1);
  assign wraps   = last_phase == dx_last;

  always_comb begin
    if (span == '0) begin
      phase   = first_phase;
      comb    = first_comb;
      carrier = '0;
    end else begin
      phase   = wraps ? '0 : last_phase + 1'b1;
      comb    = wraps ? last_comb + 1'b1 : last_comb;
      carrier = last_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_phase <= '0;
      last_comb  <= '0;
      last_count <= '0;
    end else if (enable) begin
      last_phase <= phase;
      last_comb  <= comb;
      last_count <= carrier + CARRIER_COUNT_W'(phase == '0);
    end
  end

endmodule
