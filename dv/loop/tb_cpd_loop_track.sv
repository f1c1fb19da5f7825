// =============================================================================
// tb_cpd_loop_track.sv : carrier and clock loop testbench with a symbol plant
// =============================================================================

`timescale 1ns / 1ps

module tb_cpd_loop_track;
  import cpd_pkg::*;
  import cpd_loop_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned SYMBOL_CLOCKS = 800;
  localparam int unsigned RELEASE_WAIT = CPE_LATENCY + 8;
  localparam real TWO_PI = 6.283185307179586;
  localparam int FULL_SCALE = 131071;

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

  logic held;
  carrier_t held_carrier;

  assign dc.held         = held;
  assign dc.held_carrier = held_carrier;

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
  string test_name;
  int unsigned errors;
  int dump;

  // plant
  real carrier_offset;  // carriers, before any correction
  real carrier_late;  // added from the middle of the run
  real clock_ppm;
  real clock_ppm_late;  // from the middle of the run
  real noise_rms;
  real pilot_phase;  // turns
  real drift;  // signal delay against the grid, samples
  int woff;
  int slip_wait;  // samples of the slip not yet applied, positive late, 0 none
  real phase_of[int];  // state of each symbol at its boundary
  real drift_of[int];
  int woff_of[int];
  int unsigned symbols;
  int unsigned open_until;
  int unsigned preamble_every;
  int unsigned restart_at;
  int int_offset;
  int unsigned int_at;
  int frac_value;
  int unsigned jump_at;
  real jump_samples;  // timing step of the signal at the boundary of jump_at
  real jump_first;  // part of the step in the window of jump_at, the rest in the next
  real start_delay;  // signal delay against the grid at the start, samples
  int unsigned check_from;  // first symbol of the rate error figure, taken under clock lock
  int unsigned stop_at;  // the input stops before the boundary of this symbol
  real rate_error_peak;  // ppm
  int held_span;  // span of the held carrier, -1 for none
  int unsigned held_from;  // first pass with the held carrier
  int unsigned held_every;  // passes per change of the hold from held_from on, 0 for none
  int unsigned held_until;  // first pass without the held carrier again, 0 for none
  bit stale_pass;  // the symbol framed before a restart sends its pass after it
  int tone_span;  // span of a continual pilot with an ingress tone, -1 for none
  real tone_gain;  // tone amplitude against a pilot's
  bit tone_signal;  // the tone turns 3/8 turn a symbol against the signal
  real tone_phase;  // turns at pass 0, for a tone fixed at the input
  real tone_step;  // turns per symbol, the tone's bin from 0 Hz times Ng / N

  // corrections in force, by boundary index
  logic [31:0] post_index[$];
  int post_word[$];
  int post_step[$];
  int post_jump[$];
  int word_in_use;
  int step_in_use;
  logic [31:0] current_index;

  // window pilot list
  span_t list_span[CP_SLOTS];
  logic list_sign[CP_SLOTS];
  int unsigned list_count;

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

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Window pilot list
  // ---------------------------------------------------------------------------
  task automatic make_list(input carrier_t window_start);
    int unsigned k;
    list_count = 0;
    for (int s = SPAN_MARGIN; s < SPAN_MARGIN + KL1; s++) begin
      k = int'(window_start) - SPAN_MARGIN + s;
      for (int index = 0; index < NUM_CP; index++) begin
        if ((k % KL1) == int'(CP_INDEX[index])) begin
          list_span[list_count] = span_t'(s);
          list_sign[list_count] = 1'($urandom);
          list_count++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Design outputs into the dump
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (loop.apply_valid) begin
        $fdisplay(dump, "post %0d %0d %0d %0d", loop.apply_index, loop.nco_word,
                  $signed(loop.step_corr), $signed(loop.step_jump));
        post_index.push_back(loop.apply_index);
        post_word.push_back(int'(loop.nco_word));
        post_step.push_back(int'($signed(loop.step_corr)));
        post_jump.push_back(int'($signed(loop.step_jump)));
      end
      if (loop.slip_valid) begin
        $fdisplay(dump, "slip %0d %0d", loop.slip_late, loop.slip_count);
        slip_wait = loop.slip_late ? int'(loop.slip_count) : -int'(loop.slip_count);
      end
      if (u_dut.half_done) begin
        $fdisplay(dump, "coarse %0d %0d", u_dut.coarse_a, u_dut.coarse_b);
      end
      if (u_dut.track_valid) begin
        $fdisplay(dump, "track %0d %0d %0d %0d", u_dut.track_seq, u_dut.track_phase,
                  u_dut.track_timing, cfg_bus.loop_status.settled);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol plant
  // ---------------------------------------------------------------------------
  real ns_samples;
  real input_per_symbol;
  real step_per_sample;

  // Boundary report for a symbol, applying the corrections and slip that
  // name it
  task automatic report(input int unsigned seq, input logic [31:0] index, output logic [31:0] next);
    int length;
    current_index = index;
    take_posts();
    length = int'(ns_samples);
    length += slip_wait;
    woff += slip_wait;
    slip_wait = 0;
    next = index + 32'(length);
    loop.boundary   = 1'b1;
    loop.bnd_framed = 1'b1;
    loop.bnd_seq    = seq_t'(seq);
    loop.bnd_index  = index;
    loop.bnd_next   = next;
    loop.bnd_woff   = woff_t'(woff);
    loop.bnd_gi128  = cfg_bus.cfg.gi128;
    loop.bnd_frac   = phase_t'(frac_value);
    $fdisplay(dump, "plant %0d %0.4f %0.4f", seq, drift, pilot_phase);
    phase_of[seq] = pilot_phase;
    drift_of[seq] = drift;
    woff_of[seq]  = woff;
    $fdisplay(dump, "report 1 %0d %0d %0d %0d %0d %0d", seq, index, next, woff, cfg_bus.cfg.gi128,
              frac_value);
    @(negedge clk);
    loop.boundary = 1'b0;
  endtask

  // Hold of the front end during the pass of a symbol
  task automatic set_held(input int unsigned seq);
    if (held_span < 0) begin
      return;
    end
    held = (seq >= held_from) && ((held_until == 0) || (seq < held_until))
        && ((held_every == 0) || (((seq - held_from) / held_every) % 2 == 0));
    held_carrier = carrier_t'(int'(cfg_bus.cfg.window_start) - SPAN_MARGIN + held_span);
    $fdisplay(dump, "held %0d %0d", held, held_span);
    @(negedge clk);
  endtask

  // Pilots of one symbol through the window at woff
  task automatic send_pass(input int unsigned seq, input bit preamble);
    real amplitude;
    real angle;
    real tone_angle;
    real tone_i;
    real tone_q;
    int  bin;
    amplitude = 40000.0;
    set_held(seq);
    $fdisplay(dump, "first %0d", seq);
    for (int entry = 0; entry < int'(list_count); entry++) begin
      bin = (int'(list_span[entry]) + int'(FFT_N - SPAN_HALF)) % FFT_N;
      if (bin >= FFT_N / 2) begin
        bin -= FFT_N;
      end
      angle = preamble ? uniform()
            : phase_of[seq] + real'(bin) * (real'(woff_of[seq]) - drift_of[seq]) / real'(FFT_N);
      angle *= TWO_PI;
      cp.valid = 1'b1;
      cp.first = (entry == 0);
      cp.last = (entry == int'(list_count) - 1);
      cp.span = list_span[entry];
      cp.sign = list_sign[entry];
      cp.seq = seq_t'(seq);
      tone_i = 0.0;
      tone_q = 0.0;
      if (int'(list_span[entry]) == tone_span) begin
        // A tone fixed at the input moves with the window and not with the signal
        if (tone_signal) begin
          tone_angle = phase_of[seq] + 0.375 * real'(seq);
        end else begin
          tone_angle = tone_phase + real'(seq) * tone_step
                     + real'(bin) * real'(woff_of[seq]) / real'(FFT_N);
        end
        tone_i = tone_gain * amplitude * $cos(TWO_PI * tone_angle);
        tone_q = tone_gain * amplitude * $sin(TWO_PI * tone_angle);
      end
      cp.i = fft_sample_t'(quantize((list_sign[entry] ? -1.0 : 1.0) * amplitude * $cos(angle) +
                                    tone_i + noise_rms * gauss()));
      cp.q = fft_sample_t'(quantize((list_sign[entry] ? -1.0 : 1.0) * amplitude * $sin(angle) +
                                    tone_q + noise_rms * gauss()));
      $fdisplay(dump, "beat %0d %0d %0d %0d", cp.span, cp.i, cp.q, cp.sign);
      @(negedge clk);
    end
    cp.valid = 1'b0;
    $fdisplay(dump, "last");
  endtask

  task automatic decide(input int unsigned seq, input bit preamble);
    loop.rel_valid    = 1'b1;
    loop.rel_seq      = seq_t'(seq);
    loop.rel_preamble = preamble;
    $fdisplay(dump, "decision %0d %0d %0d", seq, preamble, cfg_bus.loops_open);
    repeat (3) @(negedge clk);
    loop.rel_valid = 1'b0;
  endtask

  // A correction naming this boundary or an earlier one is in force
  task automatic take_posts();
    while (post_index.size() > 0 && $signed(
        post_index[0] - current_index
    ) <= 0) begin
      word_in_use = post_word.pop_front();
      step_in_use = post_step.pop_front();
      drift -= real'(post_jump.pop_front()) / step_per_sample;
      void'(post_index.pop_front());
    end
  endtask

  // Carrier phase and delay advance over one symbol with the corrections in use
  task automatic advance();
    real word_turns;
    real residual;
    real ppm;
    take_posts();
    word_turns = real'(word_in_use) / 16777216.0 * input_per_symbol;
    residual   = carrier_offset * ns_samples / real'(FFT_N) - word_turns;
    pilot_phase += residual - real'(int'(cfg_bus.cfg.window_start) + 1704)
                 * (ns_samples - real'(FFT_N)) / real'(FFT_N);
    pilot_phase -= $floor(pilot_phase);
    ppm = clock_ppm;
    drift += ppm * 1.0e-6 * ns_samples - real'(step_in_use) / step_per_sample * ns_samples;
  endtask

  task automatic run_symbols();
    logic [31:0] index;
    logic [31:0] next;
    bit          preamble;
    real         rate_error;
    index = 32'd5000;
    for (int unsigned s = 0; s < symbols; s++) begin
      if (s == symbols / 2) begin
        clock_ppm = clock_ppm_late;
        carrier_offset += carrier_late;
      end
      if (restart_at != 0 && s == restart_at) begin
        restart_unit();
        index = 32'd7000;

        // its release is hidden from the loop, so it makes no decision
        if (stale_pass && s >= 1) begin
          repeat (200) @(negedge clk);
          send_pass(s - 1, (preamble_every != 0) && ((s - 1) % preamble_every == 0));
          repeat (RELEASE_WAIT) @(negedge clk);
        end
      end
      cfg_bus.loops_open = (s < open_until);
      if (jump_at != 0 && s == jump_at) begin
        drift += jump_first * jump_samples;
      end
      if (jump_at != 0 && s == jump_at + 1) begin
        drift += (1.0 - jump_first) * jump_samples;
      end

      // With the input stopped the last decision finds no next report
      if (stop_at != 0 && s == stop_at) begin
        repeat (200) @(negedge clk);
        send_pass(s - 1, 1'b0);
        repeat (RELEASE_WAIT) @(negedge clk);
        decide(s - 1, 1'b0);
        repeat (SYMBOL_CLOCKS) @(negedge clk);
        break;
      end

      report(s, index, next);
      index = next;
      repeat (200) @(negedge clk);
      // A symbol framed before a restart makes no decision, as in the chain
      if (s >= 1 && !(restart_at != 0 && s == restart_at)) begin
        preamble = (preamble_every != 0) && ((s - 1) % preamble_every == 0);
        send_pass(s - 1, preamble);
        repeat (RELEASE_WAIT) @(negedge clk);
        decide(s - 1, preamble);
      end
      if (int_at != 0 && s == int_at) begin
        repeat (40) @(negedge clk);
        loop.int_valid = 1'b1;
        loop.int_cfo   = 8'(int_offset);
        $fdisplay(dump, "int %0d", int_offset);
      end
      repeat (SYMBOL_CLOCKS - 300) @(negedge clk);
      advance();
      rate_error = clock_ppm - real'(step_in_use) * 1.0e6 / step_per_sample;
      if (rate_error < 0.0) begin
        rate_error = -rate_error;
      end
      if (check_from != 0 && s >= check_from && cfg_bus.loop_status.clock_lock
          && rate_error > rate_error_peak) begin
        rate_error_peak = rate_error;
      end
    end
    if (check_from != 0) begin
      $fdisplay(dump, "figure loop_rate_error_peak_ppm %0.4f", rate_error_peak);
    end
    $fdisplay(dump, "figure loop_final_drift_samples %0.4f", drift - real'(woff));
    $fdisplay(
        dump, "figure loop_final_residual_mcarriers %0.4f",
        1000.0 * (carrier_offset - real'(word_in_use) / 16777216.0 * input_per_symbol / ns_samples * real'(FFT_N)));
    $fdisplay(dump, "figure loop_carrier_lock %0d", cfg_bus.loop_status.carrier_lock);
    $fdisplay(dump, "figure loop_clock_lock %0d", cfg_bus.loop_status.clock_lock);
    $fdisplay(dump, "figure loop_status_cfo %0d", $signed(cfg_bus.loop_status.cfo));
    $fdisplay(dump, "figure loop_status_sco %0d", $signed(cfg_bus.loop_status.sco));
  endtask

  // A restart of the chain, as the front end signals it
  task automatic restart_unit();
    loop.restart = 1'b1;
    @(negedge clk);
    loop.restart = 1'b0;
    $fdisplay(dump, "reset");
    post_index.delete();
    post_word.delete();
    post_step.delete();
    post_jump.delete();
    word_in_use    = 0;
    step_in_use    = 0;
    woff           = 0;
    slip_wait      = 0;
    drift          = start_delay;
    loop.int_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  int value;

  initial begin
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "loop_track";
    end
    dump           = $fopen("track_dump.txt", "w");

    carrier_offset = 0.0;
    clock_ppm      = 0.0;
    noise_rms      = 0.0;
    symbols        = 60;
    open_until     = 2;
    preamble_every = 0;
    restart_at     = 0;
    int_offset     = 0;
    int_at         = 0;
    frac_value     = 0;
    jump_at        = 0;
    jump_samples   = 0.0;
    jump_first     = 1.0;
    start_delay    = 0.0;
    check_from     = 0;
    stop_at        = 0;
    rate_error_peak = 0.0;
    carrier_late   = 0.0;
    held_span      = -1;
    held_from      = 0;
    held_every     = 0;
    held_until     = 0;
    stale_pass     = $test$plusargs("stale_pass");
    tone_span      = -1;
    tone_gain      = 0.0;
    tone_signal    = 1'b0;
    tone_phase     = 0.0;
    tone_step      = 0.0;
    held           = 1'b0;
    held_carrier   = '0;
    if ($value$plusargs("held_span=%d", value)) held_span = value;
    if ($value$plusargs("held_from=%d", value)) held_from = value;
    if ($value$plusargs("held_every=%d", value)) held_every = value;
    if ($value$plusargs("held_until=%d", value)) held_until = value;
    if ($value$plusargs("tone_span=%d", value)) tone_span = value;
    if ($value$plusargs("tone_mgain=%d", value)) begin
      tone_gain   = real'(value) / 1000.0;
      tone_signal = 1'b1;
    end
    if ($value$plusargs("tone_milli=%d", value)) tone_gain = real'(value) / 1000.0;
    if ($value$plusargs("tone_mturns=%d", value)) tone_phase = real'(value) / 1000.0;
    if ($value$plusargs("tone_step_mturns=%d", value)) tone_step = real'(value) / 1000.0;
    if ($value$plusargs("cfo_late_mcarriers=%d", value)) carrier_late = real'(value) / 1000.0;
    if ($value$plusargs("jump_at=%d", value)) jump_at = value;
    if ($value$plusargs("jump_msamples=%d", value)) jump_samples = real'(value) / 1000.0;
    if ($value$plusargs("jump_split=%d", value)) jump_first = real'(value) / 1000.0;
    if ($value$plusargs("delay_msamples=%d", value)) start_delay = real'(value) / 1000.0;
    if ($value$plusargs("check_from=%d", value)) check_from = value;
    if ($value$plusargs("stop_at=%d", value)) stop_at = value;
    if ($value$plusargs("cfo_mcarriers=%d", value)) carrier_offset = real'(value) / 1000.0;
    if ($value$plusargs("ppm=%d", value)) clock_ppm = real'(value);
    clock_ppm_late = clock_ppm;
    if ($value$plusargs("ppm_late=%d", value)) clock_ppm_late = real'(value);
    if ($value$plusargs("noise=%d", value)) noise_rms = real'(value);
    if ($value$plusargs("symbols=%d", value)) symbols = value;
    if ($value$plusargs("open_until=%d", value)) open_until = value;
    if ($value$plusargs("preamble_every=%d", value)) preamble_every = value;
    if ($value$plusargs("restart_at=%d", value)) restart_at = value;
    if ($value$plusargs("int_at=%d", value)) int_at = value;
    if ($value$plusargs("int_offset=%d", value)) int_offset = value;
    if ($value$plusargs("frac=%d", value)) frac_value = value;

    // The plant's offset includes what the fractional and integer words remove
    carrier_offset             = carrier_offset - real'(frac_value) / 65536.0 - real'(int_offset);

    cfg_bus.cfg                = '0;
    cfg_bus.cfg.window_start   = carrier_t'(123456);
    cfg_bus.cfg.cl_kp_shift    = 5'd4;
    cfg_bus.cfg.cl_ki_shift    = 5'd10;
    cfg_bus.cfg.sl_kp_shift    = 5'd6;
    cfg_bus.cfg.sl_ki_shift    = 5'd12;
    cfg_bus.cfg.lock_threshold = 16'd1024;
    if ($value$plusargs("window=%d", value)) cfg_bus.cfg.window_start = carrier_t'(value);
    if ($value$plusargs("gi128=%d", value)) cfg_bus.cfg.gi128 = 1'(value);
    if ($value$plusargs("bw6=%d", value)) cfg_bus.cfg.bw6 = 1'(value);
    if ($value$plusargs("cl_kp=%d", value)) cfg_bus.cfg.cl_kp_shift = 5'(value);
    if ($value$plusargs("cl_ki=%d", value)) cfg_bus.cfg.cl_ki_shift = 5'(value);
    if ($value$plusargs("sl_kp=%d", value)) cfg_bus.cfg.sl_kp_shift = 5'(value);
    if ($value$plusargs("sl_ki=%d", value)) cfg_bus.cfg.sl_ki_shift = 5'(value);
    cfg_bus.seq_state  = SEQ_PULLIN;
    cfg_bus.loops_open = 1'b1;

    ns_samples         = real'(FFT_N + (cfg_bus.cfg.gi128 ? NG_1_128 : NG_1_64));
    input_per_symbol   = ns_samples * (cfg_bus.cfg.bw6 ? 8.0 / 3.0 : 2.0);
    step_per_sample    = 268435456.0 * (cfg_bus.cfg.bw6 ? 8.0 / 3.0 : 2.0);

    $fdisplay(dump, "cfg %0d %0d %0d %0d %0d %0d %0d", cfg_bus.cfg.window_start, cfg_bus.cfg.bw6,
              cfg_bus.cfg.cl_kp_shift, cfg_bus.cfg.cl_ki_shift, cfg_bus.cfg.sl_kp_shift,
              cfg_bus.cfg.sl_ki_shift, cfg_bus.cfg.lock_threshold);

    loop.boundary     = 1'b0;
    loop.bnd_framed   = 1'b0;
    loop.bnd_seq      = '0;
    loop.bnd_index    = '0;
    loop.bnd_next     = '0;
    loop.bnd_woff     = '0;
    loop.bnd_gi128    = 1'b0;
    loop.bnd_frac     = '0;
    loop.int_valid    = 1'b0;
    loop.int_cfo      = '0;
    loop.rel_valid    = 1'b0;
    loop.rel_seq      = '0;
    loop.rel_preamble = 1'b0;
    loop.restart      = 1'b0;
    cp.valid          = 1'b0;
    cp.first          = 1'b0;
    cp.last           = 1'b0;
    cp.span           = '0;
    cp.i              = '0;
    cp.q              = '0;
    cp.sign           = 1'b0;
    cp.seq            = '0;

    pilot_phase       = 0.3;
    drift             = start_delay;
    woff              = 0;
    slip_wait         = 0;
    word_in_use       = 0;
    step_in_use       = 0;
    make_list(cfg_bus.cfg.window_start);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_symbols();

    repeat (4) @(negedge clk);
    $fclose(dump);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG_CLOCKS);
    $finish;
  end

endmodule
