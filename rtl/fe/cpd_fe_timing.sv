// =============================================================================
// cpd_fe_timing.sv : Farrow timing NCO and step register
// =============================================================================

module cpd_fe_timing
  import cpd_pkg::*;
  import cpd_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Step selection
    input logic                     loops_open,
    input logic                     bw6,
    input logic        [STEP_W-1:0] man_step,
    input logic signed [STEP_W-1:0] step_corr,
    input logic                     boundary,

    // One strobe per resampler input sample
    input  logic                   in_valid,
    output logic                   fire,
    output logic signed [MU_W-1:0] mu_offset
);

  localparam int unsigned ADVANCE_W = STEP_W + 1;
  localparam logic [WAIT_W-1:0] FIRST_WAIT = WAIT_W'(HALF_TAPS);

  logic signed [   STEP_W+1:0] closed_step;
  logic        [   STEP_W-1:0] step_next;
  logic        [   STEP_W-1:0] step;
  logic        [   WAIT_W-1:0] wait_count;
  logic        [STEP_FRAC-1:0] frac;
  logic        [ADVANCE_W-1:0] advance;

  // ---------------------------------------------------------------------------
  // Step register, loaded at symbol boundaries
  // ---------------------------------------------------------------------------
  assign closed_step = (STEP_W + 2)'({2'b00, bw6 ? STEP_NOM_6 : STEP_NOM_8})
                     + (STEP_W + 2)'(step_corr);

  always_comb begin
    if (loops_open) begin
      step_next = (man_step < STEP_MIN) ? STEP_MIN : man_step;
    end else if (closed_step < $signed((STEP_W + 2)'({2'b00, STEP_MIN}))) begin
      step_next = STEP_MIN;
    end else if (closed_step[STEP_W+1:STEP_W] != 2'b00) begin
      step_next = '1;
    end else begin
      step_next = closed_step[STEP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || boundary) begin
      step <= step_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Output position
  // ---------------------------------------------------------------------------
  assign fire      = in_valid && (wait_count == '0);
  assign mu_offset = {~frac[STEP_FRAC-1], frac[STEP_FRAC-2-:MU_W-1]};
  assign advance   = ADVANCE_W'(frac) + ADVANCE_W'(step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= FIRST_WAIT;
      frac       <= '0;
    end else if (fire) begin
      wait_count <= WAIT_W'(advance[ADVANCE_W-1:STEP_FRAC]) - 1'b1;
      frac       <= advance[STEP_FRAC-1:0];
    end else if (in_valid) begin
      wait_count <= wait_count - 1'b1;
    end
  end

endmodule
