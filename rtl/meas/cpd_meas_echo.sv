// =============================================================================
// cpd_meas_echo.sv : echo profile, main path, echoes and delay spread
// =============================================================================

module cpd_meas_echo
  import cpd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic        [      2:0] average_log2,
    input  logic        [      7:0] threshold,      // quarter dB
    input  logic        [     15:0] bin_width,      // 1/256 elementary sample
    // CIR bins
    input  logic                    cir_valid,
    output logic                    cir_ready,
    input  fft_sample_t             cir_i,
    input  fft_sample_t             cir_q,
    input  logic        [      9:0] cir_bin,
    input  logic                    cir_last,
    input  logic        [EXP_W-1:0] cir_exponent,
    input  logic                    cir_abort,
    // window reads, which hold the unit for the clock
    input  logic                    profile_read,
    input  logic        [      9:0] read_addr,
    output logic        [     31:0] profile_rdata,
    output logic                    profile_ready,
    // results
    output logic        [      9:0] main_bin,
    output logic        [     15:0] main_level,
    output echo_peak_t  [      2:0] echo,
    output logic        [      3:0] updates,
    output logic        [     11:0] delay_spread,
    output logic                    evaluating,
    output logic                    accumulating
);

  localparam int unsigned BINS = 1024;
  localparam int unsigned SUM_ADDR_W = 11;  // two banks of 1024 sums
  localparam int unsigned DELTA_W = 6;
  localparam int unsigned WIDE_W = 80;
  localparam int unsigned EXPONENT_DB = 602;  // dB(512), the level of one exponent step
  localparam int unsigned PROFILE_BIN_W = 10;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SQUARE_W = 2 * FFT_W;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned ENTRY_W = 11;
  localparam int unsigned LAST_ENTRY = BINS + 1;  // main path, bins 0 to 1023, flush
  localparam int unsigned DB_SCALE = 19266;
  localparam int unsigned DB_FRAC = 14;
  localparam int unsigned THRESHOLD_SCALE = 21771;  // 0.25 dB in 1/256 octave * 2^10
  localparam int unsigned FINISH_CLOCKS = 10;
  localparam int unsigned PEAKS = 3;

  typedef logic [PROFILE_BIN_W-1:0] bin_index_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [PROFILE_BIN_W-1:0] delay_t;
  typedef logic signed [SQUARE_W:0] wide_t;

  typedef enum logic [1:0] {
    ENTRY_MAIN  = 2'd0,
    ENTRY_BIN   = 2'd1,
    ENTRY_FLUSH = 2'd2
  } entry_e;

  typedef struct packed {
    entry_e     kind;
    bin_index_t bin;
    power_t     power;
  } entry_tag_t;

  typedef struct packed {
    logic               valid;
    power_t             power;
    delay_t             delay;
    logic signed [15:0] level;
  } peak_t;

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  logic             go;
  logic             slot_q;
  logic             take;
  logic             in_block_q;
  logic [      6:0] block_q;
  logic             skip_next_q;
  logic             bank_q;
  logic [EXP_W-1:0] reference_q;
  logic             block_skip_q;
  logic             block_first_q;
  logic             block_last_q;
  logic             block_skip;
  logic             block_first;
  logic             block_last;
  logic [EXP_W-1:0] reference;
  logic [      6:0] period_blocks;

  assign go            = !profile_read;
  assign cir_ready     = rst_n && go && !slot_q;
  assign take          = cir_valid && cir_ready;
  assign period_blocks = 7'd1 << average_log2;

  always_comb begin
    block_skip  = block_skip_q;
    block_first = block_first_q;
    block_last  = block_last_q;
    if (!in_block_q) begin
      block_skip  = skip_next_q;
      block_first = (block_q == '0);
      block_last  = (block_q == period_blocks - 7'd1);
    end
  end

  // The first block of a period sets the exponent that the other blocks are aligned to
  assign reference = (block_first && !in_block_q) ? cir_exponent : reference_q;

  // An abandoned stream ends its block without counting it. Its pulse can fall in a clock
  // held by a window read, so it is taken in every clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q        <= 1'b0;
      in_block_q    <= 1'b0;
      block_q       <= '0;
      skip_next_q   <= 1'b0;
      bank_q        <= 1'b0;
      reference_q   <= '0;
      block_skip_q  <= 1'b0;
      block_first_q <= 1'b0;
      block_last_q  <= 1'b0;
    end else begin
      if (go) begin
        slot_q <= !slot_q;
      end
      if (cir_abort) begin
        in_block_q <= 1'b0;
      end else if (take) begin
        in_block_q    <= !cir_last;
        block_skip_q  <= block_skip;
        block_first_q <= block_first;
        block_last_q  <= block_last;
        if (!block_skip) begin
          reference_q <= reference;
        end
        if (cir_last) begin
          if (block_skip) begin
            skip_next_q <= 1'b0;
          end else begin
            bank_q <= !bank_q;
            if (block_last) begin
              block_q     <= '0;
              skip_next_q <= 1'b1;
            end else begin
              block_q <= block_q + 7'd1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulation, reads in even slots and writes in odd slots
  // ---------------------------------------------------------------------------
  typedef logic signed [DELTA_W-1:0] delta_t;

  logic                       accept_valid_q;
  bin_index_t                 accept_bin_q;
  fft_sample_t                accept_i_q;
  fft_sample_t                accept_q_q;
  delta_t                     accept_delta_q;
  logic                       accept_first_q;
  logic                       accept_last_q;
  logic                       accept_end_q;
  logic                       accept_bank_q;
  logic                       square_valid_q;
  bin_index_t                 square_bin_q;
  logic        [SQUARE_W-1:0] square_i_q;
  logic        [SQUARE_W-1:0] square_q_q;
  logic        [   SUM_W-1:0] square_sum_q;
  delta_t                     square_delta_q;
  logic                       square_first_q;
  logic                       square_last_q;
  logic                       square_end_q;
  logic                       square_bank_q;
  logic                       raw_valid_q;
  bin_index_t                 raw_bin_q;
  power_t                     raw_q;
  logic        [   SUM_W-1:0] raw_sum_q;
  delta_t                     raw_delta_q;
  logic                       raw_first_q;
  logic                       raw_last_q;
  logic                       raw_end_q;
  logic                       raw_bank_q;
  logic                       aligned_valid_q;
  bin_index_t                 aligned_bin_q;
  power_t                     aligned_q;
  logic        [   SUM_W-1:0] aligned_sum_q;
  logic                       aligned_first_q;
  logic                       aligned_last_q;
  logic                       aligned_end_q;
  logic                       aligned_bank_q;
  logic                       write_valid_q;
  bin_index_t                 write_bin_q;
  logic        [   SUM_W-1:0] write_sum_q;
  power_t                     write_average_q;
  logic                       write_last_q;
  logic                       write_end_q;
  logic                       write_bank_q;
  logic        [   SUM_W-1:0] sum_rdata;
  logic        [  WIDE_W-1:0] raised;
  power_t                     aligned;
  logic        [   SUM_W-1:0] bin_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_valid_q  <= 1'b0;
      square_valid_q  <= 1'b0;
      raw_valid_q     <= 1'b0;
      aligned_valid_q <= 1'b0;
      write_valid_q   <= 1'b0;
    end else if (go) begin
      accept_valid_q  <= take && !block_skip;
      square_valid_q  <= accept_valid_q;
      raw_valid_q     <= square_valid_q;
      aligned_valid_q <= raw_valid_q;
      write_valid_q   <= aligned_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      accept_bin_q    <= cir_bin;
      accept_i_q      <= cir_i;
      accept_q_q      <= cir_q;
      accept_delta_q  <= delta_t'(cir_exponent) - delta_t'(reference);
      accept_first_q  <= block_first;
      accept_last_q   <= block_last;
      accept_end_q    <= block_last && cir_last;
      accept_bank_q   <= !bank_q;

      square_bin_q    <= accept_bin_q;
      square_i_q      <= SQUARE_W'(wide_t'(accept_i_q) * wide_t'(accept_i_q));
      square_q_q      <= SQUARE_W'(wide_t'(accept_q_q) * wide_t'(accept_q_q));
      square_sum_q    <= sum_rdata;
      square_delta_q  <= accept_delta_q;
      square_first_q  <= accept_first_q;
      square_last_q   <= accept_last_q;
      square_end_q    <= accept_end_q;
      square_bank_q   <= accept_bank_q;

      raw_bin_q       <= square_bin_q;
      raw_q           <= POWER_W'((SQUARE_W + 1)'(square_i_q) + (SQUARE_W + 1)'(square_q_q) >> 4);
      raw_sum_q       <= square_sum_q;
      raw_delta_q     <= square_delta_q;
      raw_first_q     <= square_first_q;
      raw_last_q      <= square_last_q;
      raw_end_q       <= square_end_q;
      raw_bank_q      <= square_bank_q;

      aligned_bin_q   <= raw_bin_q;
      aligned_q       <= aligned;
      aligned_sum_q   <= raw_sum_q;
      aligned_first_q <= raw_first_q;
      aligned_last_q  <= raw_last_q;
      aligned_end_q   <= raw_end_q;
      aligned_bank_q  <= raw_bank_q;

      write_bin_q     <= aligned_bin_q;
      write_sum_q     <= bin_sum;
      write_average_q <= POWER_W'(bin_sum >> average_log2);
      write_last_q    <= aligned_last_q;
      write_end_q     <= aligned_end_q;
      write_bank_q    <= aligned_bank_q;
    end
  end

  // Power at the period's exponent, 4^delta, saturated
  assign raised = WIDE_W'(raw_q) << (2 * raw_delta_q);
  always_comb begin
    if (raw_delta_q < 0) begin
      aligned = raw_q >> (-2 * raw_delta_q);
    end else if (raised[WIDE_W-1:POWER_W] != '0) begin
      aligned = '1;
    end else begin
      aligned = raised[POWER_W-1:0];
    end
  end

  assign bin_sum = (aligned_first_q ? '0 : aligned_sum_q) + SUM_W'(aligned_q);

  // ---------------------------------------------------------------------------
  // Sum RAM, one bank read and the other written
  // ---------------------------------------------------------------------------
  logic                  sum_en;
  logic                  sum_we;
  logic [SUM_ADDR_W-1:0] sum_addr;
  logic                  scan_read;
  logic                  scan_bank_q;
  logic [   ENTRY_W-1:0] entry_q;

  always_comb begin
    sum_en   = 1'b0;
    sum_we   = 1'b0;
    sum_addr = '0;
    if (go && write_valid_q) begin
      sum_en   = 1'b1;
      sum_we   = 1'b1;
      sum_addr = {write_bank_q, write_bin_q};
    end else if (take && !block_skip && !block_first) begin
      sum_en   = 1'b1;
      sum_addr = {bank_q, cir_bin};
    end else if (scan_read) begin
      sum_en   = 1'b1;
      sum_addr = {scan_bank_q, PROFILE_BIN_W'(entry_q - 1'b1)};
    end
  end

  cpd_ram_sp #(
      .DEPTH(2 * BINS),
      .WIDTH(SUM_W)
  ) u_sum_ram (
      .clk  (clk),
      .en   (sum_en),
      .we   (sum_we),
      .addr (sum_addr),
      .wdata(write_sum_q),
      .rdata(sum_rdata)
  );

  assign accumulating = accept_valid_q || square_valid_q || raw_valid_q || aligned_valid_q
                      || write_valid_q;

  // ---------------------------------------------------------------------------
  // Main path of the last block
  // ---------------------------------------------------------------------------
  power_t     main_power_q;
  bin_index_t main_bin_q;

  always_ff @(posedge clk) begin
    if (go && write_valid_q && write_last_q) begin
      if (write_bin_q == '0 || write_average_q > main_power_q) begin
        main_power_q <= write_average_q;
        main_bin_q   <= write_bin_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluation scan
  // ---------------------------------------------------------------------------
  logic                   scanning_q;
  logic                   value_valid_q;
  entry_tag_t             value_tag_q;
  logic       [      3:0] finish_q;
  logic                   finishing_q;
  logic                   finish;
  logic       [EXP_W-1:0] main_exponent_q;
  logic                   scan_start;

  assign scan_start = go && write_valid_q && write_end_q;
  assign scan_read  = go && scanning_q && (entry_q != '0) && (entry_q != ENTRY_W'(LAST_ENTRY));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning_q  <= 1'b0;
      entry_q     <= '0;
      finishing_q <= 1'b0;
      finish_q    <= '0;
      scan_bank_q <= 1'b0;
    end else begin
      if (scan_start) begin
        scanning_q  <= 1'b1;
        entry_q     <= '0;
        scan_bank_q <= write_bank_q;
      end else if (go && scanning_q) begin
        entry_q <= entry_q + 1'b1;
        if (entry_q == ENTRY_W'(LAST_ENTRY)) begin
          scanning_q  <= 1'b0;
          finishing_q <= 1'b1;
          finish_q    <= 4'(FINISH_CLOCKS);
        end
      end else if (go && finishing_q) begin
        finish_q <= finish_q - 4'd1;
        if (finish_q == 4'd1) begin
          finishing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start) begin
      main_exponent_q <= reference_q;
    end
  end

  assign finish     = go && finishing_q && (finish_q == 4'd1);
  assign evaluating = scanning_q || finishing_q;

  logic       entry_valid_q;
  entry_e     entry_kind_q;
  bin_index_t entry_bin_q;
  power_t     scan_power;
  logic       profile_write;

  // The sum RAM is not read by anything else during the scan, so its read data holds
  assign scan_power = POWER_W'(sum_rdata >> average_log2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      value_valid_q <= 1'b0;
    end else if (go) begin
      entry_valid_q <= scanning_q;
      value_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      if (entry_q == '0) begin
        entry_kind_q <= ENTRY_MAIN;
      end else if (entry_q == ENTRY_W'(LAST_ENTRY)) begin
        entry_kind_q <= ENTRY_FLUSH;
      end else begin
        entry_kind_q <= ENTRY_BIN;
      end
      entry_bin_q <= PROFILE_BIN_W'(entry_q - 1'b1);
      value_tag_q.kind <= entry_kind_q;
      value_tag_q.bin <= entry_bin_q;
      unique case (entry_kind_q)
        ENTRY_MAIN: value_tag_q.power <= main_power_q;
        ENTRY_BIN:  value_tag_q.power <= scan_power;
        default:    value_tag_q.power <= '0;
      endcase
    end
  end

  assign profile_write = go && entry_valid_q && (entry_kind_q == ENTRY_BIN);

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  logic                   level_valid;
  logic                   level_zero;
  logic       [LOG_W-1:0] level_log;
  entry_tag_t             level_tag;

  cpd_meas_log #(
      .WIDTH(POWER_W),
      .TAG_W($bits(entry_tag_t))
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (go),
      .in_valid (value_valid_q),
      .value    (value_tag_q.power),
      .in_tag   (value_tag_q),
      .out_valid(level_valid),
      .out_zero (level_zero),
      .out_log  (level_log),
      .out_tag  (level_tag)
  );

  logic                    decibel_valid_q;
  logic                    decibel_zero_q;
  logic       [ LOG_W-1:0] decibel_log_q;
  logic       [      15:0] decibel_q;
  entry_tag_t              decibel_tag_q;
  logic       [LOG_W+15:0] product;

  assign product = (LOG_W + 16)'(level_log) * (LOG_W + 16)'(DB_SCALE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decibel_valid_q <= 1'b0;
    end else if (go) begin
      decibel_valid_q <= level_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      decibel_zero_q <= level_zero;
      decibel_log_q  <= level_log;
      decibel_q      <= 16'((product + (LOG_W + 16)'(2 ** (DB_FRAC - 1))) >> DB_FRAC);
      decibel_tag_q  <= level_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Spread and peaks
  // ---------------------------------------------------------------------------
  logic   [LOG_W-1:0] limit_q;
  logic   [LOG_W-1:0] main_log_q;
  logic   [     15:0] main_decibel_q;
  delay_t             delay;
  logic               above;
  delay_t             earliest_q;
  delay_t             latest_q;
  peak_t              previous_q;
  power_t             before_q;
  logic               candidate;
  peak_t              top_q          [PEAKS];

  always_ff @(posedge clk) begin
    limit_q <= LOG_W'((24'(threshold) * 24'(THRESHOLD_SCALE) + 24'd512) >> 10);
  end

  assign delay = delay_t'(decibel_tag_q.bin - main_bin_q);
  assign above = !decibel_zero_q && (decibel_log_q + limit_q >= main_log_q);
  assign candidate = previous_q.valid && (previous_q.power > before_q)
                   && (previous_q.power >= decibel_tag_q.power);

  always_ff @(posedge clk) begin
    if (go && decibel_valid_q) begin
      if (decibel_tag_q.kind == ENTRY_MAIN) begin
        main_log_q     <= decibel_log_q;
        main_decibel_q <= decibel_zero_q ? '0 : decibel_q;
        earliest_q     <= '0;
        latest_q       <= '0;
        previous_q     <= '0;
        before_q       <= '0;
        for (int k = 0; k < PEAKS; k++) begin
          top_q[k] <= '0;
        end
      end else begin
        if (decibel_tag_q.kind == ENTRY_BIN && above) begin
          if (delay < earliest_q) begin
            earliest_q <= delay;
          end
          if (delay > latest_q) begin
            latest_q <= delay;
          end
        end

        // bin b - 1 is judged once bin b is known
        before_q <= previous_q.power;
        previous_q <= '{
            valid: (decibel_tag_q.kind == ENTRY_BIN) && (decibel_tag_q.bin != main_bin_q),
            power: decibel_tag_q.power,
            delay: delay,
            level: 16'(decibel_q - main_decibel_q)
        };
        if (candidate) begin
          if (!top_q[0].valid || previous_q.power > top_q[0].power) begin
            top_q[0] <= previous_q;
            top_q[1] <= top_q[0];
            top_q[2] <= top_q[1];
          end else if (!top_q[1].valid || previous_q.power > top_q[1].power) begin
            top_q[1] <= previous_q;
            top_q[2] <= top_q[1];
          end else if (!top_q[2].valid || previous_q.power > top_q[2].power) begin
            top_q[2] <= previous_q;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  typedef logic [PROFILE_BIN_W+16:0] scaled_t;

  logic    [PROFILE_BIN_W:0] spread;
  scaled_t                   spread_scaled;

  assign spread = (PROFILE_BIN_W + 1)'(signed'(latest_q))
                - (PROFILE_BIN_W + 1)'(signed'(earliest_q));
  assign spread_scaled = (scaled_t'(spread) * scaled_t'(bin_width) + scaled_t'(128)) >> 8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_bin      <= '0;
      main_level    <= '0;
      echo          <= '0;
      updates       <= '0;
      delay_spread  <= '0;
      profile_ready <= 1'b0;
    end else begin
      if (finish) begin
        profile_ready <= 1'b1;
        main_bin <= main_bin_q;
        main_level <= (main_decibel_q == '0) ? '0
                    : main_decibel_q + 16'(main_exponent_q) * 16'(EXPONENT_DB);
        updates <= updates + 4'd1;
        delay_spread <= (spread_scaled > scaled_t'(4095)) ? 12'd4095 : 12'(spread_scaled);
        for (int k = 0; k < PEAKS; k++) begin
          echo[k] <= '{
              delay: top_q[k].valid ? top_q[k].delay : '0,
              valid: top_q[k].valid,
              level: top_q[k].valid ? top_q[k].level : '0
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Profile RAM, window reads first
  // ---------------------------------------------------------------------------

  cpd_ram_sp #(
      .DEPTH(BINS),
      .WIDTH(POWER_W)
  ) u_profile_ram (
      .clk  (clk),
      .en   (profile_read || profile_write),
      .we   (!profile_read),
      .addr (profile_read ? read_addr : entry_bin_q),
      .wdata(scan_power),
      .rdata(profile_rdata)
  );

endmodule
