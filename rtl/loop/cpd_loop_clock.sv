// =============================================================================
// cpd_loop_clock.sv : clock loop drift state, walk, slips and jumps
// =============================================================================

module cpd_loop_clock
  import cpd_pkg::*;
  import cpd_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and sequence
    input logic                    closed,
    input logic                    bw6,
    input logic                    next_gi128,
    input logic                    clock_lock,
    input logic                    start,

    // Snapshot of the pass
    input logic      run_update,
    input logic      run_reference,
    input logic      run_slope,
    input seq_t      run_seq,
    input phase_t    run_cpe,
    input phase_t    run_raw_cpe,
    input phase_t    run_slope_value,
    input phase_t    run_frame_slope,
    input logic      run_drift_valid,
    input phase_t    run_drift,
    input woff_t     run_woff,
    input coarse_a_t run_coarse_a,
    input coarse_b_t run_coarse_b,

    // Drift state
    output logic                              have_reference,
    output logic                              run_inside,
    output logic signed [          RHO_W-1:0] rate,
    output logic signed [        ERROR_W-1:0] window_error,
    output logic                              clock_update,
    output logic                              fast_clock_update,
    output logic                              clock_hold,
    output logic                              clock_wait,
    output logic                              jump_update,
    output logic                              settle_update,
    output logic                              pull_in_update,
    output logic signed [RHO_W+FAST_GAIN_W:0] fast_clock_term,
    output logic                              step_taken,

    // Slips and position steps
    output logic                         slip_request,
    output logic                         slip_request_late,
    output logic        [SLIP_CNT_W-1:0] slip_request_count,
    output logic                         step_request,
    output logic signed [    STEP_W-1:0] jump_value,

    // Window offset of the last slope update, the frame of the next pass
    output woff_t  frame_woff,
    output phase_t frame_phase,
    output logic   frame_load_ahead,
    output logic   frame_load
);

  typedef logic signed [TAU_W-1:0] tau_t;
  typedef logic signed [RHO_W-1:0] rho_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  localparam logic signed [TAU_W:0] TAU_MAX = (TAU_W + 1)'(2 ** (TAU_W - 1) - 1);
  localparam logic signed [TAU_W:0] TAU_MIN = -TAU_MAX - 1'sb1;

  // The last stage belongs to the post
  localparam int unsigned CLOCK_STAGES = TRACK_STAGES - 1;

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  logic [CLOCK_STAGES-1:0] stage;

  // The loop keeps its own copy of the stages, apart from the carrier's,
  // to split the enable fanout.
  (* keep *) always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[CLOCK_STAGES-2:0], start};
    end
  end

  // ---------------------------------------------------------------------------
  // Walk towards the signal before the reference
  // ---------------------------------------------------------------------------
  localparam int unsigned WALK_W = COARSE_A_W + 4;

  typedef logic signed [WALK_W-1:0] walk_t;
  typedef logic signed [SLIP_CNT_W:0] walk_count_t;

  logic                       walk_seen;
  seq_t                       walk_seq;
  walk_count_t                walk_count;
  walk_count_t                pending_count;
  walk_t                      coarse_lead;
  walk_t                      coarse_span;
  walk_t                      walk_value;
  walk_t                      walk_twice;
  logic        [WALK_MAX-1:0] walk_beyond_late;
  logic        [WALK_MAX-1:0] walk_beyond_early;
  walk_count_t                walk_next;

  // The window moves by its position rounded to whole samples, so the count
  // is the number of odd multiples of B that twice the position passes. The
  // multiples are registered with the position, each as one sum or
  // difference of shifted copies of B and 3B, which are registered first.
  localparam int unsigned MULTIPLE_W = COARSE_B_W + $clog2(2 * WALK_MAX);

  typedef logic [MULTIPLE_W-1:0] multiple_t;
  typedef logic signed [WALK_W:0] walk_gap_t;

  multiple_t span_single;
  multiple_t span_triple;
  multiple_t span_multiple[WALK_MAX];

  if (WALK_MAX != 8) begin : g_walk_max
    $error("the odd multiples of B are listed for WALK_MAX = 8");
  end

  function automatic multiple_t odd_multiple(input int unsigned k, input multiple_t single,
                                             input multiple_t triple);
    unique case (2 * k + 1)
      1:       return single;
      3:       return triple;
      5:       return (single << 2) + single;
      7:       return (single << 3) - single;
      9:       return (single << 3) + single;
      11:      return (single << 3) + triple;
      13:      return (single << 4) - triple;
      default: return (single << 4) - single;
    endcase
  endfunction

  // A walk slip asked for by the update of s - 1 is not yet in the window of s
  always_ff @(posedge clk) begin
    if (stage[0]) begin
      pending_count <= (walk_seen && (walk_seq == run_seq - 1'b1)) ? walk_count : '0;
      coarse_lead   <= walk_t'(run_coarse_a) <<< 2;
      coarse_span   <= walk_t'({1'b0, run_coarse_b});
      span_single   <= multiple_t'(run_coarse_b);
      span_triple   <= (multiple_t'(run_coarse_b) << 1) + multiple_t'(run_coarse_b);
    end
  end

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      run_inside <= (coarse_lead <= coarse_span) && (-coarse_lead <= coarse_span)
                 && ((pending_count == '0) || run_slope);
      walk_value <= coarse_lead + walk_t'(pending_count) * coarse_span;
      for (int k = 0; k < WALK_MAX; k++) begin
        span_multiple[k] <= odd_multiple(k, span_single, span_triple);
      end
    end
  end

  assign walk_twice = walk_value <<< 1;

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      for (int k = 0; k < WALK_MAX; k++) begin
        walk_beyond_late[k]  <= walk_gap_t'(walk_twice) + walk_gap_t'(span_multiple[k]) < 0;
        walk_beyond_early[k] <= walk_gap_t'(span_multiple[k]) - walk_gap_t'(walk_twice) < 0;
      end
    end
  end

  always_comb begin
    walk_next = '0;
    for (int k = 0; k < WALK_MAX; k++) begin
      walk_next = walk_next + walk_count_t'(walk_beyond_late[k])
                - walk_count_t'(walk_beyond_early[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      walk_seen  <= 1'b0;
      walk_count <= '0;
    end else if (stage[3] && run_update && run_reference && !run_inside) begin
      walk_seen  <= 1'b1;
      walk_count <= walk_next;
    end
  end

  always_ff @(posedge clk) begin
    if (stage[3] && run_update && run_reference && !run_inside) begin
      walk_seq <= run_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Slope products
  // ---------------------------------------------------------------------------
  phase_t previous_slope;
  woff_t  previous_woff;
  phase_t window_move;
  logic   clock_reference;

  seq_t                   slope_seq;
  logic                   single_slope_step;
  logic [FAST_GAIN_W-1:0] fast_clock_gain;

  // Loaded with the value that the track's last_gi128 takes at the same edge
  always_ff @(posedge clk) begin
    unique case ({bw6, next_gi128})
      2'b00:   fast_clock_gain <= FAST_GAIN_W'(1212);
      2'b01:   fast_clock_gain <= FAST_GAIN_W'(1221);
      2'b10:   fast_clock_gain <= FAST_GAIN_W'(1616);
      default: fast_clock_gain <= FAST_GAIN_W'(1628);
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      single_slope_step <= (run_seq - slope_seq) == seq_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      window_move <= (phase_t'(run_woff) - phase_t'(previous_woff)) * phase_t'(SLIP_UNIT);
    end
  end

  // Turn guard on the starting slope
  localparam int unsigned GUARD_W = COARSE_A_W + 20;

  typedef logic signed [GUARD_W-1:0] guard_t;

  guard_t slope_product;
  guard_t coarse_product;
  guard_t guard_gap;
  guard_t guard_limit;
  logic   slope_turn_down;
  logic   slope_turn_up;

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      slope_product  <= guard_t'(run_slope_value) * guard_t'({1'b0, run_coarse_b});
      coarse_product <= guard_t'(run_coarse_a) * guard_t'(4 * SLIP_UNIT);
    end
  end

  assign guard_gap   = slope_product - coarse_product;
  assign guard_limit = guard_t'({1'b0, run_coarse_b}) <<< 15;

  // A slope read a whole turn away from the coarse timing is moved back,
  // because a window near the edge of the slope's range wraps to the other sign.
  always_ff @(posedge clk) begin
    if (stage[1]) begin
      slope_turn_down <= guard_gap > guard_limit;
      slope_turn_up   <= guard_gap < -guard_limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Position steps on their way to the window
  // ---------------------------------------------------------------------------
  localparam int unsigned STEP_SLOTS = 2;

  typedef logic signed [ERROR_W-1:0] position_t;

  logic      [STEP_SLOTS-1:0] record_valid;
  seq_t                       record_seq     [STEP_SLOTS];
  position_t                  record_step    [STEP_SLOTS];
  logic      [STEP_SLOTS-1:0] record_due;
  seq_t                       record_age     [STEP_SLOTS];
  position_t                  step_back;
  logic                       record_write;

  // A step recorded for symbol t is seen first by the window of t or a later one
  always_comb begin
    for (int i = 0; i < STEP_SLOTS; i++) begin
      record_age[i] = run_seq - record_seq[i];
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      for (int i = 0; i < STEP_SLOTS; i++) begin
        record_due[i] <= record_valid[i] && !record_age[i][SEQ_W-1];
      end
    end
  end

  always_comb begin
    step_back = '0;
    for (int i = 0; i < STEP_SLOTS; i++) begin
      if (record_due[i]) begin
        step_back = step_back + record_step[i];
      end
    end
  end

  // Stage 3: slope differences
  rho_t slope_rate;
  rho_t slip_gain;
  rho_t drift_rate;

  // The pilot drift stands in for the slope difference whenever both halves
  // had a pilot kept in this pass and the frame, but tau follows the slopes.
  assign drift_rate = run_drift_valid ? rho_t'(run_drift)
                                      : rho_t'(phase_t'(previous_slope - run_frame_slope));

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      rate       <= drift_rate + rho_t'(step_back);
      slope_rate <= rho_t'(phase_t'(previous_slope - run_frame_slope)) + rho_t'(step_back);
      slip_gain  <= rho_t'(phase_t'(run_slope_value - run_frame_slope - window_move));
    end
  end

  // Stage 4: drift state
  tau_t                    tau;
  logic signed [TAU_W+1:0] tau_sum;

  // The slope of the reference symbol gives the starting delay
  tau_t slope_delay;

  always_comb begin
    slope_delay = -tau_t'(run_slope_value);
    if (slope_turn_down) begin
      slope_delay = slope_delay + tau_t'(2 ** PHASE_W);
    end else if (slope_turn_up) begin
      slope_delay = slope_delay - tau_t'(2 ** PHASE_W);
    end
  end

  assign tau_sum = (TAU_W + 2)'(tau) + (TAU_W + 2)'(slope_rate) - (TAU_W + 2)'(slip_gain);

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      have_reference  <= 1'b0;
      clock_reference <= 1'b0;
      tau             <= '0;
      clock_update    <= 1'b0;
    end else if (stage[2]) begin
      clock_update <= 1'b0;
      if (run_update && run_reference && run_inside) begin
        have_reference  <= 1'b1;
        clock_reference <= run_slope;
        tau             <= run_slope ? slope_delay : '0;
      end else if (run_update && !run_reference) begin
        if (run_slope && clock_reference) begin
          clock_update <= 1'b1;
          if (tau_sum > (TAU_W + 2)'(TAU_MAX)) begin
            tau <= tau_t'(TAU_MAX);
          end else if (tau_sum < (TAU_W + 2)'(TAU_MIN)) begin
            tau <= tau_t'(TAU_MIN);
          end else begin
            tau <= tau_t'(tau_sum);
          end
        end else if (run_slope) begin
          clock_reference <= 1'b1;
          tau             <= slope_delay;
        end
      end
    end
  end

  // Every update with a valid slope, a walk update too, becomes the frame of
  // the next pass.
  phase_t previous_frame;

  // The frame load is decoded a clock ahead, from the stable snapshot flags
  assign frame_load_ahead = stage[1] && run_update && run_slope;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_load <= 1'b0;
    end else begin
      frame_load <= frame_load_ahead;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_load) begin
      previous_slope <= run_slope_value;
      slope_seq      <= run_seq;
    end
  end

  // The first rate measured after the clock reference goes into the
  // integrator whole. An update whose previous slope is from the fast symbol or
  // the one after still measures the old rate, because the new step applies two
  // boundaries later, so its rate is not integrated. Nor is the rate of an
  // update that comes while the fast update is still awaited, because the fast
  // update takes that rate again.
  logic clock_fast;
  logic hold_valid;
  seq_t fast_clock_seq;
  seq_t fast_distance;
  seq_t frame_distance;
  logic clock_step;
  logic fast_now;
  logic hold_now;
  logic settle_now;
  logic settle_pending;
  logic rate_jump;
  logic jump_now;
  logic jump_second;

  assign fast_distance = run_seq - fast_clock_seq;
  assign clock_step    = run_update && !run_reference && run_slope && clock_reference;
  assign fast_now      = clock_step && clock_fast && single_slope_step;
  assign frame_distance = slope_seq - fast_clock_seq;
  assign hold_now      = hold_valid && (frame_distance < seq_t'(FAST_HOLD));
  assign settle_now    = clock_step && settle_pending && hold_valid && single_slope_step
                      && (fast_distance > seq_t'(FAST_HOLD)) && !fast_distance[SEQ_W-1];
  assign rate_jump     = (rate > rho_t'(JUMP_LIMIT)) || (rate < -rho_t'(JUMP_LIMIT));
  assign jump_now      = clock_step && !fast_now && !hold_now && !settle_now
                      && (jump_second || (clock_lock && rate_jump));

  // A jump update takes out a timing step seen while the clock flag is set by
  // a position step instead of integrating it as a rate. A jump inside a
  // window also moves the next one, so the update after a jump update takes
  // the rest whatever its rate.
  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      settle_pending <= 1'b0;
      settle_update  <= 1'b0;
      jump_update    <= 1'b0;
      jump_second    <= 1'b0;
    end else if (stage[2]) begin
      settle_update <= settle_now;
      jump_update   <= jump_now;
      if (run_update && run_reference && run_inside) begin
        jump_second <= 1'b0;
      end else if (clock_step) begin
        jump_second <= jump_now && !jump_second;
      end
      if (run_update && run_reference && run_inside) begin
        settle_pending <= 1'b0;
      end else if (fast_now) begin
        settle_pending <= 1'b1;
      end else if (settle_now) begin
        settle_pending <= 1'b0;
      end
    end
  end

  // The pull-in runs from the update that sets tau to the settling update and
  // covers the two updates after it, whose windows still carry the old rate.
  logic pull_in;

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      pull_in        <= 1'b0;
      pull_in_update <= 1'b0;
    end else if (stage[2]) begin
      pull_in_update <= clock_step && (pull_in || hold_now) && !settle_now;
      if (run_update && run_reference && run_inside) begin
        pull_in <= run_slope;
      end else if (run_update && !run_reference && run_slope && !clock_reference) begin
        pull_in <= 1'b1;
      end else if (settle_now) begin
        pull_in <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      clock_fast        <= 1'b0;
      fast_clock_update <= 1'b0;
      clock_hold        <= 1'b0;
      clock_wait        <= 1'b0;
      hold_valid        <= 1'b0;
    end else if (stage[2]) begin
      fast_clock_update <= 1'b0;
      clock_hold        <= hold_now;
      clock_wait        <= clock_step && clock_fast && !single_slope_step;
      if (run_update && run_reference && run_inside) begin
        clock_fast <= run_slope;
        hold_valid <= 1'b0;
      end else if (run_update && !run_reference && run_slope) begin
        if (!clock_reference) begin
          clock_fast <= 1'b1;
        end else if (clock_fast && single_slope_step) begin
          clock_fast        <= 1'b0;
          fast_clock_update <= 1'b1;
          fast_clock_seq    <= run_seq;
          hold_valid        <= 1'b1;
        end else if (settle_now) begin
          fast_clock_seq <= run_seq;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      fast_clock_term <= (RHO_W + FAST_GAIN_W + 1)'(rate)
                       * (RHO_W + FAST_GAIN_W + 1)'($signed({1'b0, fast_clock_gain}));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_woff  <= '0;
      previous_frame <= '0;
    end else if (frame_load) begin
      previous_woff  <= run_woff;
      previous_frame <= run_raw_cpe - run_cpe;
    end
  end

  assign frame_woff  = previous_woff;
  assign frame_phase = previous_frame;

  // Stage 5: window error and slip

  // The slip offset is U times the slip count plus the position steps. The
  // zero holds the static delay that the loop keeps, so a step or settling
  // update leaves the error at 0.
  localparam int signed HALF_SAMPLE = SLIP_UNIT / 2;
  localparam int unsigned ROUND_MAX = 4;

  // Slips that round a position to whole samples, at most ROUND_MAX
  function automatic walk_count_t round_slips(input error_t value);
    walk_count_t count;
    count = '0;
    for (int k = 0; k < ROUND_MAX; k++) begin
      if (value > error_t'((2 * k + 1) * HALF_SAMPLE)) begin
        count = count + 1'b1;
      end
      if (value < -error_t'((2 * k + 1) * HALF_SAMPLE)) begin
        count = count - 1'b1;
      end
    end
    return count;
  endfunction

  error_t      slip_offset;
  error_t      loop_zero;
  error_t      offset_sum;
  error_t      offset_ahead;
  error_t      error_raw;
  error_t      round_target;
  walk_count_t round_count;
  error_t      round_offset;
  position_t   step_value;

  logic   settle_hold_now;
  error_t zero_move;

  // The zero counts the settling slip as U, but tau takes its true move of
  // the raw slope, so a hold update of the settling update moves the zero by
  // the slip gain as well.
  assign settle_hold_now = hold_now && !pull_in;
  assign zero_move       = settle_hold_now ? error_t'(slip_gain) : '0;

  // The offsets are summed while tau is formed, so stage 5 subtracts once. A
  // fast or settling slip applies two boundaries later, when the window
  // carries the drift of two more symbols.
  always_ff @(posedge clk) begin
    if (stage[2]) begin
      offset_sum   <= slip_offset + loop_zero - zero_move;
      offset_ahead <= slip_offset + loop_zero - (error_t'(rate) <<< 1);
    end
  end

  assign error_raw    = error_t'(tau) - offset_sum;
  assign round_target = error_t'(tau) - offset_ahead;
  assign round_count  = round_slips(round_target);
  assign round_offset = error_t'(round_count) * error_t'(SLIP_UNIT);

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      slip_offset        <= '0;
      loop_zero          <= '0;
      window_error       <= '0;
      slip_request       <= 1'b0;
      slip_request_late  <= 1'b0;
      slip_request_count <= SLIP_CNT_W'(1);
      step_request       <= 1'b0;
      step_value         <= '0;
    end else if (stage[3]) begin
      slip_request <= 1'b0;
      step_request <= 1'b0;
      if (run_update && run_reference && run_inside) begin
        slip_offset  <= error_t'(pending_count) * error_t'(SLIP_UNIT);
        loop_zero    <= '0;
        window_error <= '0;
      end else if (run_update && run_reference) begin
        if (walk_next != '0) begin
          slip_request       <= 1'b1;
          slip_request_late  <= !walk_next[SLIP_CNT_W];
          slip_request_count <= walk_next[SLIP_CNT_W] ? SLIP_CNT_W'(-walk_next)
                                                      : SLIP_CNT_W'(walk_next);
        end
      end else if (clock_update && (settle_update || fast_clock_update)) begin
        slip_request       <= round_count != '0;
        slip_request_late  <= !round_count[SLIP_CNT_W];
        slip_request_count <= round_count[SLIP_CNT_W] ? SLIP_CNT_W'(-round_count)
                                                      : SLIP_CNT_W'(round_count);
        slip_offset        <= slip_offset + round_offset;
        if (settle_update) begin
          loop_zero    <= round_target - round_offset;
          window_error <= '0;
        end else begin
          window_error <= error_raw - round_offset;
        end
      end else if (clock_update && jump_update) begin
        slip_offset  <= error_t'(tau) - loop_zero;
        window_error <= '0;
        step_request <= 1'b1;
        // A slip here would leave the next passes, framed to this window,
        // more than a sample from the signal, so the whole error is stepped.
        step_value   <= error_raw;
      end else if (clock_update && clock_hold) begin
        window_error <= error_raw;
        if (!pull_in) begin
          loop_zero <= loop_zero - error_t'(slip_gain);
        end
      end else if (clock_update) begin
        slip_request_count <= SLIP_CNT_W'(1);
        if (error_raw > error_t'(SLIP_THRESHOLD)) begin
          slip_offset       <= slip_offset + error_t'(SLIP_UNIT);
          window_error      <= error_raw - error_t'(SLIP_UNIT);
          slip_request      <= 1'b1;
          slip_request_late <= 1'b1;
        end else if (error_raw < -error_t'(SLIP_THRESHOLD)) begin
          slip_offset       <= slip_offset - error_t'(SLIP_UNIT);
          window_error      <= error_raw + error_t'(SLIP_UNIT);
          slip_request      <= 1'b1;
          slip_request_late <= 1'b0;
        end else begin
          window_error <= error_raw;
        end
      end
    end
  end

  assign step_taken   = clock_update && (record_due != '0);
  assign record_write = stage[4] && step_request;

  always_ff @(posedge clk) begin
    if (!rst_n || !closed) begin
      record_valid <= '0;
    end else if (stage[3] && run_update && run_reference && run_inside) begin
      record_valid <= '0;
    end else if (stage[3] && step_taken) begin
      record_valid <= record_valid & ~record_due;
    end else if (record_write) begin
      record_valid[record_valid[0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_write) begin
      record_seq[record_valid[0]]  <= run_seq + seq_t'(2);
      record_step[record_valid[0]] <= step_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Jump value
  // ---------------------------------------------------------------------------
  localparam int unsigned JUMP_PRODUCT_W = ERROR_W + POSITION_GAIN_W + 1;
  localparam int unsigned GAIN_LOW_W = POSITION_GAIN_W / 2;
  localparam int unsigned GAIN_HIGH_W = POSITION_GAIN_W - GAIN_LOW_W;

  typedef logic signed [JUMP_PRODUCT_W-1:0] jump_product_t;
  typedef logic signed [ERROR_W+GAIN_LOW_W:0] jump_low_t;
  typedef logic signed [ERROR_W+GAIN_HIGH_W:0] jump_high_t;

  logic          [ GAIN_LOW_W-1:0] gain_low;
  logic          [GAIN_HIGH_W-1:0] gain_high;
  jump_low_t                       jump_low;
  jump_high_t                      jump_high;
  jump_product_t                   jump_product;

  // The channel mode is static, so its gain is taken from registers. Every
  // gain bit is bw6 or its inverse, and the registers carry keep because
  // synthesis would otherwise merge them into two flops that drive both
  // products whole.
  (* keep *)
  always_ff @(posedge clk) begin
    gain_low  <= bw6 ? POSITION_GAIN_6M[GAIN_LOW_W-1:0] : POSITION_GAIN_8M[GAIN_LOW_W-1:0];
    gain_high <= bw6 ? POSITION_GAIN_6M[POSITION_GAIN_W-1:GAIN_LOW_W]
                     : POSITION_GAIN_8M[POSITION_GAIN_W-1:GAIN_LOW_W];
  end

  // Slope units to input samples with STEP_FRAC fraction bits, rounded. The
  // product is split at the middle of the gain and summed a clock later,
  // because the post only takes the value in the last stage.
  always_ff @(posedge clk) begin
    if (stage[4]) begin
      jump_low  <= jump_low_t'(step_value) * jump_low_t'($signed({1'b0, gain_low}));
      jump_high <= jump_high_t'(step_value) * jump_high_t'($signed({1'b0, gain_high}));
    end
    if (stage[5]) begin
      jump_product <= (jump_product_t'(jump_high) <<< GAIN_LOW_W) + jump_product_t'(jump_low);
    end
    if (stage[6]) begin
      jump_value <= STEP_W'((jump_product + jump_product_t'(2 ** 7)) >>> 8);
    end
  end

endmodule
