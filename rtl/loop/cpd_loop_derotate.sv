// =============================================================================
// cpd_loop_derotate.sv : window-offset ramp removal on pilot beats
// =============================================================================

module cpd_loop_derotate
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // continual-pilot beats as received
    input  logic        in_valid,
    input  logic        in_first,
    input  logic        in_last,
    input  logic        in_sign,
    input  logic        in_low,
    input  span_t       in_span,
    input  fft_sample_t in_i,
    input  fft_sample_t in_q,
    input  woff_t       step_woff,
    // the same beats, DEROTATE_LATENCY clocks later
    output logic        out_valid,
    output logic        out_first,
    output logic        out_last,
    output logic        out_sign,
    output logic        out_low,
    output span_t       out_span,
    output fft_sample_t out_i,
    output fft_sample_t out_q,
    output fft_sample_t frame_i,
    output fft_sample_t frame_q
);

  localparam int unsigned RAMP_W = 12;  // turns * 4096 at bin m
  localparam int unsigned SIGNED_BIN_W = SPAN_W + 1;
  localparam int unsigned ROTATE_LATENCY = DEROTATE_LATENCY - 1;

  typedef logic signed [SIGNED_BIN_W-1:0] bin_t;

  // ---------------------------------------------------------------------------
  // Ramp phases
  // ---------------------------------------------------------------------------
  // The ramp is taken on the negated bin, which leaves the negated phase
  // without an adder of its own.
  bin_t              bin_negated;
  logic [RAMP_W-1:0] ramp_negated;

  assign bin_negated  = bin_t'(SPAN_HALF) - bin_t'({1'b0, in_span});
  assign ramp_negated = RAMP_W'(step_woff * bin_negated);

  phase_t      frame_phase;
  fft_sample_t ramp_i;
  fft_sample_t ramp_q;

  always_ff @(posedge clk) begin
    frame_phase <= {ramp_negated, 4'b0};
    ramp_i      <= in_i;
    ramp_q      <= in_q;
  end

  // ---------------------------------------------------------------------------
  // Rotation
  // ---------------------------------------------------------------------------
  cpd_loop_rotator u_frame_rotator (
      .clk  (clk),
      .in_i (ramp_i),
      .in_q (ramp_q),
      .phase(frame_phase),
      .out_i(frame_i),
      .out_q(frame_q)
  );

  // ---------------------------------------------------------------------------
  // Beat delay
  // ---------------------------------------------------------------------------
  logic        delay_valid[DEROTATE_LATENCY];
  logic        delay_first[DEROTATE_LATENCY];
  logic        delay_last [DEROTATE_LATENCY];
  logic        delay_sign [DEROTATE_LATENCY];
  logic        delay_low  [DEROTATE_LATENCY];
  span_t       delay_span [DEROTATE_LATENCY];
  fft_sample_t delay_i    [ROTATE_LATENCY];
  fft_sample_t delay_q    [ROTATE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int depth = 0; depth < DEROTATE_LATENCY; depth++) begin
        delay_valid[depth] <= 1'b0;
      end
    end else begin
      delay_valid[0] <= in_valid;
      for (int depth = 1; depth < DEROTATE_LATENCY; depth++) begin
        delay_valid[depth] <= delay_valid[depth-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_first[0] <= in_first;
    delay_last[0]  <= in_last;
    delay_sign[0]  <= in_sign;
    delay_low[0]   <= in_low;
    delay_span[0]  <= in_span;
    for (int depth = 1; depth < DEROTATE_LATENCY; depth++) begin
      delay_first[depth] <= delay_first[depth-1];
      delay_last[depth]  <= delay_last[depth-1];
      delay_sign[depth]  <= delay_sign[depth-1];
      delay_low[depth]   <= delay_low[depth-1];
      delay_span[depth]  <= delay_span[depth-1];
    end
    delay_i[0] <= ramp_i;
    delay_q[0] <= ramp_q;
    for (int depth = 1; depth < ROTATE_LATENCY; depth++) begin
      delay_i[depth] <= delay_i[depth-1];
      delay_q[depth] <= delay_q[depth-1];
    end
  end

  assign out_valid = delay_valid[DEROTATE_LATENCY-1];
  assign out_first = delay_first[DEROTATE_LATENCY-1];
  assign out_last  = delay_last[DEROTATE_LATENCY-1];
  assign out_sign  = delay_sign[DEROTATE_LATENCY-1];
  assign out_low   = delay_low[DEROTATE_LATENCY-1];
  assign out_span  = delay_span[DEROTATE_LATENCY-1];
  assign out_i     = delay_i[ROTATE_LATENCY-1];
  assign out_q     = delay_q[ROTATE_LATENCY-1];

endmodule
