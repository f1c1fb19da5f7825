// =============================================================================
// cpd_acq_vote.sv : probe responses, CP stream and preamble vote
// =============================================================================

module cpd_acq_vote
  import cpd_pkg::*;
#(
    parameter  int unsigned LATENCY = 3,
    localparam int unsigned COUNT_W = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // pass control
    input  logic                      clear,
    input  logic        [       15:0] threshold,
    input  seq_t                      seq,
    // issued probes
    input  logic                      issue_valid,
    input  logic        [        1:0] issue_role,
    input  span_t                     issue_span,
    input  logic                      issue_sign,
    input  logic                      issue_first,
    input  logic                      issue_last,
    // probe responses
    input  logic                      rsp_valid,
    input  fft_sample_t               rsp_i,
    input  fft_sample_t               rsp_q,
    // continual-pilot stream
    output logic                      cp_valid,
    output logic                      cp_first,
    output logic                      cp_last,
    output span_t                     cp_span,
    output fft_sample_t               cp_i,
    output fft_sample_t               cp_q,
    output logic                      cp_sign,
    output seq_t                      cp_seq,
    // vote
    output logic                      vote_done,
    output logic        [COUNT_W-1:0] cp_count,
    output logic        [COUNT_W-1:0] pass_count
);

  // ---------------------------------------------------------------------------
  // Widths and roles
  // ---------------------------------------------------------------------------
  localparam int unsigned POWER_W = 2 * FFT_W;
  localparam int unsigned NEIGH_W = POWER_W + 1;
  localparam int unsigned THR_W = 16;
  localparam int unsigned THR_FRAC = 8;
  localparam int unsigned LHS_W = POWER_W + THR_FRAC + 1;
  localparam int unsigned RHS_W = NEIGH_W + THR_W;

  localparam logic [1:0] ROLE_BELOW = 2'd0;
  localparam logic [1:0] ROLE_CENTRE = 2'd1;
  localparam logic [1:0] ROLE_ABOVE = 2'd2;

  typedef struct packed {
    logic [1:0] role;
    span_t      span;
    logic       sign;
    logic       first;
    logic       last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Tag delay, matched to the probe latency
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] tag_pipe_valid;
  tag_t               tag_pipe       [LATENCY];
  tag_t               issue_tag;

  assign issue_tag = '{
          role: issue_role,
          span: issue_span,
          sign: issue_sign,
          first: issue_first,
          last: issue_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_pipe_valid <= '0;
    end else begin
      tag_pipe_valid <= {tag_pipe_valid[LATENCY-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= issue_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Response register and CP beat
  // ---------------------------------------------------------------------------
  logic        rsp_take;
  tag_t        rsp_tag;
  logic        s1_valid;
  tag_t        s1_tag;
  fft_sample_t s1_i;
  fft_sample_t s1_q;

  assign rsp_take = tag_pipe_valid[LATENCY-1] && rsp_valid;
  assign rsp_tag  = tag_pipe[LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      s1_tag <= rsp_tag;
      s1_i   <= rsp_i;
      s1_q   <= rsp_q;
    end
  end

  assign cp_valid = s1_valid && (s1_tag.role == ROLE_CENTRE);
  assign cp_first = cp_valid && s1_tag.first;
  assign cp_last  = cp_valid && s1_tag.last;
  assign cp_span  = s1_tag.span;
  assign cp_i     = s1_i;
  assign cp_q     = s1_q;
  assign cp_sign  = s1_tag.sign;
  assign cp_seq   = seq;

  // ---------------------------------------------------------------------------
  // Bin power
  // ---------------------------------------------------------------------------
  logic               s2_valid;
  logic [        1:0] s2_role;
  logic               s2_last;
  logic [POWER_W-1:0] s2_square_i;
  logic [POWER_W-1:0] s2_square_q;

  logic               s3_valid;
  logic [        1:0] s3_role;
  logic               s3_last;
  logic [POWER_W-1:0] s3_power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_role     <= s1_tag.role;
      s2_last     <= s1_tag.last;
      s2_square_i <= POWER_W'(s1_i) * POWER_W'(s1_i);
      s2_square_q <= POWER_W'(s1_q) * POWER_W'(s1_q);
    end
    if (s2_valid) begin
      s3_role  <= s2_role;
      s3_last  <= s2_last;
      s3_power <= s2_square_i + s2_square_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour sum
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] below_power;
  logic [POWER_W-1:0] centre_power;
  logic               s4_valid;
  logic               s4_last;
  logic [POWER_W-1:0] s4_centre;
  logic [NEIGH_W-1:0] s4_neighbours;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid && (s3_role == ROLE_ABOVE);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && (s3_role == ROLE_BELOW)) begin
      below_power <= s3_power;
    end
    if (s3_valid && (s3_role == ROLE_CENTRE)) begin
      centre_power <= s3_power;
    end
    if (s3_valid && (s3_role == ROLE_ABOVE)) begin
      s4_last       <= s3_last;
      s4_centre     <= centre_power;
      s4_neighbours <= NEIGH_W'(below_power) + NEIGH_W'(s3_power);
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold product
  // ---------------------------------------------------------------------------

  // A pilot passes when centre * 2^9 > threshold * (below + above), which is
  // its power against threshold / 2^8 times the neighbour mean. The product
  // is taken in two halves over two clocks.
  localparam int unsigned LOW_W = NEIGH_W / 2;
  localparam int unsigned HIGH_W = NEIGH_W - LOW_W;

  logic                    s5_valid;
  logic                    s5_last;
  logic [       LHS_W-1:0] s5_pilot;
  logic [ THR_W+LOW_W-1:0] s5_low;
  logic [THR_W+HIGH_W-1:0] s5_high;

  logic                    s6_valid;
  logic                    s6_last;
  logic [       LHS_W-1:0] s6_pilot;
  logic [       RHS_W-1:0] s6_reference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_last  <= s4_last;
      s5_pilot <= {s4_centre, {(THR_FRAC + 1) {1'b0}}};
      s5_low   <= (THR_W + LOW_W)'(threshold) * (THR_W + LOW_W)'(s4_neighbours[LOW_W-1:0]);
      s5_high  <= (THR_W + HIGH_W)'(threshold) * (THR_W + HIGH_W)'(s4_neighbours[NEIGH_W-1:LOW_W]);
    end
    if (s5_valid) begin
      s6_last      <= s5_last;
      s6_pilot     <= s5_pilot;
      s6_reference <= (RHS_W'(s5_high) << LOW_W) + RHS_W'(s5_low);
    end
  end

  // ---------------------------------------------------------------------------
  // Vote counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cp_count   <= '0;
      pass_count <= '0;
      vote_done  <= 1'b0;
    end else if (clear) begin
      cp_count   <= '0;
      pass_count <= '0;
      vote_done  <= 1'b0;
    end else begin
      vote_done <= s6_valid && s6_last;
      if (s6_valid) begin
        cp_count <= cp_count + 1'b1;
        if (RHS_W'(s6_pilot) > s6_reference) begin
          pass_count <= pass_count + 1'b1;
        end
      end
    end
  end

endmodule
