// =============================================================================
// cpd_acq_int.sv : integer carrier offset search on the probe pass
// =============================================================================

module cpd_acq_int
  import cpd_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               list_start,
    input  logic               entry_take,
    input  span_t              entry_span,
    input  logic               start,
    input  seq_t               seq,
    input  logic        [15:0] threshold,
    output logic               probe_req,
    output bin_t               probe_bin,
    input  fft_sample_t        rsp_i,
    input  fft_sample_t        rsp_q,
    output logic               done,
    output logic               decided,
    output logic signed [ 6:0] hypothesis,
    output logic               int_valid,
    output logic signed [ 7:0] int_cfo
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_ENTRIES = NUM_CP + 2;
  localparam int unsigned ENTRY_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned INDEX_W = $clog2(MAX_ENTRIES);
  localparam int SEARCH_RANGE = 50;
  localparam int unsigned HYPOTHESES = 2 * SEARCH_RANGE + 1;
  localparam int unsigned READ_SIDE = SEARCH_RANGE + 2;
  localparam int unsigned READS = 2 * READ_SIDE + 1;
  localparam int unsigned READ_W = $clog2(READS);
  localparam int unsigned HYP_W = $clog2(HYPOTHESES);
  localparam int unsigned VOTE_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned MIN_VOTES = 8;
  localparam int unsigned POWER_W = 2 * FFT_W;
  localparam int unsigned SUM_W = POWER_W + 1;
  localparam int unsigned LEFT_W = POWER_W + 9;
  localparam int unsigned RIGHT_W = SUM_W + 16;
  localparam bin_t BIN_LOW = BIN_W'(FFT_N - SPAN_HALF - READ_SIDE);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_READ  = 3'd1,
    ST_DRAIN = 3'd2,
    ST_MAX   = 3'd3,
    ST_NEXT  = 3'd4,
    ST_DONE  = 3'd5
  } state_e;

  typedef logic [VOTE_W-1:0] vote_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                    state;
  span_t                     span_store        [MAX_ENTRIES];
  logic        [ENTRY_W-1:0] entry_count;
  logic        [ENTRY_W-1:0] read_entry;
  logic        [ READ_W-1:0] read_offset;
  bin_t                      read_base;
  logic                      read_last;

  logic        [LATENCY-1:0] tag_valid;
  logic        [LATENCY-1:0] tag_first;
  logic                      power_valid;
  logic                      power_first;
  logic        [POWER_W-1:0] square_i;
  logic        [POWER_W-1:0] square_q;
  logic        [POWER_W-1:0] power;
  logic        [POWER_W-1:0] window            [          5];
  logic        [        2:0] window_fill;
  logic                      center_valid;
  logic        [ LEFT_W-1:0] left_side;
  logic        [  SUM_W-1:0] outer_sum;
  logic                      sum_valid;
  logic                      product_valid;
  logic        [ LEFT_W-1:0] left_product;
  logic        [RIGHT_W-1:0] right_product;
  logic                      vote_valid;
  logic                      vote_pass;
  logic        [ READ_W-1:0] drain_count;

  vote_t                     ring              [ HYPOTHESES];
  logic                      ring_turn;
  logic        [  HYP_W-1:0] scan_index;
  vote_t                     best_votes;
  logic        [  HYP_W-1:0] best_index;
  vote_t                     second_votes;
  vote_t                     below_votes;
  logic                      split_low;
  logic        [  HYP_W-1:0] chosen_index;
  logic        [  HYP_W-1:0] index_distance;

  logic                      memory_known;
  logic                      memory_decided;
  logic signed [        6:0] memory_hypothesis;
  seq_t                      memory_seq;
  logic                      result_decided;
  logic signed [        6:0] result_hypothesis;

  // ---------------------------------------------------------------------------
  // Pilot store
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || list_start) begin
      entry_count <= '0;
    end else if (entry_take && (entry_count != ENTRY_W'(MAX_ENTRIES))) begin
      entry_count <= entry_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_take && (entry_count != ENTRY_W'(MAX_ENTRIES))) begin
      span_store[entry_count[INDEX_W-1:0]] <= entry_span;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads: 105 bins around each pilot, one per clock
  // ---------------------------------------------------------------------------
  assign read_last = (read_offset == READ_W'(READS - 1));
  assign probe_req = (state == ST_READ);
  assign probe_bin = read_base + BIN_W'(read_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_entry  <= '0;
      read_offset <= '0;
    end else if (start) begin
      read_entry  <= '0;
      read_offset <= '0;
    end else if (state == ST_READ) begin
      read_offset <= read_last ? '0 : read_offset + 1'b1;
      if (read_last) begin
        read_entry <= read_entry + 1'b1;
      end
    end
  end

  always_comb begin
    read_base = BIN_W'(span_store[read_entry[INDEX_W-1:0]]) + BIN_LOW;
  end

  // ---------------------------------------------------------------------------
  // Powers and pass test against the bins two away
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      tag_valid <= '0;
      tag_first <= '0;
    end else begin
      tag_valid <= {tag_valid[LATENCY-2:0], probe_req};
      tag_first <= {tag_first[LATENCY-2:0], probe_req && (read_offset == '0)};
    end
  end

  always_ff @(posedge clk) begin
    square_i <= POWER_W'(rsp_i * rsp_i);
    square_q <= POWER_W'(rsp_q * rsp_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      power_valid <= 1'b0;
      power_first <= 1'b0;
    end else begin
      power_valid <= tag_valid[LATENCY-1];
      power_first <= tag_first[LATENCY-1];
    end
  end

  assign power = square_i + square_q;

  // The window restarts with every pilot, so the first four reads of a pilot
  // only fill it.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      window_fill  <= '0;
      center_valid <= 1'b0;
    end else begin
      center_valid <= 1'b0;
      if (power_valid) begin
        window_fill  <= power_first ? 3'd1 : ((window_fill == 3'd5) ? window_fill : window_fill + 1'b1);
        center_valid <= !power_first && (window_fill >= 3'd4);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid) begin
      window[0] <= power;
      for (int k = 1; k < 5; k++) begin
        window[k] <= window[k-1];
      end
    end
  end

  // window[2] is hypothesis m, window[0] and window[4] the bins m + 2 and m - 2
  always_ff @(posedge clk) begin
    left_side <= LEFT_W'(window[2]) << 9;
    outer_sum <= SUM_W'(window[0]) + SUM_W'(window[4]);
  end

  always_ff @(posedge clk) begin
    left_product  <= left_side;
    right_product <= RIGHT_W'(outer_sum) * RIGHT_W'(threshold);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sum_valid     <= 1'b0;
      product_valid <= 1'b0;
      vote_valid    <= 1'b0;
      vote_pass     <= 1'b0;
    end else begin
      sum_valid     <= center_valid;
      product_valid <= sum_valid;
      vote_valid    <= product_valid;
      vote_pass     <= RIGHT_W'(left_product) > right_product;
    end
  end

  // ---------------------------------------------------------------------------
  // Vote ring
  // ---------------------------------------------------------------------------

  // The head of the ring is the hypothesis of the next pass result. Each
  // result adds to the head and turns the ring by one, and every pilot turns it
  // exactly once round, so no count is ever addressed.
  assign ring_turn = vote_valid || (state == ST_MAX) || (state == ST_NEXT);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int h = 0; h < HYPOTHESES; h++) begin
        ring[h] <= '0;
      end
    end else if (ring_turn) begin
      for (int h = 0; h < HYPOTHESES - 1; h++) begin
        ring[h] <= ring[h+1];
      end
      ring[HYPOTHESES-1] <= ring[0] + VOTE_W'(vote_valid && vote_pass);
    end
  end

  // ---------------------------------------------------------------------------
  // Search control and decision scans
  // ---------------------------------------------------------------------------
  assign index_distance = (scan_index > best_index) ? scan_index - best_index
                                                    : best_index - scan_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      drain_count  <= '0;
      scan_index   <= '0;
      best_votes   <= '0;
      best_index   <= '0;
      second_votes <= '0;
      below_votes  <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state <= (entry_count == '0) ? ST_DONE : ST_READ;
          end
        end
        ST_READ: begin
          if (read_last && (read_entry == entry_count - 1'b1)) begin
            state       <= ST_DRAIN;
            drain_count <= '0;
          end
        end
        ST_DRAIN: begin
          drain_count <= drain_count + 1'b1;
          if (drain_count == READ_W'(LATENCY + 5)) begin
            state      <= ST_MAX;
            scan_index <= '0;
            best_votes <= '0;
            best_index <= '0;
          end
        end
        ST_MAX: begin
          if (ring[0] > best_votes) begin
            best_votes <= ring[0];
            best_index <= scan_index;
          end
          scan_index <= scan_index + 1'b1;
          if (scan_index == HYP_W'(HYPOTHESES - 1)) begin
            state        <= ST_NEXT;
            scan_index   <= '0;
            second_votes <= '0;
            below_votes  <= '0;
          end
        end
        ST_NEXT: begin
          if ((index_distance >= HYP_W'(2)) && (ring[0] > second_votes)) begin
            second_votes <= ring[0];
          end
          if (scan_index + 1'b1 == best_index) begin
            below_votes <= ring[0];
          end
          scan_index <= scan_index + 1'b1;
          if (scan_index == HYP_W'(HYPOTHESES - 1)) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: begin
          state <= ST_IDLE;
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // A pass without pilots leaves every count at 0, which is undecided
  assign result_decided = (best_votes >= VOTE_W'(MIN_VOTES))
                        && ({1'b0, best_votes} > {second_votes, 1'b0});
  // A peak split over two hypotheses resolves to the lower one, so half a
  // carrier gives the same answer whichever half wins the count.
  assign split_low = (best_index != '0) && ({below_votes, 1'b0} >= {1'b0, best_votes});
  assign chosen_index = split_low ? best_index - 1'b1 : best_index;

  // Modulo 2^7 the difference is exact, since it lies within -50 to 50
  assign result_hypothesis = signed'(chosen_index - HYP_W'(SEARCH_RANGE));

  assign done = (state == ST_DONE);
  assign decided = result_decided && (entry_count != '0);
  assign hypothesis = result_hypothesis;

  // ---------------------------------------------------------------------------
  // Confirmation over two consecutive symbols
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      memory_known      <= 1'b0;
      memory_decided    <= 1'b0;
      memory_hypothesis <= '0;
      memory_seq        <= '0;
      int_valid         <= 1'b0;
      int_cfo           <= '0;
    end else if (done && !int_valid) begin
      memory_known      <= 1'b1;
      memory_decided    <= decided;
      memory_hypothesis <= hypothesis;
      memory_seq        <= seq;
      if (decided && memory_known && memory_decided && (memory_hypothesis == hypothesis)
          && (seq == memory_seq + 1'b1)) begin
        int_valid <= 1'b1;
        int_cfo   <= -8'(hypothesis);
      end
    end
  end

endmodule
