// =============================================================================
// tb_cpd_ts.sv : time synchronizer testbench
// =============================================================================

module tb_cpd_ts;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 2000000;
  localparam int unsigned MAX_SAMPLES = 80000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_sample_if #(.WIDTH(ELEM_W)) in ();
  cpd_fftw_if fftw ();
  cpd_loop_if loop ();

  cpd_ts u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus.ts),
      .in     (in.snk),
      .fftw   (fftw.framer),
      .loop   (loop.framer)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned errors;
  int unsigned gap_min;
  int unsigned gap_max;

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Sample source
  // ---------------------------------------------------------------------------

  // Samples are driven on the falling edge and held for one clock. The number
  // of the last sample lets the monitors place every registered output.
  int unsigned        sample_count;
  int unsigned        last_sample;
  logic               use_stimulus;
  logic        [15:0] stimulus_i   [MAX_SAMPLES];
  logic        [15:0] stimulus_q   [MAX_SAMPLES];

  function automatic logic [15:0] pattern_i(input int unsigned number);
    return 16'(number);
  endfunction

  function automatic logic [15:0] pattern_q(input int unsigned number);
    return 16'(number * 7 + 3) ^ 16'h5a5a;
  endfunction

  task automatic send_samples(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      @(negedge clk);
      in.valid    = 1'b1;
      last_sample = sample_count;
      if (use_stimulus) begin
        in.i = stimulus_i[sample_count];
        in.q = stimulus_q[sample_count];
      end else begin
        in.i = pattern_i(sample_count);
        in.q = pattern_q(sample_count);
      end
      sample_count++;
      @(negedge clk);
      in.valid = 1'b0;
      repeat ($urandom_range(gap_max, gap_min) - 1) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Framing reference
  // ---------------------------------------------------------------------------

  // The reference walks the symbols from the configured timing. Each boundary
  // applies the slip requested since the previous one.
  int          ng;
  int          ns;
  int          next_boundary;
  int          next_useful;
  int          symbol_number;
  int          woff_expected;
  int          slip_request;
  int unsigned boundaries_seen;
  int unsigned reports_checked;
  int unsigned samples_framed;
  int unsigned symbols_framed;
  logic        check_framing;

  task automatic framing_start(input int timing, input logic gi128);
    ng            = gi128 ? NG_1_128 : NG_1_64;
    ns            = FFT_N + ng;
    next_useful   = timing;
    next_boundary = timing - ng;
    symbol_number = 0;
    woff_expected = 0;
    slip_request  = 0;
    // a boundary before sample 0 is skipped
    if (next_boundary < 0) begin
      next_boundary = next_boundary + ns;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && check_framing) begin
      int n;
      n = last_sample;
      if (loop.boundary) begin
        boundaries_seen++;
        if (n != next_boundary) begin
          fail($sformatf("boundary after sample %0d, expected %0d", n, next_boundary));
        end
        woff_expected += slip_request;
        next_useful   = n + ng + slip_request;
        next_boundary = next_useful + FFT_N;
        slip_request  = 0;
        if (loop.bnd_framed !== 1'b1 || loop.bnd_index !== elem_index_t'(n)
            || loop.bnd_next !== elem_index_t'(next_boundary)
            || loop.bnd_woff !== woff_t'(woff_expected) || loop.bnd_seq !== seq_t'(symbol_number)
            || loop.bnd_gi128 !== (ng == NG_1_128)) begin
          fail($sformatf(
               "report at %0d: framed %0d seq %0d index %0d next %0d woff %0d, expected seq %0d next %0d woff %0d",
               n,
               loop.bnd_framed,
               loop.bnd_seq,
               loop.bnd_index,
               loop.bnd_next,
               loop.bnd_woff,
               symbol_number,
               next_boundary,
               woff_expected
               ));
        end
        reports_checked++;
      end
      if (fftw.valid) begin
        automatic int index = n - next_useful;
        samples_framed++;
        if (index < 0 || index >= FFT_N) begin
          fail($sformatf("sample %0d framed outside the useful part at %0d", n, next_useful));
        end else begin
          if (fftw.index !== BIN_W'(index)) begin
            fail($sformatf("sample %0d index %0d, expected %0d", n, fftw.index, index));
          end
          if (fftw.i !== pattern_i(n) || fftw.q !== pattern_q(n)) begin
            fail($sformatf("sample %0d data %h %h", n, fftw.i, fftw.q));
          end
          if (fftw.start !== (index == 0)) begin
            fail($sformatf("sample %0d start %0d", n, fftw.start));
          end
          if (fftw.start) begin
            symbols_framed++;
            if (fftw.desc.seq !== SEQ_W'(symbol_number)
                || fftw.desc.woff !== WOFF_W'(woff_expected)
                || fftw.desc.gi128 !== (ng == NG_1_128)) begin
              fail($sformatf(
                   "symbol %0d descriptor %p, woff expected %0d",
                   symbol_number,
                   fftw.desc,
                   woff_expected
                   ));
            end
          end
          if (index == FFT_N - 1) begin
            symbol_number++;
            next_useful = next_useful + ns;
          end
        end
      end
    end
  end

  int          first_start;

  // Ratio reports of framed symbols, with the last useful sample they belong to
  int          ratio_file;
  int unsigned last_useful     [$];
  int unsigned last_seqs       [$];
  int unsigned ratio_reports;
  time         last_time       [$];
  time         ratio_delay_max;
  seq_t        current_seq;

  // In automatic mode the last sample in time is written a back-off before
  // the end, and the ratio belongs to the sample a back-off later.
  int          backoff;

  always_comb begin
    backoff = 0;
    if (!cfg_bus.cfg.manual) begin
      backoff = cfg_bus.ts_status.gi128 ? NG_1_128 / 16 : NG_1_64 / 16;
    end
  end

  always @(negedge clk) begin
    if (rst_n && fftw.valid && fftw.index == BIN_W'(FFT_N - 1 - backoff)) begin
      last_useful.push_back(last_sample + backoff);
      last_time.push_back($time);
      last_seqs.push_back(int'(current_seq));
    end
    if (rst_n && loop.ratio_valid) begin
      if (last_useful.size() == 0) begin
        fail("ratio reported without a framed symbol");
      end else begin
        while (last_seqs.size() > 1 && last_seqs[0] != int'(loop.ratio_seq)) begin
          void'(last_seqs.pop_front());
          void'(last_useful.pop_front());
          void'(last_time.pop_front());
        end
        if (last_seqs[0] != int'(loop.ratio_seq)) begin
          fail($sformatf("ratio for symbol %0d, none framed", loop.ratio_seq));
        end
        $fdisplay(ratio_file, "ratio %0d %0d %0d %0d", loop.ratio_seq, loop.ratio, last_useful[0],
                  cfg_bus.ts_status.gi128);
        if ($time - last_time[0] > ratio_delay_max) begin
          ratio_delay_max = $time - last_time[0];
        end
        void'(last_seqs.pop_front());
        void'(last_useful.pop_front());
        void'(last_time.pop_front());
        ratio_reports++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && fftw.valid && fftw.start) begin
      current_seq = fftw.desc.seq;
    end
  end

  always @(negedge clk) begin
    if (rst_n && fftw.start && first_start < 0) begin
      first_start = last_sample;
    end
  end

  // Automatic framing log for the framing check
  int  frame_file;
  time strobe_time     [MAX_SAMPLES];
  int  event_latency;
  int  event_samples;

  time spacing_min;
  time previous_strobe;

  always @(posedge clk) begin
    if (rst_n && in.valid) begin
      strobe_time[last_sample] = $time;
      if (last_sample > 0 && $time - previous_strobe < spacing_min) begin
        spacing_min = $time - previous_strobe;
      end
      previous_strobe = $time;
    end
  end

  always @(negedge clk) begin
    if (rst_n && frame_file != 0) begin
      if (loop.boundary) begin
        $fdisplay(frame_file, "b %0d %0d %0d %0d %0d %0d %0d %0d", last_sample, loop.bnd_framed,
                  loop.bnd_seq, loop.bnd_index, loop.bnd_next, loop.bnd_woff, loop.bnd_gi128,
                  loop.bnd_frac);
      end
      if (fftw.valid) begin
        $fdisplay(frame_file, "w %0d %0d %0d %0d %0d", fftw.start, fftw.index, fftw.i, fftw.q,
                  fftw.desc.seq);
      end
      if (loop.ratio_valid) begin
        $fdisplay(frame_file, "r %0d %0d %0d", loop.ratio_seq, loop.ratio, loop.ratio_offset);
      end
    end
  end

  // Samples and clocks from the end of the acquiring window to the event
  always @(negedge clk) begin
    if (rst_n && u_dut.guard_event) begin
      automatic int length = FFT_N + (cfg_bus.ts_status.gi128 ? NG_1_128 : NG_1_64);
      automatic int window_last = ((last_sample + 1) / length) * length - 1;
      if ((last_sample + 1) % length == 0) begin
        window_last = last_sample;
      end
      event_samples = last_sample - window_last;
      event_latency = int'(($time - strobe_time[window_last]) / 10);
    end
  end

  // ---------------------------------------------------------------------------
  // Manual framing runs
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n        = 1'b1;
    sample_count = 0;
    last_sample  = 0;
    first_start  = -1;
  endtask

  task automatic framing_run(input int timing, input logic gi128, input int unsigned symbols);
    int unsigned expected_boundaries;
    cfg_bus.cfg.manual     = 1'b1;
    cfg_bus.cfg.gi128      = gi128;
    cfg_bus.cfg.man_timing = TIMING_W'(timing);
    check_framing          = 1'b0;
    apply_reset();
    framing_start(timing, gi128);
    boundaries_seen = 0;
    samples_framed  = 0;
    symbols_framed  = 0;
    check_framing   = 1'b1;
    send_samples(timing + symbols * ns);
    repeat (4) @(negedge clk);
    check_framing = 1'b0;
    expected_boundaries = (timing >= ng) ? symbols + 1 : symbols;
    if (symbols_framed != symbols || samples_framed != symbols * FFT_N) begin
      fail($sformatf(
           "timing %0d: %0d symbols and %0d samples framed", timing, symbols_framed, samples_framed
           ));
    end
    if (boundaries_seen != expected_boundaries) begin
      fail($sformatf(
           "timing %0d: %0d boundaries, expected %0d", timing, boundaries_seen, expected_boundaries
           ));
    end
    $display("framing timing %0d guard %0d: %0d symbols, %0d boundaries", timing, ng,
             symbols_framed, boundaries_seen);
  endtask

  // Slip requests at random points of the symbol, late and early
  task automatic slip_run(input logic gi128);
    cfg_bus.cfg.manual     = 1'b1;
    cfg_bus.cfg.gi128      = gi128;
    cfg_bus.cfg.man_timing = TIMING_W'(100);
    check_framing          = 1'b0;
    apply_reset();
    framing_start(100, gi128);
    check_framing = 1'b1;
    send_samples(100 + ns);
    for (int step = 0; step < 6; step++) begin
      automatic logic late = (step % 3) != 2;
      automatic int samples = (step * 3) % 8 + 1;
      send_samples($urandom_range(ns - 200, 100));
      @(negedge clk);
      loop.slip_valid = 1'b1;
      loop.slip_late  = late;
      loop.slip_count = SLIP_CNT_W'(samples);
      slip_request    = late ? samples : -samples;
      @(negedge clk);
      loop.slip_valid = 1'b0;
      send_samples(ns);
    end
    send_samples(ns);
    check_framing = 1'b0;
    if (woff_expected != -3) begin
      fail($sformatf("slips moved the window by %0d", woff_expected));
    end
    $display("slips guard %0d: %0d symbols, window offset %0d", ng, symbol_number, woff_expected);
  endtask

  // Restart in mid-symbol: the run starts again from the next sample, with
  // the sequence number from 0
  task automatic restart_run(input int timing, input logic gi128);
    cfg_bus.cfg.manual     = 1'b1;
    cfg_bus.cfg.gi128      = gi128;
    cfg_bus.cfg.man_timing = TIMING_W'(timing);
    check_framing          = 1'b0;
    apply_reset();
    framing_start(timing, gi128);
    check_framing = 1'b1;
    send_samples(timing + 2 * ns + $urandom_range(ns - 1));
    check_framing = 1'b0;
    @(negedge clk);
    loop.restart = 1'b1;
    @(negedge clk);
    loop.restart = 1'b0;
    sample_count = 0;
    framing_start(timing, gi128);
    symbols_framed = 0;
    check_framing  = 1'b1;
    send_samples(timing + 2 * ns);
    repeat (4) @(negedge clk);
    check_framing = 1'b0;
    if (symbols_framed != 2) begin
      fail($sformatf("restart: %0d symbols framed after it, expected 2", symbols_framed));
    end
  endtask

  // Period marks before framing in automatic mode, on noise that never
  // acquires, then again from sample 0 after a restart
  int unsigned marks_seen;
  int unsigned marks_expected;
  logic        check_marks;

  always @(negedge clk) begin
    if (rst_n && check_marks && (loop.boundary || loop.period_mark)) begin
      if (loop.boundary) begin
        fail("boundary reported while nothing is framed");
      end
      marks_seen++;
      if (loop.bnd_framed !== 1'b0 || (last_sample % ns) != 0 || last_sample == 0
          || loop.bnd_index !== elem_index_t'(last_sample)
          || loop.bnd_next !== elem_index_t'(last_sample + ns)
          || loop.bnd_seq !== seq_t'(last_sample / ns)) begin
        fail($sformatf(
             "mark after sample %0d: framed %0d seq %0d index %0d next %0d",
             last_sample,
             loop.bnd_framed,
             loop.bnd_seq,
             loop.bnd_index,
             loop.bnd_next
             ));
      end
    end
  end

  task automatic marks_run(input logic gi128);
    cfg_bus.cfg.manual          = 1'b0;
    cfg_bus.cfg.guard_auto      = 1'b0;
    cfg_bus.cfg.gi128           = gi128;
    cfg_bus.cfg.guard_threshold = 16'hffff;
    ng                          = gi128 ? NG_1_128 : NG_1_64;
    ns                          = FFT_N + ng;
    check_marks                 = 1'b0;
    apply_reset();
    marks_seen  = 0;
    check_marks = 1'b1;
    send_samples(3 * ns + 17);
    marks_expected = 3;
    @(negedge clk);
    loop.restart = 1'b1;
    @(negedge clk);
    loop.restart = 1'b0;
    sample_count = 0;
    send_samples(2 * ns + 5);
    marks_expected += 2;
    repeat (4) @(negedge clk);
    check_marks = 1'b0;
    if (marks_seen != marks_expected) begin
      fail($sformatf("%0d marks, expected %0d", marks_seen, marks_expected));
    end
    $display("marks guard %0d: %0d", ng, marks_seen);
  endtask

  // Slips in mid-symbol once automatic framing runs, logged with the number
  // of the last sample before the request
  int slip_count;

  task automatic auto_slips(input int total);
    for (int number = 0; number < total; number++) begin
      automatic logic late = (number % 3) != 2;
      automatic int samples = (number % 4 == 3) ? 3 : 1;
      @(negedge clk iff loop.boundary);
      repeat ($urandom_range(3000, 300)) @(negedge clk iff in.valid);
      @(negedge clk);
      loop.slip_valid = 1'b1;
      loop.slip_late  = late;
      loop.slip_count = SLIP_CNT_W'(samples);
      $fdisplay(frame_file, "s %0d %0d %0d", late, last_sample, samples);
      @(negedge clk);
      loop.slip_valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Correlator run on a model stimulus
  // ---------------------------------------------------------------------------
  task automatic correlator_run();
    string      options;
    string      case_name;
    string      command;
    int         file;
    int         count;
    int         expected_found;
    int         expected_gi128;
    int         expected_timing;
    int         expected_cfo;
    int         expected_metric;
    int         true_timing;
    real        true_cfo;
    real        cfo_bound;
    int         timing_error;
    real        cfo_error;
    ts_status_t status;
    logic       automatic_mode;
    logic       expect_none;
    logic       fixed_guard;
    int         fixed_gi128;
    int         threshold;

    if (!$value$plusargs("model=%s", options)) begin
      fail("no model options");
      return;
    end
    automatic_mode = $test$plusargs("auto");
    expect_none    = $test$plusargs("expect_none");
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "corr";
    end
    fixed_guard = $value$plusargs("fixed_gi128=%d", fixed_gi128);
    command = {"python3 \"$CPD_ROOT/dv/ts/ts_model.py\" ", options};
    if ($system(command) != 0) begin
      fail($sformatf("model failed: %s", command));
      return;
    end
    $readmemh("stimulus_i.hex", stimulus_i);
    $readmemh("stimulus_q.hex", stimulus_q);
    file = $fopen("expected.txt", "r");
    if (file == 0) begin
      fail("expected.txt missing");
      return;
    end
    if ($fscanf(
            file,
            "%d %d %d %d %d %d %d %f %f",
            count,
            expected_found,
            expected_gi128,
            expected_timing,
            expected_cfo,
            expected_metric,
            true_timing,
            true_cfo,
            cfo_bound
        ) != 9) begin
      fail("expected.txt unreadable");
      $fclose(file);
      return;
    end
    $fclose(file);

    cfg_bus.cfg.manual          = !automatic_mode;
    cfg_bus.cfg.guard_auto      = !fixed_guard;
    cfg_bus.cfg.gi128           = fixed_guard && (fixed_gi128 == 1);
    cfg_bus.cfg.man_timing      = '0;
    cfg_bus.cfg.guard_threshold = 16'(int'(0.6 * 65536));
    if ($value$plusargs("threshold=%d", threshold)) begin
      cfg_bus.cfg.guard_threshold = 16'(threshold);
    end
    use_stimulus = 1'b1;
    gap_min                     = 4;
    gap_max                     = 12;
    void'($value$plusargs("gap_min=%d", gap_min));
    void'($value$plusargs("gap_max=%d", gap_max));
    event_latency = -1;
    spacing_min   = 1000;
    event_samples = -1;
    apply_reset();
    if ($test$plusargs("reset_first")) begin
      // a reset once the guard is found must clear the status, and the run
      // then starts again from the first sample
      send_samples(count);
      repeat (100) @(negedge clk);
      if (!cfg_bus.ts_status.guard_found) begin
        fail("guard not found before the reset");
      end
      apply_reset();
      @(negedge clk);
      if (cfg_bus.ts_status !== '0 || cfg_bus.ts_events !== '0 || fftw.valid) begin
        fail($sformatf("status %p after reset", cfg_bus.ts_status));
      end
    end
    if (automatic_mode) begin
      frame_file = $fopen("framed.txt", "w");
    end
    if ($value$plusargs("auto_slips=%d", slip_count)) begin
      fork
        auto_slips(slip_count);
      join_none
    end
    send_samples(count);
    repeat (100) @(negedge clk);
    if (frame_file != 0) begin
      $fclose(frame_file);
      frame_file = 0;
    end
    status = cfg_bus.ts_status;

    if (status.guard_found !== 1'(expected_found) || status.gi128 !== 1'(expected_gi128)
        || status.timing !== TIMING_W'(expected_timing)
        || status.frac_cfo !== PHASE_W'(expected_cfo)
        || status.corr_metric !== 16'(expected_metric)) begin
      fail($sformatf(
           "status %p, model %0d %0d %0d %0d %0d",
           status,
           expected_found,
           expected_gi128,
           expected_timing,
           expected_cfo,
           expected_metric
           ));
    end
    if (expect_none) begin
      if (status.guard_found) begin
        fail("guard found where the model finds none");
      end
      $display("FIGURE ts_corr_metric_%s %0.4f", case_name, $itor(status.corr_metric) / 65536.0);
      return;
    end
    if (!status.guard_found) begin
      fail("guard not found");
      return;
    end
    ns = FFT_N + (status.gi128 ? NG_1_128 : NG_1_64);
    timing_error = int'(status.timing) - true_timing;
    if (timing_error > ns / 2) timing_error -= ns;
    if (timing_error < -ns / 2) timing_error += ns;
    // half a carrier either way is the same offset
    cfo_error = $itor($signed(status.frac_cfo)) / 65536.0 + true_cfo;
    while (cfo_error > 0.5) cfo_error -= 1.0;
    while (cfo_error < -0.5) cfo_error += 1.0;
    $display("FIGURE ts_timing_error_samples_%s %0d", case_name, timing_error);
    $display("FIGURE ts_cfo_error_carriers_%s %0.5f", case_name, cfo_error);
    $display("FIGURE ts_corr_metric_%s %0.4f", case_name, $itor(status.corr_metric) / 65536.0);
    if (timing_error > 1 || timing_error < -1) begin
      fail($sformatf("timing %0d, truth %0d", status.timing, true_timing));
    end
    if (cfo_error > cfo_bound || cfo_error < -cfo_bound) begin
      fail($sformatf("CFO error %f carriers beyond %f", cfo_error, cfo_bound));
    end
    if (automatic_mode) begin
      // framing must start on a useful part at the reported timing
      // framing starts on the timing known at detection, within a sample of the final one
      automatic int offset = (first_start + ns - int'(status.timing)) % ns;
      if (first_start < 0) begin
        fail("automatic mode framed nothing");
      end else if (offset > 1 && offset < ns - 1) begin
        fail($sformatf("framing started at sample %0d, timing %0d", first_start, status.timing));
      end
      $display("FIGURE ts_auto_first_framed_sample_%s %0d", case_name, first_start);
      $display("FIGURE ts_event_latency_clocks_%s %0d", case_name, event_latency);
      $display("FIGURE ts_strobe_spacing_min_clocks_%s %0d", case_name, spacing_min / 10);
      $display("FIGURE ts_event_samples_after_window_%s %0d", case_name, event_samples);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors             = 0;
    reports_checked    = 0;
    ratio_reports      = 0;
    ratio_delay_max    = 0;
    ratio_file         = $fopen("ratio.txt", "w");
    frame_file         = 0;
    check_marks        = 1'b0;
    gap_min            = 8;
    gap_max            = 8;
    sample_count       = 0;
    last_sample        = 0;
    check_framing      = 1'b0;
    use_stimulus       = 1'b0;
    in.valid           = 1'b0;
    in.i               = '0;
    in.q               = '0;
    loop.nco_word      = '0;
    loop.step_corr     = '0;
    loop.slip_valid    = 1'b0;
    loop.slip_late     = 1'b0;
    loop.slip_count    = SLIP_CNT_W'(1);
    loop.cpe_valid     = 1'b0;
    loop.cpe           = '0;
    loop.restart       = 1'b0;
    cfg_bus.cfg        = '0;
    cfg_bus.cfg.enable = 1'b1;
    cfg_bus.seq_state  = SEQ_LOCKED;
    cfg_bus.loops_open = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "ts_framing";
    end

    case (test_name)
      "ts_framing": begin
        gap_min = 4;
        gap_max = 12;
        framing_run(200, 1'b0, 3);
        framing_run(200, 1'b1, 3);
        framing_run(0, 1'b0, 2);
        framing_run(20, 1'b0, 2);
        framing_run(64, 1'b0, 2);
        framing_run(31, 1'b1, 2);
        framing_run(32, 1'b1, 2);
        framing_run(5000, 1'b0, 2);
        framing_run(8191, 1'b1, 2);
        // reset in mid-symbol, then a new run from the first sample after it
        cfg_bus.cfg.man_timing = 13'd300;
        apply_reset();
        send_samples(2000);
        framing_run(300, 1'b0, 2);
      end
      "ts_slip": begin
        gap_min = 4;
        gap_max = 10;
        slip_run(1'b0);
        slip_run(1'b1);
      end
      "ts_corr": begin
        correlator_run();
      end
      "ts_restart": begin
        gap_min = 4;
        gap_max = 9;
        restart_run(200, 1'b0);
        restart_run(40, 1'b1);
        marks_run(1'b0);
        marks_run(1'b1);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    $display("FIGURE ts_reports_checked %0d", reports_checked);
    $display("FIGURE ts_ratio_reports %0d", ratio_reports);
    $display("FIGURE ts_ratio_delay_clocks %0d", ratio_delay_max / 10);
    $fclose(ratio_file);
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
