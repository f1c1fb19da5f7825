// =============================================================================
// tb_cpd_loop.sv : common phase error testbench
// =============================================================================

module tb_cpd_loop;
  import cpd_pkg::*;
  import cpd_loop_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int FULL_SCALE = 131071;
  localparam int MOST_NEGATIVE = -131072;
  localparam real TWO_PI = 6.283185307179586;
  localparam real NO_PHASE = -1.0;
  localparam int unsigned IDLE_CHECK_CLOCKS = 2000;
  localparam carrier_t WINDOW_DEFAULT = 20'd10000;
  localparam carrier_t WINDOW_CANCEL = 20'd7212;
  localparam int unsigned GUARD_ROUNDS = 40;
  localparam int unsigned GUARD_PASSES = 12;
  localparam real TONE_GAIN = 2.3717;
  localparam real TONE_STEP_TURNS = 0.375;
  localparam real GUARD_EARLY_MIN = 2.0;
  localparam real GUARD_EARLY_MAX = 6.0;
  localparam int SPAN_HALF = 1800;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_cp_if cp ();
  cpd_loop_if loop ();

  cpd_dc_if dc ();

  assign dc.held         = 1'b0;
  assign dc.held_carrier = '0;

  cpd_loop u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus.loop),
      .cp     (cp.loop),
      .loop   (loop.loop),
      .dc     (dc.loop)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned errors;
  int          dump;
  int unsigned passes;
  int unsigned latency_max;
  int unsigned cycle;

  // beats of the current pass
  int          beat_i      [CP_SLOTS];
  int          beat_q      [CP_SLOTS];
  logic        beat_sign   [CP_SLOTS];
  span_t       beat_span   [CP_SLOTS];
  int unsigned beat_count;

  // window pilot list
  span_t       list_span   [CP_SLOTS];
  int unsigned list_count;
  int          list_cp96;

  // tone phase against the common phase in turns, negative for a fresh draw in every pass
  real         ingress_turn;

  // stored run of the manual window in the guard, sent with and without the tone
  real         run_phase   [GUARD_PASSES];
  real         run_i       [GUARD_PASSES][CP_SLOTS];
  real         run_q       [GUARD_PASSES][CP_SLOTS];
  logic        run_sign    [GUARD_PASSES][CP_SLOTS];
  real         run_tone_i  [GUARD_PASSES];
  real         run_tone_q  [GUARD_PASSES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------
  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    real total;
    total = 0.0;
    for (int draw = 0; draw < 12; draw++) begin
      total += uniform();
    end
    return total - 6.0;
  endfunction

  function automatic int quantize(input real value);
    int rounded;
    rounded = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (rounded > FULL_SCALE) begin
      return FULL_SCALE;
    end
    if (rounded < -FULL_SCALE) begin
      return -FULL_SCALE;
    end
    return rounded;
  endfunction

  function automatic real random_phase();
    // every eighth draw lands on a multiple of 1/8 turn, the quadrant edges
    if ($urandom_range(7) == 0) begin
      return real'($urandom_range(7)) / 8.0;
    end
    return uniform();
  endfunction

  // ---------------------------------------------------------------------------
  // Window pilot list
  // ---------------------------------------------------------------------------
  task automatic make_list(input carrier_t window_start);
    int unsigned k;
    list_count = 0;
    list_cp96  = -1;
    for (int s = SPAN_MARGIN; s < SPAN_MARGIN + KL1; s++) begin
      k = int'(window_start) - SPAN_MARGIN + s;
      for (int index = 0; index < NUM_CP; index++) begin
        if ((k % KL1) == int'(CP_INDEX[index])) begin
          if ((k % KL1) == 96) begin
            list_cp96 = int'(list_count);
          end
          list_span[list_count] = span_t'(s);
          list_count++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pass stimulus
  // ---------------------------------------------------------------------------

  // Pilots of one symbol: a common rotation, an amplitude spread, noise and an
  // optional ingress tone added on one entry
  task automatic make_pass(input int unsigned count, input real phase, input real amplitude,
                           input real spread, input real noise_rms, input int ingress_entry,
                           input real ingress_gain);
    real gain;
    real value_i;
    real value_q;
    real tone_phase;
    beat_count = count;
    for (int entry = 0; entry < int'(count); entry++) begin
      gain             = amplitude * (1.0 + spread * (2.0 * uniform() - 1.0));
      beat_sign[entry] = 1'($urandom_range(1));
      value_i          = gain * $cos(TWO_PI * phase);
      value_q          = gain * $sin(TWO_PI * phase);
      if (beat_sign[entry]) begin
        value_i = -value_i;
        value_q = -value_q;
      end
      value_i += noise_rms * gauss();
      value_q += noise_rms * gauss();
      if (entry == ingress_entry) begin
        tone_phase = (ingress_turn < 0.0) ? uniform() : phase + ingress_turn;
        value_i += ingress_gain * amplitude * $cos(TWO_PI * tone_phase);
        value_q += ingress_gain * amplitude * $sin(TWO_PI * tone_phase);
      end
      beat_i[entry]    = quantize(value_i);
      beat_q[entry]    = quantize(value_q);
      beat_span[entry] = (entry < int'(list_count)) ? list_span[entry] : span_t'(entry);
    end
  endtask

  // Extreme values, including -2^17 against both reference signs
  task automatic make_edge_pass(input int unsigned count);
    int pick;
    beat_count = count;
    for (int entry = 0; entry < int'(count); entry++) begin
      pick = $urandom_range(3);
      beat_sign[entry] = 1'($urandom_range(1));
      beat_i[entry] = (pick == 0) ?
          MOST_NEGATIVE : (pick == 1) ? FULL_SCALE : $urandom_range(2 * FULL_SCALE) - FULL_SCALE;
      beat_q[entry] = (pick == 3) ? MOST_NEGATIVE : $urandom_range(2 * FULL_SCALE) - FULL_SCALE;
      beat_span[entry] = span_t'(entry);
    end
  endtask

  task automatic make_zero_pass(input int unsigned count);
    beat_count = count;
    for (int entry = 0; entry < int'(count); entry++) begin
      beat_sign[entry] = 1'($urandom_range(1));
      beat_i[entry]    = 0;
      beat_q[entry]    = 0;
      beat_span[entry] = span_t'(entry);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pass driver
  // ---------------------------------------------------------------------------

  // Called at a falling edge. Beats are spaced by 0 to gap_max idle clocks.
  task automatic send_beats(input int unsigned gap_max, input int unsigned cut_after,
                            output int unsigned last_cycle);
    for (int entry = 0; entry < int'(beat_count); entry++) begin
      if (entry == int'(cut_after)) begin
        return;
      end
      cp.valid   = 1'b1;
      cp.first   = (entry == 0);
      cp.last    = (entry == int'(beat_count) - 1);
      cp.span    = beat_span[entry];
      cp.i       = fft_sample_t'(beat_i[entry]);
      cp.q       = fft_sample_t'(beat_q[entry]);
      cp.sign    = beat_sign[entry];
      cp.seq     = seq_t'(passes);
      last_cycle = cycle;
      @(negedge clk);
      cp.valid = 1'b0;
      cp.first = 1'bx;
      cp.last  = 1'bx;
      cp.i     = 'x;
      cp.q     = 'x;
      if (entry == 0 && loop.cpe_valid) begin
        fail("cpe_valid still set after the first beat of a pass");
      end
      if (entry < int'(beat_count) - 1) begin
        repeat ($urandom_range(gap_max)) @(negedge clk);
      end
    end
  endtask

  // Waits for the CPE, checks latency and status and writes the pass record.
  // Returns at the falling edge of the first clock with cpe_valid set.
  task automatic finish_pass(input string kind, input real phase, input int unsigned last_cycle);
    int unsigned latency;
    int unsigned expected_latency;
    while (!loop.cpe_valid) begin
      if (cycle - last_cycle > CPE_LATENCY + 4) begin
        fail($sformatf("pass %0d: no CPE %0d clocks after the last beat", passes, cycle - last_cycle
             ));
        return;
      end
      @(negedge clk);
    end
    latency = cycle - last_cycle;
    expected_latency = 43 + 2 * ((beat_count + LANES - 1) / LANES);
    if (latency > CPE_LATENCY || latency != expected_latency) begin
      fail($sformatf(
           "pass %0d: latency %0d, expected %0d, bound %0d",
           passes,
           latency,
           expected_latency,
           CPE_LATENCY
           ));
    end
    if (latency > latency_max) begin
      latency_max = latency;
    end
    if (cfg_bus.loop_status.cpe !== loop.cpe) begin
      fail($sformatf(
           "pass %0d: status CPE %0d, output %0d", passes, cfg_bus.loop_status.cpe, loop.cpe));
    end
    $fwrite(dump, "pass %s %0.12f %0d %0d %0d", kind, phase, latency, loop.cpe, beat_count);
    for (int entry = 0; entry < int'(beat_count); entry++) begin
      $fwrite(dump, " %0d %0d %0d %0d", beat_i[entry], beat_q[entry], beat_sign[entry],
              beat_span[entry]);
    end
    $fwrite(dump, "\n");
    passes++;
  endtask

  task automatic run_pass(input string kind, input real phase, input int unsigned gap_max,
                          input int unsigned pause_max);
    int unsigned last_cycle;
    send_beats(gap_max, CP_SLOTS + 1, last_cycle);
    finish_pass(kind, phase, last_cycle);
    repeat ($urandom_range(pause_max)) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and idle checks
  // ---------------------------------------------------------------------------
  task automatic pulse_reset(input int unsigned clocks);
    rst_n    = 1'b0;
    cp.valid = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    $fwrite(dump, "reset\n");
    check_cleared("after reset");
  endtask

  task automatic check_cleared(input string when);
    if (loop.cpe_valid !== 1'b0 || loop.cpe !== '0 || cfg_bus.loop_status !== '0) begin
      fail($sformatf(
           "%s: cpe_valid %b, cpe %0d, status %h",
           when,
           loop.cpe_valid,
           loop.cpe,
           cfg_bus.loop_status
           ));
    end
  endtask

  task automatic check_idle(input int unsigned clocks, input string when);
    repeat (clocks) begin
      @(negedge clk);
      if (loop.cpe_valid !== 1'b0 || loop.cpe !== '0) begin
        fail($sformatf("%s: CPE %0d appeared without a pass", when, loop.cpe));
        return;
      end
    end
  endtask

  // Open-loop outputs never move
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (loop.nco_word !== '0 || loop.step_corr !== '0 || loop.slip_valid !== 1'b0
          || loop.slip_late !== 1'b0 || cfg_bus.loop_events !== '0
          || cfg_bus.loop_status.cfo !== '0 || cfg_bus.loop_status.sco !== '0
          || cfg_bus.loop_status.carrier_lock !== 1'b0
          || cfg_bus.loop_status.clock_lock !== 1'b0) begin
        fail("an open-loop output moved");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  function automatic real random_amplitude();
    // log-uniform from 2^12 to 2^16.5 less the spread
    return $pow(2.0, 12.0 + 4.5 * uniform()) / 1.3;
  endfunction

  task automatic test_random();
    real phase;
    for (int pass = 0; pass < 300; pass++) begin
      if (pass % 10 == 9) begin
        make_edge_pass($urandom_range(1, CP_SLOTS));
        run_pass("edge", NO_PHASE, 3, 40);
      end else if (pass % 10 == 4) begin
        // small sums exercise the normalization, not the error bound
        make_pass($urandom_range(1, CP_SLOTS), random_phase(), $pow(2.0, 2.0 + 8.0 * uniform()),
                  0.3, 0.0, -1, 0.0);
        run_pass("small", NO_PHASE, 3, 40);
      end else begin
        phase = random_phase();
        make_pass($urandom_range(1, CP_SLOTS), phase, random_amplitude(), 0.3, 0.0, -1, 0.0);
        run_pass("clean", phase, 3, 40);
      end
    end
  endtask

  task automatic test_ingress();
    real phase;
    real amplitude;
    carrier_t window_start;
    for (int pass = 0; pass < 120; pass++) begin
      window_start = carrier_t'($urandom_range(0, 200000));
      make_list(window_start);
      if (list_cp96 < 0) begin
        window_start = WINDOW_DEFAULT;
        make_list(window_start);
      end
      phase = random_phase();
      amplitude = 500.0 + 2500.0 * uniform();
      // 30 dB SNR per pilot and a tone 30 dB above the pilots on CP 96
      make_pass(list_count, phase, amplitude, 0.2, amplitude / $sqrt(2000.0), list_cp96, $sqrt(
                1000.0));
      run_pass("ingress", phase, 2, 40);
    end
  endtask

  // A tone 10 dB above a data cell on CP 96 from the first pass after every reset, turning
  // 3/8 turn against the pilots per pass over a static channel at 40 dB SNR per pilot
  task automatic test_ingress_start(input bit with_hold);
    real phase;
    real amplitude;
    real turn;
    int  held_entry;
    carrier_t window_start;
    for (int round = 0; round < 20; round++) begin
      if (round > 0) begin
        pulse_reset(2);
      end
      window_start = carrier_t'($urandom_range(0, 200000));
      make_list(window_start);
      if (list_cp96 < 0) begin
        window_start = WINDOW_DEFAULT;
        make_list(window_start);
      end
      amplitude = 500.0 + 2500.0 * uniform();
      turn = uniform();
      held_entry = $urandom_range(1, list_count - 2);
      if (held_entry == list_cp96) begin
        held_entry = (held_entry > 1) ? held_entry - 1 : held_entry + 1;
      end
      for (int pass = 0; pass < 8; pass++) begin
        phase = random_phase();
        ingress_turn = turn + 0.375 * real'(pass);
        ingress_turn -= $floor(ingress_turn);
        make_pass(list_count, phase, amplitude, 0.0, amplitude / $sqrt(20000.0), list_cp96,
                  0.75 * $sqrt(10.0));
        // the beat of a held carrier is missing from every other pass
        if (with_hold && pass % 2 == 1) begin
          drop_beat(held_entry);
        end
        run_pass((pass == 0) ? "start" : "tone", phase, 2, 40);
      end
    end
    ingress_turn = -1.0;
  endtask

  // Removes one beat of the pass, as the store does for the held carrier
  task automatic drop_beat(input int entry);
    for (int next = entry; next < int'(beat_count) - 1; next++) begin
      beat_i[next]    = beat_i[next+1];
      beat_q[next]    = beat_q[next+1];
      beat_sign[next] = beat_sign[next+1];
      beat_span[next] = beat_span[next+1];
    end
    beat_count--;
  endtask

  // ---------------------------------------------------------------------------
  // Manual window in the guard
  // ---------------------------------------------------------------------------

  // A static channel seen through a window placed offset samples against the signal, so
  // every pilot carries the window's ramp on its bin, at 35 dB SNR per pilot. The tone on
  // CP 96 is stored apart and turns TONE_STEP_TURNS against the pilots a pass.
  task automatic make_guard_run(input real offset, input real amplitude, input real tone_turn);
    real gain [CP_SLOTS];
    real noise_rms;
    real turn;
    real value_i;
    real value_q;
    noise_rms = amplitude / $sqrt(2.0 * 3162.3);
    for (int entry = 0; entry < int'(list_count); entry++) begin
      gain[entry] = amplitude * (1.0 + 0.2 * (2.0 * uniform() - 1.0));
    end
    for (int pass = 0; pass < int'(GUARD_PASSES); pass++) begin
      run_phase[pass] = random_phase();
      for (int entry = 0; entry < int'(list_count); entry++) begin
        turn = run_phase[pass] + offset * real'(int'(list_span[entry]) - SPAN_HALF) / 4096.0;
        run_sign[pass][entry] = 1'($urandom_range(1));
        value_i = gain[entry] * $cos(TWO_PI * turn);
        value_q = gain[entry] * $sin(TWO_PI * turn);
        if (run_sign[pass][entry]) begin
          value_i = -value_i;
          value_q = -value_q;
        end
        run_i[pass][entry] = value_i + noise_rms * gauss();
        run_q[pass][entry] = value_q + noise_rms * gauss();
      end
      turn = run_phase[pass] + tone_turn + TONE_STEP_TURNS * real'(pass);
      run_tone_i[pass] = TONE_GAIN * amplitude * $cos(TWO_PI * turn);
      run_tone_q[pass] = TONE_GAIN * amplitude * $sin(TWO_PI * turn);
    end
  endtask

  // The stored run, the tone added from pass tone_from on when with_tone is set, and the
  // beat of slot held_entry missing from every odd pass when it is not negative
  task automatic send_guard_run(input string kind, input bit with_tone,
                                input int unsigned tone_from, input int held_entry);
    bit   toned;
    for (int pass = 0; pass < int'(GUARD_PASSES); pass++) begin
      beat_count = list_count;
      for (int entry = 0; entry < int'(list_count); entry++) begin
        toned            = with_tone && pass >= int'(tone_from) && entry == list_cp96;
        beat_i[entry]    = quantize(run_i[pass][entry] + (toned ? run_tone_i[pass] : 0.0));
        beat_q[entry]    = quantize(run_q[pass][entry] + (toned ? run_tone_q[pass] : 0.0));
        beat_sign[entry] = run_sign[pass][entry];
        beat_span[entry] = list_span[entry];
      end
      if (held_entry >= 0 && pass % 2 == 1) begin
        drop_beat(held_entry);
      end
      if (with_tone) begin
        run_pass((pass >= int'(tone_from)) ? "late" : "before", run_phase[pass], 2, 40);
      end else if (held_entry >= 0) begin
        run_pass((pass >= 1) ? "late" : "before", run_phase[pass], 2, 40);
      end else begin
        run_pass(kind, run_phase[pass], 2, 40);
      end
    end
  endtask

  // Runs over random windows with CP 96, the first at the window where the ramp makes the
  // pilots nearly cancel. With the tone or the hold, each run is sent first without it as
  // its twin and again after a reset with the tone from pass tone_from on, or with the beat
  // of one carrier other than CP 96 held out of every odd pass.
  task automatic test_manual_guard(input bit with_tone, input int unsigned tone_from,
                                   input bit with_hold);
    carrier_t window_start;
    real      offset;
    int       held_entry;
    for (int round = 0; round < int'(GUARD_ROUNDS); round++) begin
      if (round > 0) begin
        pulse_reset(2);
      end
      window_start = (round == 0) ? WINDOW_CANCEL : carrier_t'($urandom_range(0, 200000));
      make_list(window_start);
      if (list_cp96 < 0) begin
        window_start = WINDOW_DEFAULT;
        make_list(window_start);
      end
      offset = -(GUARD_EARLY_MIN + (GUARD_EARLY_MAX - GUARD_EARLY_MIN) * uniform());
      $fwrite(dump, "round %0d %0.6f\n", window_start, offset);
      make_guard_run(offset, 500.0 + 2500.0 * uniform(), uniform());
      if (with_tone || with_hold) begin
        held_entry = -1;
        if (with_hold) begin
          held_entry = $urandom_range(1, list_count - 2);
          if (held_entry == list_cp96) begin
            held_entry = (held_entry > 1) ? held_entry - 1 : held_entry + 1;
          end
        end
        send_guard_run("twin", 1'b0, 0, -1);
        pulse_reset(2);
        send_guard_run("late", with_tone, tone_from, held_entry);
      end else begin
        send_guard_run("guard", 1'b0, 0, -1);
      end
    end
  endtask

  // Pilots of one pass on the spans of the list, or on random rising spans, turned by the
  // ramp of a window offset samples against the signal
  task automatic make_ramp_pass(input int unsigned count, input real phase, input real offset,
                                input bit random_spans);
    real amplitude;
    real gain;
    real turn;
    real value_i;
    real value_q;
    int  span;
    amplitude  = random_amplitude();
    beat_count = count;
    span       = $urandom_range(0, 200);
    for (int entry = 0; entry < int'(count); entry++) begin
      if (random_spans) begin
        beat_span[entry] = span_t'(span);
        span += ($urandom_range(3) == 0) ? $urandom_range(225, 400) : $urandom_range(1, 224);
        if (span > 3599) begin
          span = 3599;
        end
      end else begin
        beat_span[entry] = list_span[entry];
      end
      turn             = phase + offset * real'(int'(beat_span[entry]) - SPAN_HALF) / 4096.0;
      gain             = amplitude * (1.0 + 0.2 * (2.0 * uniform() - 1.0));
      beat_sign[entry] = 1'($urandom_range(1));
      value_i          = gain * $cos(TWO_PI * turn);
      value_q          = gain * $sin(TWO_PI * turn);
      if (beat_sign[entry]) begin
        value_i = -value_i;
        value_q = -value_q;
      end
      beat_i[entry] = quantize(value_i);
      beat_q[entry] = quantize(value_q);
    end
  endtask

  // Manual runs over the whole range of the timing and beyond it, each after a reset with
  // one window and offset, as the timing filter expects. The last pass of a run may carry
  // random spans or edge values, so the divider and the filter see every operand range.
  task automatic test_manual_random();
    real phase;
    real offset;
    for (int round = 0; round < 80; round++) begin
      pulse_reset(2);
      make_list(carrier_t'($urandom_range(0, 200000)));
      offset = 20.0 * uniform() - 10.0;
      for (int pass = 0; pass < 5; pass++) begin
        phase = random_phase();
        if (pass == 4 && round % 3 == 1) begin
          make_edge_pass($urandom_range(1, CP_SLOTS));
          run_pass("edge", NO_PHASE, 3, 40);
        end else if (pass == 4 && round % 3 == 2) begin
          make_ramp_pass($urandom_range(1, CP_SLOTS), phase, offset, 1'b1);
          run_pass("sparse", NO_PHASE, 3, 40);
        end else if (offset > -7.5 && offset < 7.5) begin
          make_ramp_pass(list_count, phase, offset, 1'b0);
          run_pass("ramp", phase, 3, 40);
        end else begin
          make_ramp_pass(list_count, phase, offset, 1'b0);
          run_pass("far", NO_PHASE, 3, 40);
        end
      end
    end
  endtask

  task automatic test_empty();
    real phase;
    check_idle(IDLE_CHECK_CLOCKS, "idle after reset");
    make_zero_pass(NUM_CP);
    run_pass("zero", NO_PHASE, 2, 10);
    make_zero_pass(1);
    run_pass("zero", NO_PHASE, 2, 10);
    for (int pass = 0; pass < 20; pass++) begin
      phase = random_phase();
      make_pass(1, phase, random_amplitude(), 0.0, 0.0, -1, 0.0);
      run_pass("clean", phase, 2, 10);
      phase = random_phase();
      make_pass(2, phase, 2000.0 + 1000.0 * uniform(), 0.0, 0.0, $urandom_range(1), $sqrt(1000.0));
      run_pass("pair", phase, 2, 10);
    end
    pulse_reset(2);
    check_idle(IDLE_CHECK_CLOCKS, "idle after a second reset");
    if (cfg_bus.loop_status !== '0) begin
      fail("status not 0 without a pass");
    end
  endtask

  task automatic test_back_to_back();
    real phase;
    int unsigned count;
    for (int pass = 0; pass < 200; pass++) begin
      phase = random_phase();
      count = (pass % 4 == 0) ? 1 : $urandom_range(1, CP_SLOTS);
      make_pass(count, phase, random_amplitude(), 0.3, 0.0, -1, 0.0);
      run_pass("clean", phase, 0, 0);
    end
  endtask

  task automatic test_reset();
    real phase;
    int unsigned last_cycle;
    int unsigned cut;
    for (int round = 0; round < 60; round++) begin
      // cut a pass in its beats or in its arithmetic
      phase = random_phase();
      make_pass($urandom_range(2, CP_SLOTS), phase, random_amplitude(), 0.3, 0.0, -1, 0.0);
      if ($urandom_range(1)) begin
        cut = $urandom_range(1, beat_count - 1);
        send_beats(2, cut, last_cycle);
      end else begin
        send_beats(2, CP_SLOTS + 1, last_cycle);
        repeat ($urandom_range(CPE_LATENCY - 2)) @(negedge clk);
      end
      pulse_reset($urandom_range(1, 4));

      // the tail of a cut pass after reset is ignored
      if (round % 3 == 0) begin
        make_pass($urandom_range(2, CP_SLOTS), phase, random_amplitude(), 0.3, 0.0, -1, 0.0);
        send_tail($urandom_range(1, beat_count - 1));
        check_idle(CPE_LATENCY + 8, "tail after reset");
      end

      phase = random_phase();
      make_pass($urandom_range(1, CP_SLOTS), phase, random_amplitude(), 0.3, 0.0, -1, 0.0);
      run_pass("clean", phase, 2, 20);
    end
  endtask

  // Beats from index start on, so none carries first
  task automatic send_tail(input int unsigned start);
    for (int entry = int'(start); entry < int'(beat_count); entry++) begin
      cp.valid = 1'b1;
      cp.first = 1'b0;
      cp.last  = (entry == int'(beat_count) - 1);
      cp.span  = beat_span[entry];
      cp.i     = fft_sample_t'(beat_i[entry]);
      cp.q     = fft_sample_t'(beat_q[entry]);
      cp.sign  = beat_sign[entry];
      cp.seq   = '0;
      @(negedge clk);
      cp.valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors       = 0;
    passes       = 0;
    latency_max  = 0;
    cycle        = 0;
    list_count   = 0;
    ingress_turn = -1.0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "loop_random";
    end
    dump               = $fopen("loop_dump.txt", "w");

    cfg_bus.cfg        = '0;
    cfg_bus.seq_state  = SEQ_IDLE;
    cfg_bus.loops_open = 1'b1;
    loop.boundary      = 1'b0;
    loop.bnd_framed    = 1'b0;
    loop.bnd_seq       = '0;
    loop.bnd_index     = '0;
    loop.bnd_next      = '0;
    loop.bnd_woff      = '0;
    loop.bnd_gi128     = 1'b0;
    loop.bnd_frac      = '0;
    loop.int_valid     = 1'b0;
    loop.int_cfo       = '0;
    loop.rel_valid     = 1'b0;
    loop.rel_seq       = '0;
    loop.rel_preamble  = 1'b0;
    loop.restart       = 1'b0;
    cp.valid           = 1'b0;
    cp.first           = 1'b0;
    cp.last            = 1'b0;
    cp.span            = '0;
    cp.i               = '0;
    cp.q               = '0;
    cp.sign            = 1'b0;
    cp.seq             = '0;
    if (test_name == "loop_manual_guard" || test_name == "loop_manual_guard_tone"
        || test_name == "loop_manual_guard_first" || test_name == "loop_manual_guard_held"
        || test_name == "loop_manual_random") begin
      cfg_bus.cfg.manual = 1'b1;
      $fwrite(dump, "mode manual\n");
    end
    rst_n              = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check_cleared("after the first reset");

    case (test_name)
      "loop_random":        test_random();
      "loop_ingress":       test_ingress();
      "loop_ingress_start": test_ingress_start(1'b0);
      "loop_ingress_held":  test_ingress_start(1'b1);
      "loop_empty":         test_empty();
      "loop_back_to_back":  test_back_to_back();
      "loop_reset":         test_reset();
      "loop_manual_guard":  test_manual_guard(1'b0, 0, 1'b0);
      "loop_manual_guard_tone": test_manual_guard(1'b1, 5, 1'b0);
      "loop_manual_guard_first": test_manual_guard(1'b1, 0, 1'b0);
      "loop_manual_guard_held": test_manual_guard(1'b0, 0, 1'b1);
      "loop_manual_random": test_manual_random();
      default:              fail("unknown test");
    endcase

    repeat (4) @(negedge clk);
    $fclose(dump);
    $display("FIGURE loop_cpe_latency_clocks %0d", latency_max);
    $display("FIGURE loop_passes %0d", passes);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG_CLOCKS);
    $finish;
  end

endmodule
