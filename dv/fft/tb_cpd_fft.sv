// =============================================================================
// tb_cpd_fft.sv : FFT engine testbench against NumPy
// =============================================================================

module tb_cpd_fft;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 6836;  // ps, default time unit
  localparam int unsigned ResetClocks = 16;
  localparam int unsigned LeadClocks = 200;
  localparam int unsigned MaxSymbols = 8;
  localparam int unsigned ProbeCount = 64;
  localparam int unsigned ProbeLatency = 3;
  localparam int unsigned DoneTimeout = 20000;
  localparam int unsigned SlackClocks = 80000;
  localparam int SampleMax = 32767;
  localparam int SampleMin = -32768;
  localparam real Pi = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  cpd_cfg_if cfg_bus ();
  cpd_fftw_if fftw ();
  cpd_probe_if probe ();
  cpd_release_if release_bus ();
  cpd_cell_if cells ();
  cpd_cir_if cir ();

  cpd_fft u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus),
      .fftw       (fftw),
      .probe      (probe),
      .release_bus(release_bus),
      .cells      (cells),
      .cir        (cir)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string        case_name;
  string        label;
  int unsigned  symbol_count;
  int unsigned  ready_pct;
  int unsigned  sample_clocks;
  int unsigned  errors;
  longint       cycle;
  longint       cycle_limit;
  int           in_file;
  int           out_file;

  int           sample_i         [MaxSymbols] [     FFT_N];
  int           sample_q         [MaxSymbols] [     FFT_N];
  timing_desc_t sent_desc        [MaxSymbols];
  sym_desc_t    released_desc    [MaxSymbols];
  int           drained_i        [MaxSymbols] [SPAN_CELLS];
  int           drained_q        [MaxSymbols] [SPAN_CELLS];
  longint       last_sample_cycle[MaxSymbols];
  longint       done_cycle       [MaxSymbols];

  int unsigned  sent_count;
  int unsigned  done_count;
  int unsigned  released_count;
  int unsigned  drained_count;
  int unsigned  next_span;

  // Probe bookkeeping: requests in flight and answers per symbol
  int unsigned  probe_symbol;
  bin_t         pending_bin      [         $];
  longint       pending_cycle    [         $];
  int unsigned  answer_symbol    [         $];
  bin_t         answer_bin       [         $];
  int           answer_i         [         $];
  int           answer_q         [         $];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(string message);
    $display("FAIL t=%0d cycle=%0d: %s", $time, cycle, message);
    errors++;
  endfunction

  function automatic real uniform_open();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform_open())) * $cos(2.0 * Pi * uniform_open());
  endfunction

  function automatic int saturate(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > SampleMax) return SampleMax;
    if (rounded < SampleMin) return SampleMin;
    return int'(rounded);
  endfunction

  function automatic bin_t span_to_bin(int unsigned span);
    return bin_t'((span + FFT_N - SPAN_HALF) % FFT_N);
  endfunction

  function automatic int unsigned bin_to_span(bin_t bin);
    return (int'(bin) + SPAN_HALF) % FFT_N;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus cases
  // ---------------------------------------------------------------------------
  task automatic make_symbol(int unsigned symbol);
    real tone_bin[3] = '{357.3, -1201.7, 1790.25};
    real amplitude;
    real phase;
    int impulse_at;

    for (int n = 0; n < FFT_N; n++) begin
      sample_i[symbol][n] = 0;
      sample_q[symbol][n] = 0;
    end

    case (case_name)
      "random": begin
        for (int n = 0; n < FFT_N; n++) begin
          sample_i[symbol][n] = saturate(gaussian() * SampleMax / 5.0);
          sample_q[symbol][n] = saturate(gaussian() * SampleMax / 5.0);
        end
      end

      "tone": begin
        amplitude = 0.9 * SampleMax;
        phase = 2.0 * Pi * uniform_open();
        for (int n = 0; n < FFT_N; n++) begin
          sample_i[symbol][n] =
              saturate(amplitude * $cos(2.0 * Pi * tone_bin[symbol%3] * n / FFT_N + phase));
          sample_q[symbol][n] =
              saturate(amplitude * $sin(2.0 * Pi * tone_bin[symbol%3] * n / FFT_N + phase));
        end
      end

      "impulse": begin
        impulse_at = (37 + 1013 * symbol) % FFT_N;
        sample_i[symbol][impulse_at] = 23170;
        sample_q[symbol][impulse_at] = -23170;
      end

      // Constant-envelope QPSK at full scale, the highest-power input there is
      "fullscale": begin
        for (int n = 0; n < FFT_N; n++) begin
          sample_i[symbol][n] = $urandom_range(1) ? SampleMax : SampleMin;
          sample_q[symbol][n] = $urandom_range(1) ? SampleMax : SampleMin;
        end
      end

      // Full-scale DC puts the whole growth of 4096 into one bin
      "dcmax": begin
        for (int n = 0; n < FFT_N; n++) begin
          sample_i[symbol][n] = (symbol % 2 == 0) ? SampleMax : SampleMin;
          sample_q[symbol][n] = (symbol % 3 == 1) ? SampleMax : SampleMin;
        end
      end

      "lowlevel": begin
        for (int n = 0; n < FFT_N; n++) begin
          sample_i[symbol][n] = saturate(gaussian() * 3.0);
          sample_q[symbol][n] = saturate(gaussian() * 3.0);
        end
      end

      default: begin
        fail($sformatf("unknown case %s", case_name));
      end
    endcase

    for (int n = 0; n < FFT_N; n++) begin
      $fdisplay(in_file, "%0d %0d %0d %0d", symbol, n, sample_i[symbol][n], sample_q[symbol][n]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample source, framer side
  // ---------------------------------------------------------------------------
  task automatic drive_symbols();
    timing_desc_t desc;

    repeat (LeadClocks) @(posedge clk);
    for (int unsigned symbol = 0; symbol < symbol_count; symbol++) begin
      make_symbol(symbol);
      desc.seq = seq_t'(16'hfffe + symbol);
      desc.woff = woff_t'($urandom);
      desc.gi128 = 1'b0;
      sent_desc[symbol] = desc;

      repeat (NG_1_64 * sample_clocks) @(posedge clk);
      for (int n = 0; n < FFT_N; n++) begin
        fftw.valid <= 1'b1;
        fftw.index <= bin_t'(n);
        fftw.i <= elem_sample_t'(sample_i[symbol][n]);
        fftw.q <= elem_sample_t'(sample_q[symbol][n]);
        fftw.start <= (n == 0);
        fftw.desc <= (n == 0) ? desc : timing_desc_t'($urandom);
        @(posedge clk);
        if (n == FFT_N - 1) last_sample_cycle[symbol] = cycle;

        // Idle payload is garbage, the engine must look at valid only
        fftw.valid <= 1'b0;
        fftw.start <= 1'b0;
        fftw.index <= bin_t'($urandom);
        fftw.i <= elem_sample_t'($urandom);
        fftw.q <= elem_sample_t'($urandom);
        repeat (sample_clocks - 1) @(posedge clk);
      end
      sent_count++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Acquisition side: done, probe pass, release
  // ---------------------------------------------------------------------------
  task automatic acquire();
    sym_desc_t   desc;
    int unsigned span;

    // Requests before the first result is held must get no response
    repeat (LeadClocks / 2) @(posedge clk);
    for (int p = 0; p < 4; p++) begin
      probe.req <= 1'b1;
      probe.bin <= bin_t'($urandom);
      @(posedge clk);
    end
    probe.req <= 1'b0;
    repeat (ProbeLatency + 4) @(posedge clk);
    if (answer_bin.size() != 0) fail("probe answered outside a probe pass");
    pending_bin.delete();
    pending_cycle.delete();

    for (int unsigned symbol = 0; symbol < symbol_count; symbol++) begin
      while (!release_bus.done) @(posedge clk);
      done_cycle[symbol] = cycle;
      if (release_bus.done_desc !== sent_desc[symbol]) begin
        fail($sformatf(
             "symbol %0d done_desc %h, sent %h", symbol, release_bus.done_desc, sent_desc[symbol]));
      end
      desc = '0;
      desc.exponent = release_bus.done_exponent;
      $fdisplay(out_file, "E %0d %0d", symbol, release_bus.done_exponent);
      @(posedge clk);

      // The probe port is only used while no drain runs
      while (drained_count < symbol) @(posedge clk);

      // Probe pass, back to back with a few gaps
      probe_symbol = symbol;
      for (int p = 0; p < ProbeCount; p++) begin
        span = (p == 0) ?
            0 : (p == 1) ? SPAN_CELLS - 1 : (p == 2) ? SPAN_HALF : $urandom_range(SPAN_CELLS - 1);
        probe.req <= 1'b1;
        probe.bin <= span_to_bin(span);
        @(posedge clk);
        if (p % 16 == 15) begin
          probe.req <= 1'b0;
          probe.bin <= bin_t'($urandom);
          @(posedge clk);
        end
      end
      probe.req <= 1'b0;
      probe.bin <= bin_t'($urandom);
      repeat (ProbeLatency + 4) @(posedge clk);
      if (pending_bin.size() != 0) begin
        fail($sformatf("symbol %0d: %0d probe requests unanswered", symbol, pending_bin.size()));
        pending_bin.delete();
        pending_cycle.delete();
      end

      if (cfg_bus.fft_status.exponent !== desc.exponent) begin
        fail($sformatf(
             "status exponent %0d, done exponent %0d", cfg_bus.fft_status.exponent, desc.exponent));
      end

      // Release with a full descriptor
      desc.seq = release_bus.done_desc.seq;
      desc.lidx = lidx_t'($urandom_range(447));
      desc.preamble = 1'b0;
      desc.rc_enable = 1'(symbol % 2);
      desc.gi128 = 1'b0;
      desc.cpe = phase_t'($urandom);
      desc.woff = sent_desc[symbol].woff;
      desc.flush = 1'b0;
      released_desc[symbol] = desc;
      release_bus.valid <= 1'b1;
      release_bus.desc  <= desc;
      do @(posedge clk); while (!release_bus.ready);
      release_bus.valid <= 1'b0;
      release_bus.desc  <= sym_desc_t'({$urandom, $urandom, $urandom});
      released_count++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Probe responses
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (probe.req) begin
        pending_bin.push_back(probe.bin);
        pending_cycle.push_back(cycle);
      end
      if ($isunknown(probe.rsp_valid)) begin
        fail("probe rsp_valid unknown");
      end else if (probe.rsp_valid) begin
        if (pending_bin.size() == 0) begin
          fail("probe response without request");
        end else begin
          if (cycle - pending_cycle[0] != ProbeLatency) begin
            fail($sformatf("probe latency %0d", cycle - pending_cycle[0]));
          end
          answer_symbol.push_back(probe_symbol);
          answer_bin.push_back(pending_bin[0]);
          answer_i.push_back(int'(probe.rsp_i));
          answer_q.push_back(int'(probe.rsp_q));
          void'(pending_bin.pop_front());
          void'(pending_cycle.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain sink
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cells.ready <= 1'b0;
    end else begin
      cells.ready <= ($urandom_range(99) < ready_pct);

      if ($isunknown(cells.valid)) begin
        fail("cells.valid unknown");
      end else if (cells.valid && cells.ready) begin
        if (drained_count >= released_count) begin
          fail("cell drained before its release");
        end else if (int'(cells.span) != next_span) begin
          fail($sformatf("span %0d, expected %0d", cells.span, next_span));
        end else begin
          if (cells.first !== (next_span == 0))
            fail($sformatf("first wrong at span %0d", next_span));
          if (cells.last !== (next_span == SPAN_CELLS - 1)) begin
            fail($sformatf("last wrong at span %0d", next_span));
          end
          if (next_span == 0 && cells.desc !== released_desc[drained_count]) begin
            fail($sformatf(
                 "symbol %0d desc %h, released %h",
                 drained_count,
                 cells.desc,
                 released_desc[drained_count]
                 ));
          end
          if ($isunknown({cells.i, cells.q}))
            fail($sformatf("unknown cell at span %0d", next_span));
          drained_i[drained_count][next_span] = int'(cells.i);
          drained_q[drained_count][next_span] = int'(cells.q);
          $fdisplay(out_file, "C %0d %0d %0d %0d", drained_count, next_span, cells.i, cells.q);
          if (next_span == SPAN_CELLS - 1) begin
            next_span = 0;
            drained_count++;
          end else begin
            next_span++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events and watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cfg_bus.fft_events !== '0) begin
      fail($sformatf("unexpected fft_events %b", cfg_bus.fft_events));
    end
    if (cycle > cycle_limit) begin
      fail($sformatf("watchdog: %0d of %0d symbols drained", drained_count, symbol_count));
      $fatal(1, "watchdog");
    end
    if (sent_count > done_count && cycle > last_sample_cycle[done_count] + DoneTimeout) begin
      fail($sformatf("symbol %0d: no done within %0d clocks", done_count, DoneTimeout));
      $fatal(1, "watchdog");
    end
    if (rst_n && release_bus.done === 1'b1) done_count <= done_count + 1;
  end

  // ---------------------------------------------------------------------------
  // Probe answers against the drain
  // ---------------------------------------------------------------------------
  task automatic check_probes();
    int unsigned span;
    int unsigned checked = 0;

    for (int a = 0; a < answer_bin.size(); a++) begin
      span = bin_to_span(answer_bin[a]);
      if (span >= SPAN_CELLS) continue;
      checked++;
      if (answer_i[a] != drained_i[answer_symbol[a]][span] ||
          answer_q[a] != drained_q[answer_symbol[a]][span]) begin
        fail($sformatf(
             "symbol %0d bin %0d: probe (%0d, %0d), drain (%0d, %0d)",
             answer_symbol[a],
             answer_bin[a],
             answer_i[a],
             answer_q[a],
             drained_i[answer_symbol[a]][span],
             drained_q[answer_symbol[a]][span]
             ));
      end
    end
    if (checked != ProbeCount * symbol_count) begin
      fail($sformatf("%0d probe answers checked, %0d expected", checked, ProbeCount * symbol_count
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    static longint latency = 0;

    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    if (!$value$plusargs("label=%s", label)) label = case_name;
    if (!$value$plusargs("symbols=%d", symbol_count)) symbol_count = 3;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("sample_clocks=%d", sample_clocks)) sample_clocks = 8;
    if (symbol_count > MaxSymbols) symbol_count = MaxSymbols;
    cycle_limit = LeadClocks + symbol_count * (FFT_N + NG_1_64) * sample_clocks + SlackClocks;

    errors = 0;
    cycle = 0;
    sent_count = 0;
    done_count = 0;
    released_count = 0;
    drained_count = 0;
    next_span = 0;
    probe_symbol = 0;
    in_file = $fopen("fft_in.txt", "w");
    out_file = $fopen("fft_out.txt", "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open output files");
    $display("case %s, %0d symbols, ready %0d%%, one sample every %0d clocks", case_name,
             symbol_count, ready_pct, sample_clocks);

    // Configuration is all zero apart from the enable
    cfg_bus.cfg = '0;
    cfg_bus.cfg.enable = 1'b1;
    cfg_bus.seq_state = SEQ_IDLE;
    cfg_bus.loops_open = 1'b1;

    rst_n = 1'b0;
    fftw.valid = 1'b0;
    fftw.start = 1'b0;
    fftw.index = '0;
    fftw.i = '0;
    fftw.q = '0;
    fftw.desc = '0;
    probe.req = 1'b0;
    probe.bin = '0;
    release_bus.valid = 1'b0;
    release_bus.desc = '0;
    release_bus.drop = 1'b0;
    cir.grid_valid = 1'b0;
    cir.grid_i = '0;
    cir.grid_q = '0;
    cir.grid_last = 1'b0;
    cir.cir_ready = 1'b1;
    repeat (ResetClocks) @(posedge clk);
    rst_n <= 1'b1;

    fork
      drive_symbols();
      acquire();
    join_none

    while (drained_count < symbol_count) @(posedge clk);
    repeat (20) @(posedge clk);

    check_probes();
    if (cfg_bus.fft_status.overrun_sticky !== 1'b0) fail("overrun sticky set");
    for (int unsigned symbol = 0; symbol < symbol_count; symbol++) begin
      if (done_cycle[symbol] - last_sample_cycle[symbol] > latency) begin
        latency = done_cycle[symbol] - last_sample_cycle[symbol];
      end
    end
    $display("FIGURE fft_done_latency_%s_clocks %0d", label, latency);
    $fclose(in_file);
    $fclose(out_file);

    if (errors == 0) $display("TEST PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
