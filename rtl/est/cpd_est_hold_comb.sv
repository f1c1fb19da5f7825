// =============================================================================
// cpd_est_hold_comb.sv : grid phase and comb of the first span carrier
// =============================================================================

module cpd_est_hold_comb
  import cpd_pkg::*;
  import cpd_est_hold_pkg::*;
(
    input  logic [          7:0] rem,  // k0 mod 96
    input  logic                 gi128,
    output logic [HOLD_DX_W-1:0] phase,  // k0 mod Dx
    output logic [          1:0] comb  // (k0 div Dx) mod 4
);

  localparam int unsigned REM_W = 8;

  logic [REM_W-1:0] dx;
  logic [REM_W-1:0] rem_dy;

  assign dx = gi128 ? REM_W'(DX_1_128) : REM_W'(DX_1_64);
  assign rem_dy = (!gi128 && rem >= REM_W'(DX_1_64 * DY)) ? rem - REM_W'(DX_1_64 * DY) : rem;

  always_comb begin
    if (rem_dy >= 3 * dx) begin
      comb = 2'd3;
    end else if (rem_dy >= 2 * dx) begin
      comb = 2'd2;
    end else if (rem_dy >= dx) begin
      comb = 2'd1;
    end else begin
      comb = 2'd0;
    end
    phase = HOLD_DX_W'(rem_dy - REM_W'(comb) * dx);
  end

endmodule
