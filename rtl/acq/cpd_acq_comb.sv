// =============================================================================
// cpd_acq_comb.sv : scattered-pilot comb measurement on the held result
// =============================================================================

module cpd_acq_comb
  import cpd_pkg::*;
#(
    parameter  int unsigned LATENCY   = 3,
    parameter  int unsigned MIN_VOTES = 8,
    localparam int unsigned VOTE_W    = 7
) (
    input  logic              clk,
    input  logic              rst_n,
    // pass control
    input  logic              start,
    input  logic              gi128,
    input  carrier_t          window_start,
    input  carrier_t          kmin,
    input  carrier_t          kmax,
    // probe port
    output logic              probe_req,
    output bin_t              probe_bin,
    input  logic              rsp_valid,
    input  fft_sample_t       rsp_i,
    input  fft_sample_t       rsp_q,
    // result
    output logic              done,
    output logic              decided,
    output logic        [1:0] comb
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned POWER_W = 2 * FFT_W;
  localparam int unsigned RES_W = 7;
  localparam int unsigned DX_W = 5;
  localparam bin_t BIN_BASE = BIN_W'(FFT_N - SPAN_HALF);
  localparam span_t WINDOW_FIRST = SPAN_W'(SPAN_MARGIN);
  localparam span_t WINDOW_LAST = SPAN_W'(SPAN_MARGIN + KL1 - 1);
  localparam logic [RES_W-1:0] HALF_PERIOD = RES_W'(DY * DX_1_64);

  // ---------------------------------------------------------------------------
  // Window origin modulo 96
  // ---------------------------------------------------------------------------

  // 96 = 3 * 32, so the residue is the upper bits modulo 3 above the lower
  // five bits. The window is static while the datapath runs.
  function automatic logic [1:0] modulo3(input logic [CARRIER_W-6:0] value);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int bit_index = CARRIER_W - 6; bit_index >= 0; bit_index--) begin
      step = {residue, value[bit_index]};
      unique case (step)
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue;
  endfunction

  logic [RES_W-1:0] origin_res96;

  always_ff @(posedge clk) begin
    origin_res96 <= {modulo3(window_start[CARRIER_W-1:5]), window_start[4:0]};
  end

  // ---------------------------------------------------------------------------
  // First grid carrier in the window
  // ---------------------------------------------------------------------------
  logic [ DX_W-1:0] dx;
  logic [RES_W-1:0] res_period;
  logic [RES_W-1:0] dx_1;
  logic [RES_W-1:0] dx_2;
  logic [RES_W-1:0] dx_3;
  logic [      1:0] res_quotient;
  logic [RES_W-1:0] res_dx;
  logic [ DX_W-1:0] first_offset;
  logic [      1:0] first_comb;

  always_comb begin
    dx   = gi128 ? DX_W'(DX_1_128) : DX_W'(DX_1_64);
    dx_1 = RES_W'(dx);
    dx_2 = RES_W'(2 * dx);
    dx_3 = RES_W'(3 * dx);

    if (!gi128 && (origin_res96 >= HALF_PERIOD)) begin
      res_period = origin_res96 - HALF_PERIOD;
    end else begin
      res_period = origin_res96;
    end

    if (res_period >= dx_3) begin
      res_quotient = 2'd3;
      res_dx       = res_period - dx_3;
    end else if (res_period >= dx_2) begin
      res_quotient = 2'd2;
      res_dx       = res_period - dx_2;
    end else if (res_period >= dx_1) begin
      res_quotient = 2'd1;
      res_dx       = res_period - dx_1;
    end else begin
      res_quotient = 2'd0;
      res_dx       = res_period;
    end

    if (res_dx == '0) begin
      first_offset = '0;
      first_comb   = res_quotient;
    end else begin
      first_offset = dx - DX_W'(res_dx);
      first_comb   = res_quotient + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Grid walk
  // ---------------------------------------------------------------------------

  // One position per clock, every Dx-th carrier of the window. Four
  // consecutive positions form a group that holds each comb once.
  logic                walk_active;
  span_t               walk_span;
  carrier_t            walk_carrier;
  logic     [     1:0] walk_phase;
  logic     [     1:0] walk_comb;
  logic     [DX_W-1:0] walk_dx;
  logic                walk_last;
  logic                walk_in_range;

  assign walk_last = walk_span > (WINDOW_LAST - SPAN_W'(walk_dx));
  assign walk_in_range = (walk_carrier >= kmin) && (walk_carrier <= kmax);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (start) begin
      walk_active <= 1'b1;
    end else if (walk_active && walk_last) begin
      walk_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_span    <= WINDOW_FIRST + SPAN_W'(first_offset);
      walk_carrier <= window_start + CARRIER_W'(first_offset);
      walk_phase   <= '0;
      walk_comb    <= first_comb;
      walk_dx      <= dx;
    end else if (walk_active) begin
      walk_span    <= walk_span + SPAN_W'(walk_dx);
      walk_carrier <= walk_carrier + CARRIER_W'(walk_dx);
      walk_phase   <= walk_phase + 1'b1;
      walk_comb    <= walk_comb + 1'b1;
    end
  end

  assign probe_req = walk_active && walk_in_range;
  assign probe_bin = BIN_W'(walk_span) + BIN_BASE;

  // ---------------------------------------------------------------------------
  // Tag delay, matched to the probe latency
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       probed;
    logic [1:0] comb;
    logic       group_end;
    logic       last;
  } tag_t;

  logic [LATENCY-1:0] tag_pipe_valid;
  tag_t               tag_pipe       [LATENCY];
  tag_t               walk_tag;

  assign walk_tag = '{
          probed: walk_in_range,
          comb: walk_comb,
          group_end: (walk_phase == 2'd3) || walk_last,
          last: walk_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_pipe_valid <= '0;
    end else begin
      tag_pipe_valid <= {tag_pipe_valid[LATENCY-2:0], walk_active};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= walk_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Bin power
  // ---------------------------------------------------------------------------
  logic                      s1_valid;
  tag_t                      s1_tag;
  fft_sample_t               s1_i;
  fft_sample_t               s1_q;

  logic                      s2_valid;
  tag_t                      s2_tag;
  logic        [POWER_W-1:0] s2_square_i;
  logic        [POWER_W-1:0] s2_square_q;

  logic                      s3_valid;
  tag_t                      s3_tag;
  logic        [POWER_W-1:0] s3_power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= tag_pipe_valid[LATENCY-1];
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_pipe_valid[LATENCY-1]) begin
      s1_tag <= tag_pipe[LATENCY-1];
    end
    if (rsp_valid) begin
      s1_i <= rsp_i;
      s1_q <= rsp_q;
    end
    if (s1_valid) begin
      s2_tag      <= s1_tag;
      s2_square_i <= POWER_W'(s1_i) * POWER_W'(s1_i);
      s2_square_q <= POWER_W'(s1_q) * POWER_W'(s1_q);
    end
    if (s2_valid) begin
      s3_tag   <= s2_tag;
      s3_power <= s2_square_i + s2_square_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Strongest position of each group
  // ---------------------------------------------------------------------------

  // Ties go to the earlier position. A group with no probed position casts
  // no vote.
  logic               best_valid;
  logic [POWER_W-1:0] best_power;
  logic [        1:0] best_comb;
  logic               take;
  logic               candidate_valid;
  logic [        1:0] candidate_comb;

  logic               s4_valid;
  logic               s4_vote;
  logic [        1:0] s4_comb;
  logic               s4_last;

  assign take = s3_tag.probed && (!best_valid || (s3_power > best_power));
  assign candidate_valid = best_valid || s3_tag.probed;
  assign candidate_comb = take ? s3_tag.comb : best_comb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      s4_valid   <= 1'b0;
      s4_vote    <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_vote  <= s3_valid && s3_tag.group_end && candidate_valid;
      if (s3_valid) begin
        best_valid <= candidate_valid && !s3_tag.group_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && take) begin
      best_power <= s3_power;
    end
    if (s3_valid) begin
      best_comb <= candidate_comb;
      s4_comb   <= candidate_comb;
      s4_last   <= s3_tag.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Vote counters
  // ---------------------------------------------------------------------------
  logic [VOTE_W-1:0] votes      [DY];
  logic              count_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < DY; index++) begin
        votes[index] <= '0;
      end
      count_done <= 1'b0;
    end else begin
      count_done <= s4_valid && s4_last;
      if (start) begin
        for (int index = 0; index < DY; index++) begin
          votes[index] <= '0;
        end
      end else if (s4_vote) begin
        votes[s4_comb] <= votes[s4_comb] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Largest and second count
  // ---------------------------------------------------------------------------
  logic              pair_valid;
  logic [VOTE_W-1:0] pair_high   [2];
  logic [VOTE_W-1:0] pair_low    [2];
  logic [       1:0] pair_index  [2];

  logic              rank_valid;
  logic [VOTE_W-1:0] rank_max;
  logic [VOTE_W-1:0] rank_second;
  logic [       1:0] rank_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      rank_valid <= 1'b0;
    end else begin
      pair_valid <= count_done;
      rank_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (count_done) begin
      for (int pair = 0; pair < 2; pair++) begin
        if (votes[2*pair+1] > votes[2*pair]) begin
          pair_high[pair]  <= votes[2*pair+1];
          pair_low[pair]   <= votes[2*pair];
          pair_index[pair] <= 2'(2 * pair + 1);
        end else begin
          pair_high[pair]  <= votes[2*pair];
          pair_low[pair]   <= votes[2*pair+1];
          pair_index[pair] <= 2'(2 * pair);
        end
      end
    end
    if (pair_valid) begin
      if (pair_high[1] > pair_high[0]) begin
        rank_max    <= pair_high[1];
        rank_index  <= pair_index[1];
        rank_second <= (pair_high[0] > pair_low[1]) ? pair_high[0] : pair_low[1];
      end else begin
        rank_max    <= pair_high[0];
        rank_index  <= pair_index[0];
        rank_second <= (pair_high[1] > pair_low[0]) ? pair_high[1] : pair_low[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ratio test
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done    <= 1'b0;
      decided <= 1'b0;
      comb    <= '0;
    end else begin
      done <= rank_valid;
      if (start) begin
        decided <= 1'b0;
      end else if (rank_valid) begin
        decided <= (rank_max >= VOTE_W'(MIN_VOTES)) && ({1'b0, rank_max} > {rank_second, 1'b0});
        comb <= rank_index;
      end
    end
  end

endmodule
