// =============================================================================
// cpd_ts_cordic.sv : pipelined vectoring CORDIC, magnitude and angle
// =============================================================================

module cpd_ts_cordic #(
    parameter  int unsigned IN_W    = 23,
    parameter  int unsigned TAG_W   = 1,
    localparam int unsigned STAGES  = 16,
    localparam int unsigned WORK_W  = IN_W + 2,
    localparam int unsigned ANGLE_W = 20
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [   IN_W-1:0] in_y,
    input  logic        [  TAG_W-1:0] in_tag,
    output logic                      out_valid,
    output logic        [ WORK_W-1:0] out_magnitude,
    output logic        [ANGLE_W-1:0] out_angle,
    output logic        [  TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Arctangent table
  // ---------------------------------------------------------------------------

  // atan(2^-i) in turns * 2^20, rounded
  localparam logic [ANGLE_W-1:0] ATAN[STAGES] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  // ---------------------------------------------------------------------------
  // Pipeline registers, stage 0 after the half-plane fold
  // ---------------------------------------------------------------------------
  logic        [   STAGES:0] stage_valid;
  logic signed [ WORK_W-1:0] stage_x     [STAGES+1];
  logic signed [ WORK_W-1:0] stage_y     [STAGES+1];
  logic        [ANGLE_W-1:0] stage_z     [STAGES+1];
  logic        [  TAG_W-1:0] stage_tag   [STAGES+1];

  logic signed [ WORK_W-1:0] wide_x;
  logic signed [ WORK_W-1:0] wide_y;

  assign wide_x = WORK_W'(in_x);
  assign wide_y = WORK_W'(in_y);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:0], in_valid};
    end
  end

  // Fold the left half-plane onto the right
  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_tag[0] <= in_tag;
      if (wide_x < 0) begin
        stage_x[0] <= -wide_x;
        stage_y[0] <= -wide_y;
        stage_z[0] <= HALF_TURN;
      end else begin
        stage_x[0] <= wide_x;
        stage_y[0] <= wide_y;
        stage_z[0] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  for (genvar step = 0; step < STAGES; step++) begin : g_step
    always_ff @(posedge clk) begin
      if (stage_valid[step]) begin
        stage_tag[step+1] <= stage_tag[step];
        if (!stage_y[step][WORK_W-1]) begin
          stage_x[step+1] <= stage_x[step] + (stage_y[step] >>> step);
          stage_y[step+1] <= stage_y[step] - (stage_x[step] >>> step);
          stage_z[step+1] <= stage_z[step] + ATAN[step];
        end else begin
          stage_x[step+1] <= stage_x[step] - (stage_y[step] >>> step);
          stage_y[step+1] <= stage_y[step] + (stage_x[step] >>> step);
          stage_z[step+1] <= stage_z[step] - ATAN[step];
        end
      end
    end
  end

  assign out_valid     = stage_valid[STAGES];
  assign out_magnitude = stage_x[STAGES];
  assign out_angle     = stage_z[STAGES];
  assign out_tag       = stage_tag[STAGES];

endmodule
