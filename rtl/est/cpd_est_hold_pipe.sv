// =============================================================================
// cpd_est_hold_pipe.sv : symbol buffer, pilot history and time interpolation
// =============================================================================

module cpd_est_hold_pipe
  import cpd_pkg::*;
  import cpd_est_pkg::*;
  import cpd_est_hold_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // run settings, stable while the pipeline holds cells
    input  logic                          run_arrive,
    input  logic                          run_emit,
    input  logic                          run_two_d,
    input  logic                          run_join,
    input  logic                          run_arrive_bank,
    input  logic                          run_emit_bank,
    input  logic        [            1:0] run_arrive_lmod,
    input  logic        [            1:0] run_emit_lmod,
    input  logic        [ HOLD_POS_W-1:0] run_emit_pos,
    input  logic        [            1:0] run_ahead,
    input  logic        [      EXP_W-1:0] run_arrive_exp,
    input  logic        [      EXP_W-1:0] run_emit_exp,
    input  logic        [HOLD_ADDR_W-1:0] run_write_base,
    input  logic        [HOLD_ADDR_W-1:0] run_read_base,
    input  logic                          run_gi128,
    input  logic        [  HOLD_DX_W-1:0] run_first_phase,
    input  logic        [            1:0] run_first_comb,
    input  logic                          run_emit_gi128,
    input  logic        [  HOLD_DX_W-1:0] run_emit_first_phase,
    input  logic        [            1:0] run_emit_first_comb,
    input  phase_t                        run_cpe,
    input  woff_t                         run_woff,
    input  carrier_t                      first_carrier,
    input  carrier_t                      kmin,
    input  carrier_t                      kmax,
    input  notch_cfg_t  [  NUM_NOTCH-1:0] notch,
    // cells into the pipeline, arriving or read back by a flush
    output logic                          enable,
    input  logic                          in_valid,
    input  span_t                         in_span,
    input  fft_sample_t                   in_i,
    input  fft_sample_t                   in_q,
    input  logic                          in_sign,
    output logic                          busy,
    // emitted cells
    output logic                          push,
    output hold_cell_t                    push_data,
    input  logic                          space_next
);

  localparam int unsigned STAGES = HOLD_STAGES;
  localparam int unsigned SHIFT_W = EXP_W + 1;
  localparam int unsigned ALIGN_W = 2 * EST_W + 2;
  localparam int unsigned RAMP_W = WOFF_W + SPAN_W + 1;
  localparam int unsigned LS_W = FFT_W + LS_FRAC + 1;
  localparam int unsigned SUM_W = EST_W + 3;
  localparam int unsigned CELL_PAIR_W = 4 * FFT_W;
  localparam int unsigned LOW_W = CELL_PAIR_W - HOLD_WIDE_W;
  localparam int unsigned HIST_W = 2 * (2 * EST_W + EXP_W);
  localparam int unsigned HIST_LOW_W = HIST_W - HOLD_WIDE_W;
  localparam int unsigned HIST_ADDR_W = $clog2(HOLD_CARRIERS);
  localparam int unsigned HIST_DEPTH = 2 * HOLD_CARRIERS;
  localparam int unsigned HIST_BANK_W = $clog2(HIST_DEPTH);

  typedef struct packed {
    span_t                  span;
    fft_sample_t            i;
    fft_sample_t            q;
    logic                   sign;
    logic                   on_grid;
    logic [1:0]             comb;
    logic [HIST_ADDR_W-1:0] carrier;
    logic                   emit_grid;
    logic [1:0]             emit_comb;
    logic [HIST_ADDR_W-1:0] emit_carrier;
    logic                   live;
    logic                   pilot;
  } stage_t;

  function automatic logic carrier_live(input carrier_t low, input carrier_t high,
                                        input notch_cfg_t [NUM_NOTCH-1:0] notches,
                                        input carrier_t k);
    logic notched;
    notched = 1'b0;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (notches[n].enable && k >= notches[n].start && k <= notches[n].stop) begin
        notched = 1'b1;
      end
    end
    carrier_live = (k >= low) && (k <= high) && !notched;
  endfunction

  function automatic est_sample_t scale_pilot(input fft_sample_t value, input logic negate);
    logic signed [LS_W-1:0] product;
    logic signed [LS_W-1:0] magnitude;
    logic signed [LS_W-1:0] scaled;
    product   = LS_W'(value) * LS_W'(LS_SCALE);
    magnitude = (product < 0) ? -product : product;
    scaled    = (magnitude + LS_W'(1 << (LS_FRAC - 1))) >>> LS_FRAC;
    if ((product < 0) != negate) begin
      scaled = -scaled;
    end
    scale_pilot = EST_W'(scaled);
  endfunction

  // Weighted sum of the two pilots, j and 4 - j being 0 to 4
  function automatic logic signed [SUM_W-1:0] weigh(input est_sample_t value,
                                                    input logic [2:0] weight);
    logic signed [SUM_W-1:0] wide;
    wide = SUM_W'(value);
    weigh = (weight[2] ? wide <<< 2 : '0) + (weight[1] ? wide <<< 1 : '0) + (weight[0] ? wide : '0);
  endfunction

  // Pilot scaled by 2^shift to the emitted symbol's block exponent
  function automatic est_sample_t align(input est_sample_t value,
                                        input logic signed [SHIFT_W-1:0] shift);
    logic signed [ALIGN_W-1:0] wide;
    logic signed [ALIGN_W-1:0] half;
    logic signed [ALIGN_W-1:0] bias;
    logic        [SHIFT_W-1:0] right;
    wide = ALIGN_W'(value);
    if (shift >= 0) begin
      wide = wide <<< shift;
      if (wide > $signed(ALIGN_W'(131071))) begin
        wide = $signed(ALIGN_W'(131071));
      end else if (wide < -$signed(ALIGN_W'(131072))) begin
        wide = -$signed(ALIGN_W'(131072));
      end
    end else begin
      right = SHIFT_W'(-shift);
      half  = $signed(ALIGN_W'(1)) <<< (right - 1'b1);
      bias  = (value < 0) ? half - $signed(ALIGN_W'(1)) : half;
      wide  = (wide + bias) >>> right;
    end
    align = EST_W'(wide);
  endfunction

  // Exponent difference, limited to the range that changes the result
  function automatic logic signed [SHIFT_W-1:0] exponent_shift(input logic [EXP_W-1:0] pilot,
                                                               input logic [EXP_W-1:0] target);
    logic signed [SHIFT_W-1:0] difference;
    difference = $signed({1'b0, pilot}) - $signed({1'b0, target});
    if (difference > $signed(SHIFT_W'(EST_W))) begin
      exponent_shift = $signed(SHIFT_W'(EST_W));
    end else if (difference < -$signed(SHIFT_W'(EST_W + 1))) begin
      exponent_shift = -$signed(SHIFT_W'(EST_W + 1));
    end else begin
      exponent_shift = difference;
    end
  endfunction

  // Half away from zero as floor((x + 2 - [x < 0]) / 4), one adder
  function automatic est_sample_t round_quarter(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] bias;
    bias = (value < 0) ? $signed(SUM_W'(1)) : $signed(SUM_W'(2));
    round_quarter = EST_W'((value + bias) >>> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid;
  logic              stage_enable[STAGES];
  logic              side_enable [STAGES];

  // The space flag is registered from the FIFO's next count, in one copy for
  // the stage record and one for the other registers of each stage. A single
  // flag would steer about 1,500 registers. The copies are equal at every
  // clock and interchangeable.
  for (genvar p = 0; p < STAGES; p++) begin : g_enable
    logic stage_copy;
    logic side_copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_copy <= 1'b1;
        side_copy  <= 1'b1;
      end else begin
        stage_copy <= space_next;
        side_copy  <= space_next;
      end
    end

    assign stage_enable[p] = stage_copy;
    assign side_enable[p]  = side_copy;
  end

  assign enable = side_enable[0];
  assign busy   = |valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (side_enable[0]) begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Input: grid carrier counters
  // ---------------------------------------------------------------------------
  // The arriving and the emitted symbol each count carriers on their own grid,
  // because a flushed symbol can leave on the arrival of a symbol with the
  // other guard. Both grids are multiples of 12 absolute carriers.
  logic [HOLD_DX_W-1:0] arrive_phase;
  logic [1:0] arrive_comb;
  logic [HIST_ADDR_W-1:0] arrive_carrier;
  logic [HOLD_DX_W-1:0] emit_phase;
  logic [1:0] emit_comb;
  logic [HIST_ADDR_W-1:0] emit_carrier;

  cpd_est_hold_count u_count_arrive (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (side_enable[0] && in_valid),
      .gi128      (run_gi128),
      .first_phase(run_first_phase),
      .first_comb (run_first_comb),
      .span       (in_span),
      .phase      (arrive_phase),
      .comb       (arrive_comb),
      .carrier    (arrive_carrier)
  );

  cpd_est_hold_count u_count_emit (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (side_enable[0] && in_valid),
      .gi128      (run_emit_gi128),
      .first_phase(run_emit_first_phase),
      .first_comb (run_emit_first_comb),
      .span       (in_span),
      .phase      (emit_phase),
      .comb       (emit_comb),
      .carrier    (emit_carrier)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: capture, carrier and window-offset ramp
  // ---------------------------------------------------------------------------
  stage_t               pipe       [STAGES];
  carrier_t             s0_carrier;
  logic     [BIN_W-1:0] s0_ramp;

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      pipe[0].span         <= in_span;
      pipe[0].i            <= in_i;
      pipe[0].q            <= in_q;
      pipe[0].sign         <= in_sign;
      pipe[0].on_grid      <= arrive_phase == '0;
      pipe[0].comb         <= arrive_comb;
      pipe[0].carrier      <= arrive_carrier;
      pipe[0].emit_grid    <= emit_phase == '0;
      pipe[0].emit_comb    <= emit_comb;
      pipe[0].emit_carrier <= emit_carrier;
      pipe[0].live         <= 1'b0;
      pipe[0].pilot        <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (side_enable[0]) begin
      s0_carrier <= first_carrier + CARRIER_W'(in_span);
      s0_ramp    <= BIN_W'(RAMP_W'(run_woff) * (RAMP_W'(in_span) - RAMP_W'(SPAN_CENTRE)));
    end
  end

  // Stage 1: live carriers and arriving pilots
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      pipe[1] <= pipe[0];
      pipe[1].live <= carrier_live(kmin, kmax, notch, s0_carrier);
      pipe[1].pilot <= run_arrive && pipe[0].on_grid && (pipe[0].comb == run_arrive_lmod) &&
                       carrier_live(
          kmin, kmax, notch, s0_carrier
      );
    end
  end

  for (genvar p = 2; p < STAGES; p++) begin : g_stage
    always_ff @(posedge clk) begin
      if (stage_enable[p]) begin
        pipe[p] <= pipe[p-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: derotation by the arriving symbol's CPE and ramp
  // ---------------------------------------------------------------------------
  phase_t      s1_phase;
  est_sample_t derotated_i;
  est_sample_t derotated_q;

  always_ff @(posedge clk) begin
    if (side_enable[1]) begin
      s1_phase <= phase_t'(-(run_cpe + phase_t'({s0_ramp, 4'd0})));
    end
  end

  cpd_est_rotator u_derotate (
      .clk  (clk),
      .en   (side_enable[2]),
      .in_i (pipe[1].i),
      .in_q (pipe[1].q),
      .phase(s1_phase),
      .out_i(derotated_i),
      .out_q(derotated_q)
  );

  // ---------------------------------------------------------------------------
  // Pilot history, two banks
  // ---------------------------------------------------------------------------
  // Each grid carrier is read at stage 3 in the emitted symbol's bank and at
  // stage 4 in the current bank, and written at stage 6. Grid carriers are at
  // least 12 cells apart, so the three accesses of two carriers never meet.
  complex_t                   s6_ls;
  complex_t                   s6_latest;
  logic     [      EXP_W-1:0] s6_latest_exp;
  complex_t                   s5_emit_latest;
  complex_t                   s5_emit_previous;
  logic     [      EXP_W-1:0] s5_emit_latest_exp;
  logic     [      EXP_W-1:0] s5_emit_previous_exp;
  complex_t                   s6_emit_latest;
  complex_t                   s6_emit_previous;
  logic     [      EXP_W-1:0] s6_emit_latest_exp;
  logic     [      EXP_W-1:0] s6_emit_previous_exp;
  logic                       emit_read;
  logic                       hist_read;
  logic                       hist_write;
  logic     [HIST_BANK_W-1:0] emit_base;
  logic     [HIST_BANK_W-1:0] arrive_base;
  logic     [HIST_BANK_W-1:0] hist_addr;
  logic     [     HIST_W-1:0] hist_wdata;
  logic     [     HIST_W-1:0] hist_rdata;

  assign emit_base   = run_emit_bank ? HIST_BANK_W'(HOLD_CARRIERS) : '0;
  assign arrive_base = run_arrive_bank ? HIST_BANK_W'(HOLD_CARRIERS) : '0;
  assign emit_read   = side_enable[3] && valid[3] && pipe[3].emit_grid;
  assign hist_read   = side_enable[4] && valid[4] && pipe[4].on_grid;
  assign hist_write  = side_enable[5] && valid[6] && pipe[6].pilot;
  assign hist_wdata  = {s6_ls, run_arrive_exp, s6_latest, s6_latest_exp};

  always_comb begin
    if (hist_write) begin
      hist_addr = arrive_base + HIST_BANK_W'(pipe[6].carrier);
    end else if (hist_read) begin
      hist_addr = arrive_base + HIST_BANK_W'(pipe[4].carrier);
    end else begin
      hist_addr = emit_base + HIST_BANK_W'(pipe[3].emit_carrier);
    end
  end

  cpd_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HOLD_WIDE_W)
  ) u_history_wide (
      .clk  (clk),
      .en   (emit_read || hist_read || hist_write),
      .we   (hist_write),
      .addr (hist_addr),
      .wdata(hist_wdata[HIST_W-1-:HOLD_WIDE_W]),
      .rdata(hist_rdata[HIST_W-1-:HOLD_WIDE_W])
  );

  cpd_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HIST_LOW_W)
  ) u_history_low (
      .clk  (clk),
      .en   (emit_read || hist_read || hist_write),
      .we   (hist_write),
      .addr (hist_addr),
      .wdata(hist_wdata[HIST_LOW_W-1:0]),
      .rdata(hist_rdata[HIST_LOW_W-1:0])
  );

  // Emitted symbol's pilots, captured as the stage 4 read is issued
  always_ff @(posedge clk) begin
    if (side_enable[5]) begin
      {s5_emit_latest, s5_emit_latest_exp, s5_emit_previous, s5_emit_previous_exp} <= hist_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (side_enable[6]) begin
      s6_ls.i <= scale_pilot(derotated_i, pipe[5].sign);
      s6_ls.q <= scale_pilot(derotated_q, pipe[5].sign);
      {s6_latest, s6_latest_exp} <= hist_rdata[HIST_W-1-:(2*EST_W+EXP_W)];
      s6_emit_latest <= s5_emit_latest;
      s6_emit_latest_exp <= s5_emit_latest_exp;
      s6_emit_previous <= s5_emit_previous;
      s6_emit_previous_exp <= s5_emit_previous_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol buffer, word read at the even cell and written at the odd cell
  // ---------------------------------------------------------------------------
  logic                          buffer_read;
  logic                          buffer_write;
  logic        [HOLD_ADDR_W-1:0] buffer_addr;
  logic        [CELL_PAIR_W-1:0] buffer_wdata;
  logic        [CELL_PAIR_W-1:0] buffer_rdata;
  logic        [CELL_PAIR_W-1:0] old_pair;
  fft_sample_t                   even_i;
  fft_sample_t                   even_q;

  assign buffer_read = side_enable[5] && valid[6] && run_emit && !pipe[6].span[0];
  assign buffer_write = side_enable[5] && valid[6] && run_arrive && pipe[6].span[0];
  assign buffer_addr = (buffer_write ? run_write_base : run_read_base) +
                       HOLD_ADDR_W'(pipe[6].span[SPAN_W-1:1]);
  assign buffer_wdata = {pipe[6].i, pipe[6].q, even_i, even_q};

  always_ff @(posedge clk) begin
    if (side_enable[3] && !pipe[6].span[0]) begin
      even_i <= pipe[6].i;
      even_q <= pipe[6].q;
    end
  end

  cpd_ram_sp #(
      .DEPTH(HOLD_WORDS),
      .WIDTH(HOLD_WIDE_W)
  ) u_buffer_wide (
      .clk  (clk),
      .en   (buffer_read || buffer_write),
      .we   (buffer_write),
      .addr (buffer_addr),
      .wdata(buffer_wdata[CELL_PAIR_W-1-:HOLD_WIDE_W]),
      .rdata(buffer_rdata[CELL_PAIR_W-1-:HOLD_WIDE_W])
  );

  cpd_ram_sp #(
      .DEPTH(HOLD_WORDS),
      .WIDTH(LOW_W)
  ) u_buffer_low (
      .clk  (clk),
      .en   (buffer_read || buffer_write),
      .we   (buffer_write),
      .addr (buffer_addr),
      .wdata(buffer_wdata[LOW_W-1:0]),
      .rdata(buffer_rdata[LOW_W-1:0])
  );

  always_ff @(posedge clk) begin
    if (side_enable[4] && valid[7] && !pipe[7].span[0]) begin
      old_pair <= buffer_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: choice of the later and earlier pilots
  // ---------------------------------------------------------------------------
  // The later pilot comes from the arriving cell on its own comb when the
  // emitted symbol shares its timeline, and from the history otherwise. Without a later pilot the newest one in the history is
  // the earlier pilot.
  logic        [        1:0] offset;
  logic                      later_valid;
  logic                      earlier_valid;
  complex_t                  later;
  complex_t                  earlier;
  logic        [  EXP_W-1:0] later_exp;
  logic        [  EXP_W-1:0] earlier_exp;
  complex_t                  s7_later;
  complex_t                  s7_earlier;
  logic signed [SHIFT_W-1:0] s7_later_shift;
  logic signed [SHIFT_W-1:0] s7_earlier_shift;
  logic        [        1:0] s7_offset;
  logic                      s7_both;
  logic                      s7_pilot_valid;

  assign offset        = pipe[6].emit_comb - run_emit_lmod;
  assign later_valid   = offset <= run_ahead;
  assign earlier_valid = (run_emit_pos + HOLD_POS_W'(offset)) >= HOLD_POS_W'(DY);

  always_comb begin
    if (run_join && pipe[6].pilot) begin
      later       = s6_ls;
      later_exp   = run_arrive_exp;
      earlier     = s6_emit_latest;
      earlier_exp = s6_emit_latest_exp;
    end else if (later_valid) begin
      later       = s6_emit_latest;
      later_exp   = s6_emit_latest_exp;
      earlier     = s6_emit_previous;
      earlier_exp = s6_emit_previous_exp;
    end else begin
      later       = s6_emit_latest;
      later_exp   = s6_emit_latest_exp;
      earlier     = s6_emit_latest;
      earlier_exp = s6_emit_latest_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (side_enable[7]) begin
      s7_later         <= later;
      s7_earlier       <= earlier;
      s7_later_shift   <= exponent_shift(later_exp, run_emit_exp);
      s7_earlier_shift <= exponent_shift(earlier_exp, run_emit_exp);
      s7_offset        <= offset;
      s7_both          <= later_valid && earlier_valid;
      s7_pilot_valid   <= run_two_d && pipe[6].emit_grid && pipe[6].live;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: exponent alignment
  // ---------------------------------------------------------------------------
  complex_t          s8_later;
  complex_t          s8_earlier;
  logic        [1:0] s8_offset;
  logic              s8_both;
  logic              s8_pilot_valid;
  fft_sample_t       s8_i;
  fft_sample_t       s8_q;

  always_ff @(posedge clk) begin
    if (side_enable[8]) begin
      s8_later.i     <= align(s7_later.i, s7_later_shift);
      s8_later.q     <= align(s7_later.q, s7_later_shift);
      s8_earlier.i   <= align(s7_earlier.i, s7_earlier_shift);
      s8_earlier.q   <= align(s7_earlier.q, s7_earlier_shift);
      s8_offset      <= s7_offset;
      s8_both        <= s7_both;
      s8_pilot_valid <= s7_pilot_valid;
    end
  end

  // Emitted cell from the word read at the even cell
  assign s8_i = pipe[8].span[0] ? old_pair[CELL_PAIR_W-1-:FFT_W] : old_pair[2*FFT_W-1-:FFT_W];
  assign s8_q = pipe[8].span[0] ? old_pair[CELL_PAIR_W-FFT_W-1-:FFT_W] : old_pair[FFT_W-1:0];

  // ---------------------------------------------------------------------------
  // Stage 9: weighted sum
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] s9_sum_i;
  logic signed [SUM_W-1:0] s9_sum_q;
  complex_t                s9_alone;
  logic                    s9_both;
  logic                    s9_pilot_valid;
  fft_sample_t             s9_i;
  fft_sample_t             s9_q;

  always_ff @(posedge clk) begin
    if (side_enable[9]) begin
      s9_sum_i <= weigh(s8_earlier.i, 3'(s8_offset)) + weigh(s8_later.i, 3'(DY) - 3'(s8_offset));
      s9_sum_q <= weigh(s8_earlier.q, 3'(s8_offset)) + weigh(s8_later.q, 3'(DY) - 3'(s8_offset));
      s9_alone <= s8_later;
      s9_both <= s8_both;
      s9_pilot_valid <= s8_pilot_valid;
      s9_i <= s8_i;
      s9_q <= s8_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: rounding
  // ---------------------------------------------------------------------------
  hold_cell_t s10_cell;

  always_ff @(posedge clk) begin
    if (side_enable[10]) begin
      s10_cell.i           <= s9_i;
      s10_cell.q           <= s9_q;
      s10_cell.span        <= pipe[9].span;
      s10_cell.pilot_valid <= s9_pilot_valid;
      s10_cell.pilot_i     <= s9_both ? round_quarter(s9_sum_i) : s9_alone.i;
      s10_cell.pilot_q     <= s9_both ? round_quarter(s9_sum_q) : s9_alone.q;
    end
  end

  assign push = side_enable[10] && valid[STAGES-1] && run_emit;
  assign push_data = s10_cell;

endmodule
