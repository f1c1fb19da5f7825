// =============================================================================
// tb_cpd_fft_unit.sv : FFT engine unit tests, control and handshakes
// =============================================================================

module tb_cpd_fft_unit;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 6836;  // ps
  localparam int unsigned Slots = 16;
  localparam int unsigned ProbeLatency = 3;
  localparam int unsigned GuardClocks = 512;
  localparam int unsigned ElemSpacing = 8;
  localparam longint Watchdog = 2_000_000;
  localparam real Pi = 3.14159265358979323846;
  localparam real MinSqnrDb = 60.0;
  localparam int unsigned ExpOffset = 9;  // DFT = mantissa * 2^(exponent - 9)
  localparam int unsigned CirN = 1024;
  localparam int unsigned GridSlots = 16;
  localparam int GridMax = 131071;
  localparam int GridMin = -131072;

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
  string        test_name;
  int unsigned  errors;
  longint       cycle;
  int           dump_file;
  int unsigned  ready_pct;
  int           probe_first;

  int           sample_i        [     Slots] [FFT_N];
  int           sample_q        [     Slots] [FFT_N];
  timing_desc_t sent_desc       [     Slots];
  longint       complete_cycle  [     Slots];

  real          cos_table       [     FFT_N];
  real          sin_table       [     FFT_N];

  // Transform completions seen on the release port
  timing_desc_t done_desc_q     [         $];
  int unsigned  done_exp_q      [         $];
  longint       done_cycle_q    [         $];
  longint       last_done_cycle;
  int unsigned  overrun_count;

  // Drain collection
  int           drain_i         [SPAN_CELLS];
  int           drain_q         [SPAN_CELLS];
  int unsigned  drain_count;
  sym_desc_t    drain_desc;
  logic         drain_seen_last;

  // CIR slot: grids sent, streams collected
  int           grid_i          [ GridSlots] [ CirN];
  int           grid_q          [ GridSlots] [ CirN];
  int unsigned  cir_ready_pct;
  longint       release_cycle;
  int unsigned  cir_expect_q    [         $];
  int           cir_got_i       [      CirN];
  int           cir_got_q       [      CirN];
  int unsigned  cir_count;
  int unsigned  cir_exponent;
  int unsigned  cir_done_count;
  int unsigned  cir_abort_count;
  longint       cir_first_cycle;
  longint       cir_last_cycle;
  longint       grid_end_cycle;

  // Probe bookkeeping
  bin_t         probe_bin_q     [         $];
  longint       probe_cycle_q   [         $];
  int           probe_rsp_i     [         $];
  int           probe_rsp_q     [         $];

  // Drops seen on the release port, and the drain each release opens
  int unsigned  drop_count;
  longint       drop_cycle;
  longint       fill_end_cycle;
  logic         drain_open;

  task automatic fail(input string message);
    errors++;
    $display("FAIL %s (cycle %0d)", message, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle count and watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(
              release_bus.done
          ) || $isunknown(
              cells.valid
          ) || $isunknown(
              probe.rsp_valid
          ) || $isunknown(
              release_bus.ready
          ) || $isunknown(
              cfg_bus.fft_events
          )) begin
        fail("control output unknown");
      end
      if (release_bus.done === 1'b1) begin
        done_desc_q.push_back(release_bus.done_desc);
        done_exp_q.push_back(int'(release_bus.done_exponent));
        done_cycle_q.push_back(cycle);
      end
      if (cfg_bus.fft_events[EV_OVERRUN] === 1'b1) begin
        overrun_count++;
      end
      if ((cfg_bus.fft_events & ~(IRQ_W'(1) << EV_OVERRUN)) !== '0) begin
        fail("event other than overrun");
      end
    end
  end

  // Probe responses must come exactly ProbeLatency clocks after their request
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (probe.rsp_valid === 1'b1) begin
        if (probe_cycle_q.size() == 0) begin
          fail("probe response without request");
        end else begin
          if (cycle - probe_cycle_q[0] != ProbeLatency) begin
            fail($sformatf("probe latency %0d", cycle - probe_cycle_q[0]));
          end
          void'(probe_cycle_q.pop_front());
          probe_rsp_i.push_back(int'(probe.rsp_i));
          probe_rsp_q.push_back(int'(probe.rsp_q));
        end
      end else if (probe_cycle_q.size() != 0 && cycle - probe_cycle_q[0] >= ProbeLatency) begin
        fail("probe response missing");
        void'(probe_cycle_q.pop_front());
      end
    end
  end

  // Last input sample and dropped releases, both taken at the clock edge
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (fftw.valid === 1'b1 && fftw.index == bin_t'(FFT_N - 1)) begin
        fill_end_cycle = cycle;
      end
      if (release_bus.valid === 1'b1 && release_bus.ready === 1'b1
          && release_bus.drop === 1'b1) begin
        drop_count++;
        drop_cycle = cycle;
      end
    end
  end

  // Cell sink with random ready
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cells.ready <= 1'b0;
    end else begin
      cells.ready <= ($urandom_range(99) < ready_pct);
      if (cells.valid === 1'b1 && cells.ready === 1'b1) begin
        if (drain_seen_last) begin
          fail("cell after last");
        end
        if (!drain_open) begin
          fail("cell without a release");
        end
        if (int'(cells.span) != drain_count) begin
          fail($sformatf("span %0d, expected %0d", cells.span, drain_count));
        end
        if (cells.first !== (drain_count == 0) || cells.last !== (drain_count == SPAN_CELLS - 1)) begin
          fail($sformatf("first/last wrong at span %0d", cells.span));
        end
        if (cells.desc !== drain_desc) begin
          fail($sformatf("cell desc %h, expected %h", cells.desc, drain_desc));
        end
        if (drain_count < SPAN_CELLS) begin
          drain_i[drain_count] = int'(cells.i);
          drain_q[drain_count] = int'(cells.q);
        end
        drain_count++;
        drain_seen_last = cells.last;
        drain_open      = !cells.last;
      end
    end
  end

  // CIR sink with random ready. Streams are matched in order with the grids
  // the test expects to be taken.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cir.cir_ready <= 1'b0;
      cir_count = 0;
    end else begin
      cir.cir_ready <= (cir_ready_pct >= 100) || ($urandom_range(99) < cir_ready_pct);
      if ($isunknown(
              cir.cir_valid
          ) || $isunknown(
              cir.cir_abort
          ) || $isunknown(
              cir.grid_ready
          )) begin
        fail("CIR control output unknown");
      end
      if (cir.cir_abort === 1'b1) begin
        cir_abort_count++;
        cir_count = 0;
        if (cir_expect_q.size() == 0) begin
          fail("CIR abort without a grid in progress");
        end else begin
          void'(cir_expect_q.pop_front());
        end
      end
      if (cir.cir_valid === 1'b1 && cir.cir_ready === 1'b1) begin
        if (int'(cir.cir_bin) != cir_count) begin
          fail($sformatf("CIR bin %0d, expected %0d", cir.cir_bin, cir_count));
        end
        if (cir.cir_last !== (cir_count == CirN - 1)) begin
          fail($sformatf("CIR last wrong at bin %0d", cir_count));
        end
        if (cir_count == 0) begin
          cir_exponent    = int'(cir.cir_exponent);
          cir_first_cycle = cycle;
        end else if (int'(cir.cir_exponent) != cir_exponent) begin
          fail("CIR exponent changed within a stream");
        end
        if (cir_count < CirN) begin
          cir_got_i[cir_count] = int'(cir.cir_i);
          cir_got_q[cir_count] = int'(cir.cir_q);
        end
        cir_count++;
        if (cir.cir_last === 1'b1) begin
          cir_count      = 0;
          cir_last_cycle = cycle;
          cir_done_count++;
          if (cir_expect_q.size() == 0) begin
            fail("CIR stream for a grid that should have been skipped");
          end else begin
            $fdisplay(dump_file, "R %0d %0d", cir_expect_q.pop_front(), cir_exponent);
            for (int m = 0; m < CirN; m++) begin
              $fdisplay(dump_file, "%0d %0d", cir_got_i[m], cir_got_q[m]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grid source
  // ---------------------------------------------------------------------------
  function automatic int clip_grid(input real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > GridMax) return GridMax;
    if (rounded < GridMin) return GridMin;
    return int'(rounded);
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 0.5) / 4294967296.0;
    u2 = (real'($urandom) + 0.5) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  // Random, low level, flat channel with an echo, full-scale corners, constant
  task automatic make_grid(input int unsigned slot, input int unsigned kind);
    for (int n = 0; n < CirN; n++) begin
      case (kind)
        0: begin
          grid_i[slot][n] = clip_grid(30000.0 * gaussian());
          grid_q[slot][n] = clip_grid(30000.0 * gaussian());
        end
        1: begin
          grid_i[slot][n] = clip_grid(5.0 * gaussian());
          grid_q[slot][n] = clip_grid(5.0 * gaussian());
        end
        2: begin
          grid_i[slot][n] =
              clip_grid(40000.0 * $cos(0.3) + 12000.0 * $cos(0.3 - 2.0 * Pi * 37.4 * n / CirN));
          grid_q[slot][n] =
              clip_grid(40000.0 * $sin(0.3) + 12000.0 * $sin(0.3 - 2.0 * Pi * 37.4 * n / CirN));
        end
        3: begin
          grid_i[slot][n] = $urandom_range(1) ? GridMax : GridMin;
          grid_q[slot][n] = $urandom_range(1) ? GridMax : GridMin;
        end
        default: begin
          grid_i[slot][n] = GridMin;
          grid_q[slot][n] = GridMax;
        end
      endcase
    end
  endtask

  // Sends values 0 to count-1 with grid_last on value last_at and random
  // gaps of up to space_max clocks. A taken grid is expected to give a stream.
  task automatic send_grid(input int unsigned slot, input int unsigned space_max, input int count,
                           input int last_at, input logic taken);
    if (taken) begin
      cir_expect_q.push_back(slot);
    end
    for (int n = 0; n < count; n++) begin
      cir.grid_valid <= 1'b1;
      cir.grid_i     <= fft_sample_t'(grid_i[slot][n%CirN]);
      cir.grid_q     <= fft_sample_t'(grid_q[slot][n%CirN]);
      cir.grid_last  <= (n == last_at);
      @(posedge clk);
      if (cir.grid_ready !== 1'b1 && rst_n === 1'b1 && cycle > release_cycle + 1) begin
        fail("grid value not taken");
      end
      if (n == last_at) begin
        grid_end_cycle = cycle;
      end
      if (space_max > 0 && n != count - 1) begin
        int unsigned gap;
        gap = $urandom_range(space_max);
        if (gap > 0) begin
          cir.grid_valid <= 1'b0;
          cir.grid_i     <= fft_sample_t'($urandom);
          cir.grid_q     <= fft_sample_t'($urandom);
          cir.grid_last  <= 1'($urandom);
          repeat (gap) @(posedge clk);
        end
      end
    end
    cir.grid_valid <= 1'b0;
    cir.grid_last  <= 1'b0;
    if (taken) begin
      $fdisplay(dump_file, "G %0d", slot);
      for (int n = 0; n < CirN; n++) begin
        $fdisplay(dump_file, "%0d %0d", grid_i[slot][n], grid_q[slot][n]);
      end
    end
  endtask

  task automatic wait_cir(input int unsigned count, input longint timeout);
    longint limit;
    limit = cycle + timeout;
    while (cir_done_count < count && cycle < limit) @(posedge clk);
    if (cir_done_count < count) begin
      fail($sformatf("%0d CIR streams, expected %0d", cir_done_count, count));
    end
  endtask

  task automatic check_skips(input int unsigned expected, input string where);
    repeat (3) @(posedge clk);
    if (int'(cfg_bus.fft_status.cir_skips) != expected) begin
      fail($sformatf(
           "%s: %0d skipped slots, expected %0d", where, cfg_bus.fft_status.cir_skips, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  task automatic idle_input();
    fftw.valid <= 1'b0;
    fftw.start <= 1'b0;
    fftw.index <= bin_t'($urandom);
    fftw.i     <= elem_sample_t'($urandom);
    fftw.q     <= elem_sample_t'($urandom);
    fftw.desc  <= timing_desc_t'($urandom);
  endtask

  task automatic make_symbol(input int unsigned slot, input int amplitude);
    for (int n = 0; n < FFT_N; n++) begin
      int value_i;
      int value_q;
      value_i = 0;
      value_q = 0;
      for (int k = 0; k < 4; k++) begin
        value_i += $signed($urandom_range(2 * amplitude)) - amplitude;
        value_q += $signed($urandom_range(2 * amplitude)) - amplitude;
      end
      sample_i[slot][n] = value_i / 4;
      sample_q[slot][n] = value_q / 4;
    end
    sent_desc[slot].seq   = seq_t'(slot);
    sent_desc[slot].woff  = woff_t'($urandom);
    sent_desc[slot].gi128 = 1'($urandom);
  endtask

  // Full-scale and degenerate inputs
  task automatic make_pattern(input int unsigned slot, input int unsigned kind);
    for (int n = 0; n < FFT_N; n++) begin
      case (kind)
        0: begin
          sample_i[slot][n] = -32768;
          sample_q[slot][n] = -32768;
        end
        1: begin
          sample_i[slot][n] = $urandom_range(1) ? 32767 : -32768;
          sample_q[slot][n] = $urandom_range(1) ? 32767 : -32768;
        end
        2: begin
          sample_i[slot][n] = int'($floor(32767.0 * $cos(2.0 * Pi * 100 * n / FFT_N) + 0.5));
          sample_q[slot][n] = int'($floor(32767.0 * $sin(2.0 * Pi * 100 * n / FFT_N) + 0.5));
        end
        3: begin
          sample_i[slot][n] = (n == 0) ? -32768 : 0;
          sample_q[slot][n] = (n == 0) ? 32767 : 0;
        end
        // Parts turn by j each quarter, so every leg-1 output of stage 0 adds four equal
        // words and the twiddle at 45 degrees gives the largest part the limits allow
        5: begin
          sample_i[slot][n] = (n / 1024 == 0 || n / 1024 == 3) ? 23170 : -23170;
          sample_q[slot][n] = (n / 1024 < 2) ? 23170 : -23170;
        end
        // Complex tone between bins at 0.9 of full scale
        6: begin
          sample_i[slot][n] =
              int'($floor(29490.0 * $cos(2.0 * Pi * 357.3 * n / FFT_N + 1.0) + 0.5));
          sample_q[slot][n] =
              int'($floor(29490.0 * $sin(2.0 * Pi * 357.3 * n / FFT_N + 1.0) + 0.5));
        end
        default: begin
          sample_i[slot][n] = 0;
          sample_q[slot][n] = 0;
        end
      endcase
    end
    sent_desc[slot].seq   = seq_t'(slot);
    sent_desc[slot].woff  = woff_t'($urandom);
    sent_desc[slot].gi128 = 1'($urandom);
  endtask

  // Sends samples first..last of a slot, spacing drawn from [space_min, space_max]
  task automatic send_range(input int unsigned slot, input int first, input int last,
                            input int unsigned space_min, input int unsigned space_max);
    int unsigned spacing;
    for (int n = first; n <= last; n++) begin
      fftw.valid <= 1'b1;
      fftw.start <= (n == 0);
      fftw.index <= bin_t'(n);
      fftw.i     <= elem_sample_t'(sample_i[slot][n]);
      fftw.q     <= elem_sample_t'(sample_q[slot][n]);
      fftw.desc  <= (n == 0) ? sent_desc[slot] : timing_desc_t'($urandom);
      @(posedge clk);
      if (n == FFT_N - 1) begin
        complete_cycle[slot] = cycle;
      end
      spacing = $urandom_range(space_max, space_min);
      if (spacing > 1 || n == last) begin
        idle_input();
        repeat (spacing - 1) @(posedge clk);
      end
    end
  endtask

  task automatic dump_symbol(input int unsigned slot);
    $fdisplay(dump_file, "S %0d", slot);
    for (int n = 0; n < FFT_N; n++) begin
      $fdisplay(dump_file, "%0d %0d", sample_i[slot][n], sample_q[slot][n]);
    end
  endtask

  task automatic send_symbol(input int unsigned slot, input int unsigned space_min,
                             input int unsigned space_max);
    send_range(slot, 0, FFT_N - 1, space_min, space_max);
    dump_symbol(slot);
  endtask

  // ---------------------------------------------------------------------------
  // Reference DFT
  // ---------------------------------------------------------------------------
  function automatic void dft_bin(input int unsigned slot, input int bin, output real re,
                                  output real im);
    re = 0.0;
    im = 0.0;
    for (int n = 0; n < FFT_N; n++) begin
      int e;
      e = (bin * n) % FFT_N;
      re += sample_i[slot][n] * cos_table[e] + sample_q[slot][n] * sin_table[e];
      im += sample_q[slot][n] * cos_table[e] - sample_i[slot][n] * sin_table[e];
    end
  endfunction

  function automatic int span_to_bin(input int span);
    return (span - int'(SPAN_HALF) + FFT_N) % FFT_N;
  endfunction

  // ---------------------------------------------------------------------------
  // Result handling
  // ---------------------------------------------------------------------------
  task automatic wait_done(output timing_desc_t desc, output int unsigned exponent,
                           input longint timeout);
    longint limit;
    limit = cycle + timeout;
    while (done_desc_q.size() == 0 && cycle < limit) @(posedge clk);
    if (done_desc_q.size() == 0) begin
      fail("no transform done");
      desc     = '0;
      exponent = 0;
    end else begin
      desc            = done_desc_q.pop_front();
      exponent        = done_exp_q.pop_front();
      last_done_cycle = done_cycle_q.pop_front();
    end
  endtask

  // Probes count probe_list from the first, one request per clock
  task automatic probe_bins(input int unsigned slot, input int unsigned exponent, input int first,
                            input int count);
    real scale;
    real signal_power;
    real error_power;
    int probe_list[$];
    scale = 2.0 ** (real'(exponent) - real'(ExpOffset));
    probe_rsp_i.delete();
    probe_rsp_q.delete();
    for (int k = 0; k < count; k++) begin
      probe.req <= 1'b1;
      probe.bin <= bin_t'((first + k * 7) % FFT_N);
      probe_list.push_back((first + k * 7) % FFT_N);
      @(posedge clk);
      probe_bin_q.push_back(bin_t'((first + k * 7) % FFT_N));
      probe_cycle_q.push_back(cycle);
    end
    probe.req <= 1'b0;
    probe.bin <= bin_t'($urandom);
    repeat (ProbeLatency + 2) @(posedge clk);
    if (probe_rsp_i.size() != count) begin
      fail($sformatf("%0d probe responses for %0d requests", probe_rsp_i.size(), count));
      return;
    end
    signal_power = 0.0;
    error_power  = 0.0;
    for (int k = 0; k < count; k++) begin
      real re;
      real im;
      dft_bin(slot, probe_list[k], re, im);
      signal_power += re * re + im * im;
      error_power += (probe_rsp_i[k] * scale - re) ** 2 + (probe_rsp_q[k] * scale - im) ** 2;
    end
    probe_bin_q.delete();
    if (10.0 * $log10(signal_power / (error_power + 1e-30)) < MinSqnrDb) begin
      fail($sformatf("probe SQNR %.1f dB", 10.0 * $log10(signal_power / (error_power + 1e-30))));
    end
  endtask

  task automatic release_symbol(input timing_desc_t timing, input int unsigned exponent);
    sym_desc_t desc;
    desc                = sym_desc_t'({$urandom, $urandom, $urandom});
    desc.seq            = timing.seq;
    desc.woff           = timing.woff;
    desc.gi128          = timing.gi128;
    drain_desc          = desc;
    drain_desc.exponent = EXP_W'(exponent);
    drain_count         = 0;
    drain_seen_last     = 1'b0;
    drain_open          = 1'b1;
    release_bus.valid <= 1'b1;
    release_bus.drop  <= 1'b0;
    release_bus.desc  <= desc;
    do @(posedge clk); while (release_bus.ready !== 1'b1);
    release_bus.valid <= 1'b0;
    release_bus.desc  <= sym_desc_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic wait_drain(input longint timeout);
    longint limit;
    limit = cycle + timeout;
    while (!drain_seen_last && cycle < limit) @(posedge clk);
    if (!drain_seen_last) begin
      fail($sformatf("drain stopped after %0d cells", drain_count));
    end
  endtask

  // Checks the drained span against the reference and dumps it for the bit-true check
  task automatic check_drain(input int unsigned slot, input string figure);
    real scale;
    real signal_power;
    real error_power;
    real sqnr;
    scale        = 2.0 ** (real'(drain_desc.exponent) - real'(ExpOffset));
    signal_power = 0.0;
    error_power  = 0.0;
    for (int s = 0; s < SPAN_CELLS; s++) begin
      real re;
      real im;
      dft_bin(slot, span_to_bin(s), re, im);
      signal_power += re * re + im * im;
      error_power += (drain_i[s] * scale - re) ** 2 + (drain_q[s] * scale - im) ** 2;
    end
    if (signal_power == 0.0) begin
      if (error_power != 0.0) begin
        fail($sformatf("slot %0d nonzero cells for a zero input", slot));
      end
      signal_power = 1.0;
    end
    sqnr = 10.0 * $log10(signal_power / (error_power + 1e-30));
    if (figure != "") begin
      $display("FIGURE %s %.1f", figure, sqnr);
    end
    if (sqnr < MinSqnrDb) begin
      fail($sformatf("slot %0d drain SQNR %.1f dB", slot, sqnr));
    end
    $fdisplay(dump_file, "D %0d %0d", slot, drain_desc.exponent);
    for (int s = 0; s < SPAN_CELLS; s++) begin
      $fdisplay(dump_file, "%0d %0d", drain_i[s], drain_q[s]);
    end
  endtask

  // Full pass of one finished symbol: done, probe, release, drain, check
  task automatic take_result(input int unsigned slot, input int probe_count, input string figure);
    timing_desc_t desc;
    int unsigned  exponent;
    wait_done(desc, exponent, 40000);
    if (desc !== sent_desc[slot]) begin
      fail($sformatf("done desc %h, expected slot %0d %h", desc, slot, sent_desc[slot]));
    end
    if (cfg_bus.fft_status.exponent !== EXP_W'(exponent)) begin
      fail("status exponent differs from done exponent");
    end
    if (probe_count > 0) begin
      probe_bins(slot, exponent, (probe_first < 0) ? $urandom_range(FFT_N - 1) : probe_first,
                 probe_count);
    end
    release_symbol(desc, exponent);
    wait_drain(200000);
    check_drain(slot, figure);
  endtask

  task automatic reset_dut(input int unsigned clocks);
    rst_n <= 1'b0;
    release_bus.valid <= 1'b0;
    release_bus.drop <= 1'b0;
    probe.req <= 1'b0;
    idle_input();
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    done_desc_q.delete();
    done_exp_q.delete();
    done_cycle_q.delete();
    probe_cycle_q.delete();
    drain_count = 0;
    drain_seen_last = 1'b0;
    drain_open = 1'b0;
    cir_expect_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Three symbols at the elementary rate, full probe and drain of each
  task automatic test_basic();
    for (int s = 0; s < 3; s++) make_symbol(s, 20000);
    fork
      begin
        for (int s = 0; s < 3; s++) begin
          send_symbol(s, ElemSpacing, ElemSpacing);
          repeat (GuardClocks) @(posedge clk);
        end
      end
      begin
        for (int s = 0; s < 3; s++) begin
          take_result(s, 64, (s == 0) ? "fftu_drain_sqnr_db" : "");
          if (s == 0) begin
            $display("FIGURE fft_transform_clocks %0d", last_done_cycle - complete_cycle[0]);
          end
        end
      end
    join
  endtask

  // Fast input and heavy backpressure, three levels of input amplitude
  task automatic test_backpressure();
    int amplitude[3] = '{32767, 3000, 90};
    ready_pct = 20;
    for (int s = 0; s < 3; s++) make_symbol(s, amplitude[s]);
    fork
      begin
        for (int s = 0; s < 3; s++) begin
          send_symbol(s, 6, 10);
          repeat ($urandom_range(300, 40)) @(posedge clk);
        end
      end
      begin
        for (int s = 0; s < 3; s++) begin
          take_result(s, 16, "");
        end
      end
    join
  endtask

  // A held result and an undrained result each cost the next symbol
  task automatic test_overrun();
    timing_desc_t desc;
    int unsigned  exponent;
    for (int s = 0; s < 5; s++) make_symbol(s, 12000);

    // Symbol 1 completes while symbol 0 waits for release
    send_symbol(0, 2, 2);
    send_symbol(1, 2, 2);
    repeat (20) @(posedge clk);
    if (overrun_count != 1 || cfg_bus.fft_status.overrun_sticky !== 1'b1) begin
      fail($sformatf(
           "held result: %0d overruns, sticky %b", overrun_count, cfg_bus.fft_status.overrun_sticky
           ));
    end
    if (done_desc_q.size() != 1) begin
      fail($sformatf("%0d transforms done, expected 1", done_desc_q.size()));
    end
    take_result(0, 8, "");

    // Symbol 3 completes while the drain of symbol 2 is stalled
    send_symbol(2, 2, 2);
    wait_done(desc, exponent, 40000);
    ready_pct = 0;
    release_symbol(desc, exponent);
    send_symbol(3, 2, 2);
    repeat (20) @(posedge clk);
    if (overrun_count != 2) begin
      fail($sformatf("stalled drain: %0d overruns", overrun_count));
    end
    ready_pct = 100;
    wait_drain(20000);
    check_drain(2, "");

    // Symbol 4 follows on the next clock and completes while the transform
    // of symbol 0 still runs
    send_symbol(0, 1, 1);
    send_symbol(4, 1, 1);
    repeat (20) @(posedge clk);
    if (overrun_count != 3) begin
      fail($sformatf("running transform: %0d overruns", overrun_count));
    end
    take_result(0, 8, "");
    if (done_desc_q.size() != 0) begin
      fail("dropped symbol reached the release port");
    end
    if (cfg_bus.fft_status.overrun_sticky !== 1'b1) begin
      fail("sticky overrun lost");
    end

    // The rotation recovers
    send_symbol(1, 2, 4);
    take_result(1, 8, "");
  endtask

  // Full-scale DC, square, tone, impulse and silence
  // Probes start on the occupied bin of the DC and tone patterns.
  task automatic test_corner();
    int first_bin[5] = '{0, -1, 100, -1, -1};
    for (int s = 0; s < 5; s++) begin
      probe_first = first_bin[s];
      make_pattern(s, s);
      send_symbol(s, 2, 3);
      take_result(s, (s == 4) ? 0 : 8, "");
    end
  endtask

  // Largest stage output the scaling allows, then the tone that limits the SQNR
  task automatic test_bound();
    make_pattern(0, 5);
    make_pattern(1, 6);
    send_symbol(0, 2, 3);
    take_result(0, 0, "fftu_bound_sqnr_db");
    probe_first = 354;
    send_symbol(1, 2, 3);
    take_result(1, 8, "fftu_tone_sqnr_db");
  endtask

  // Every bin probed back to back
  task automatic test_probe();
    make_symbol(0, 25000);
    send_symbol(0, 2, 3);
    begin
      timing_desc_t desc;
      int unsigned  exponent;
      wait_done(desc, exponent, 40000);
      probe_bins(0, exponent, 0, FFT_N);
      release_symbol(desc, exponent);
      wait_drain(40000);
      check_drain(0, "");
    end
  endtask

  // Abandoned and out-of-sequence fills are discarded without an overrun
  task automatic test_restart();
    for (int s = 0; s < 3; s++) make_symbol(s, 16000);
    send_range(0, 0, 1500, 2, 3);
    send_symbol(1, 2, 3);
    take_result(1, 8, "");
    send_range(2, 0, 2000, 2, 3);
    send_range(2, 2002, 2100, 2, 3);
    send_range(0, 2101, FFT_N - 1, 2, 3);
    repeat (20) @(posedge clk);
    if (done_desc_q.size() != 0) begin
      fail("broken fill reached the transform");
    end
    send_symbol(2, 2, 3);
    take_result(2, 8, "");
    if (overrun_count != 0) begin
      fail("overrun on an abandoned fill");
    end
  endtask

  // Reset in mid-transform and in mid-drain, then a symbol at once
  task automatic test_reset();
    for (int s = 0; s < 3; s++) make_symbol(s, 20000);
    ready_pct = 50;
    send_symbol(0, 2, 2);
    repeat (3000) @(posedge clk);
    reset_dut(4);
    @(negedge clk);
    if (cells.valid !== 1'b0 || release_bus.ready !== 1'b0) begin
      fail("outputs active after reset");
    end
    send_symbol(1, 2, 2);
    begin
      timing_desc_t desc;
      int unsigned  exponent;
      wait_done(desc, exponent, 40000);
      release_symbol(desc, exponent);
      repeat (1000) @(posedge clk);
      reset_dut(1);
    end
    @(negedge clk);
    if (cells.valid !== 1'b0 || cfg_bus.fft_status.overrun_sticky !== 1'b0) begin
      fail($sformatf(
           "state left after reset: valid %b sticky %b",
           cells.valid,
           cfg_bus.fft_status.overrun_sticky
           ));
    end
    send_symbol(2, 2, 2);
    take_result(2, 8, "");
  endtask

  // Grids in a free slot, alone and beside a symbol being filled
  task automatic test_cir();
    for (int g = 0; g < 5; g++) make_grid(g, g);
    for (int g = 0; g < 5; g++) begin
      send_grid(g, 0, CirN, CirN - 1, 1'b1);
      wait_cir(g + 1, 10000);
      if (g == 0) begin
        $display("FIGURE fftu_cir_latency_clocks %0d", cir_first_cycle - grid_end_cycle);
        $display("FIGURE fftu_cir_stream_clocks %0d", cir_last_cycle - cir_first_cycle);
      end
    end

    make_symbol(0, 20000);
    make_grid(5, 0);
    make_grid(6, 2);
    fork
      send_symbol(0, ElemSpacing, ElemSpacing);
      begin
        repeat (2000) @(posedge clk);
        send_grid(5, 1, CirN, CirN - 1, 1'b1);
        wait_cir(6, 20000);
      end
    join
    take_result(0, 16, "");
    send_grid(6, 0, CirN, CirN - 1, 1'b1);
    wait_cir(7, 10000);
    check_skips(0, "free slot");
  endtask

  // Gaps in the grid and ready low most of the time
  task automatic test_cir_backpressure();
    int kind[4] = '{0, 2, 3, 1};
    cir_ready_pct = 25;
    for (int g = 0; g < 4; g++) begin
      make_grid(g, kind[g]);
      send_grid(g, 3, CirN, CirN - 1, 1'b1);
      wait_cir(g + 1, 40000);
    end
    check_skips(0, "backpressure");
  endtask

  // Every way a slot can be lost, with the symbol path timed against a plain
  // transform each time
  task automatic test_cir_skip();
    timing_desc_t desc;
    int unsigned  exponent;
    int unsigned  skips;
    longint       base_latency;
    longint       limit;

    skips = 0;
    for (int s = 0; s < 6; s++) make_symbol(s, 15000);
    for (int g = 0; g < 8; g++) make_grid(g, g % 3);

    send_symbol(0, 1, 1);
    take_result(0, 8, "");
    base_latency = last_done_cycle - complete_cycle[0];

    // Result held, then drained slowly
    send_symbol(1, 1, 1);
    wait_done(desc, exponent, 40000);
    send_grid(0, 0, CirN, CirN - 1, 1'b0);
    skips++;
    check_skips(skips, "held result");
    ready_pct = 5;
    release_symbol(desc, exponent);
    send_grid(1, 0, CirN, CirN - 1, 1'b0);
    skips++;
    check_skips(skips, "drain");
    ready_pct = 100;
    wait_drain(200000);
    check_drain(1, "");

    // Transform running
    send_symbol(2, 1, 1);
    send_grid(2, 0, CirN, CirN - 1, 1'b0);
    skips++;
    take_result(2, 8, "");
    check_skips(skips, "transform");

    // Symbol completes during the load
    send_range(3, 0, 3999, 1, 1);
    fork
      send_range(3, 4000, FFT_N - 1, 1, 1);
      send_grid(3, 0, CirN, CirN - 1, 1'b0);
    join
    dump_symbol(3);
    skips++;
    take_result(3, 8, "");
    if (last_done_cycle - complete_cycle[3] != base_latency) begin
      fail($sformatf(
           "transform after an abandoned load took %0d clocks, plain %0d",
           last_done_cycle - complete_cycle[3],
           base_latency
           ));
    end
    check_skips(skips, "load");

    // Symbol completes during the CIR transform
    send_range(4, 0, 2599, 1, 1);
    fork
      send_range(4, 2600, FFT_N - 1, 1, 1);
      send_grid(4, 0, CirN, CirN - 1, 1'b0);
    join
    dump_symbol(4);
    skips++;
    take_result(4, 8, "");
    if (last_done_cycle - complete_cycle[4] != base_latency) begin
      fail($sformatf(
           "transform after an abandoned CIR transform took %0d clocks, plain %0d",
           last_done_cycle - complete_cycle[4],
           base_latency
           ));
    end
    check_skips(skips, "CIR transform");

    // Symbol completes while the stream is stalled
    cir_ready_pct = 0;
    send_grid(5, 0, CirN, CirN - 1, 1'b1);
    limit = cycle + 5000;
    while (cir.cir_valid !== 1'b1 && cycle < limit) @(posedge clk);
    if (cir.cir_valid !== 1'b1) begin
      fail("CIR stream did not start");
    end
    send_symbol(5, 1, 1);
    skips++;
    take_result(5, 8, "");
    if (last_done_cycle - complete_cycle[5] != base_latency) begin
      fail($sformatf(
           "transform after an abandoned stream took %0d clocks, plain %0d",
           last_done_cycle - complete_cycle[5],
           base_latency
           ));
    end
    if (cir_abort_count != 1) begin
      fail($sformatf("%0d CIR aborts, expected 1", cir_abort_count));
    end
    check_skips(skips, "stream");
    cir_ready_pct = 100;

    // Grids of the wrong length, then a good one
    send_grid(6, 0, 500, 499, 1'b0);
    skips++;
    send_grid(6, 0, 1100, 1099, 1'b0);
    skips++;
    check_skips(skips, "length");
    send_grid(7, 0, CirN, CirN - 1, 1'b1);
    wait_cir(1, 10000);
    check_skips(skips, "after the skips");
    if (overrun_count != 0) begin
      fail($sformatf("%0d overruns", overrun_count));
    end
    $display("FIGURE fftu_cir_skips %0d", skips);
  endtask

  // Reset in the CIR transform, in the stream and in the load
  task automatic test_cir_reset();
    cir_ready_pct = 30;
    make_grid(0, 0);
    make_grid(1, 2);
    make_grid(2, 3);
    make_symbol(0, 20000);

    send_grid(0, 0, CirN, CirN - 1, 1'b0);
    repeat (600) @(posedge clk);
    reset_dut(3);
    @(negedge clk);
    if (cir.cir_valid !== 1'b0 || cfg_bus.fft_status.cir_skips !== '0) begin
      fail("CIR state left after a reset in the transform");
    end

    repeat (2) @(posedge clk);
    send_grid(1, 0, CirN, CirN - 1, 1'b1);
    while (cir_count < 300) @(posedge clk);
    reset_dut(2);
    @(negedge clk);
    if (cir.cir_valid !== 1'b0 || cfg_bus.fft_status.cir_skips !== '0) begin
      fail("CIR state left after a reset in the stream");
    end

    // The values after the reset arrive as a grid of the wrong length
    fork
      send_grid(2, 0, CirN, CirN - 1, 1'b0);
      begin
        repeat (400) @(posedge clk);
        reset_dut(1);
      end
    join
    check_skips(1, "grid cut by a reset");
    repeat (2) @(posedge clk);

    send_symbol(0, 2, 2);
    take_result(0, 8, "");
    send_grid(2, 0, CirN, CirN - 1, 1'b1);
    wait_cir(1, 20000);
  endtask

  // ---------------------------------------------------------------------------
  // Dropped releases
  // ---------------------------------------------------------------------------

  // The descriptor of a drop is random, because the engine must ignore it
  task automatic start_drop();
    release_bus.valid <= 1'b1;
    release_bus.drop  <= 1'b1;
    release_bus.desc  <= sym_desc_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic end_drop();
    release_bus.valid <= 1'b0;
    release_bus.drop  <= 1'b0;
    release_bus.desc  <= sym_desc_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic drop_symbol();
    start_drop();
    do @(posedge clk); while (release_bus.ready !== 1'b1);
    end_drop();
  endtask

  // Probe pass of a result that is then dropped. No cell may follow, the
  // status keeps the dropped exponent and the engine is free at once.
  task automatic drop_result(input int unsigned slot, input int probe_count);
    timing_desc_t desc;
    int unsigned  exponent;
    int unsigned  drops;
    wait_done(desc, exponent, 40000);
    if (desc !== sent_desc[slot]) begin
      fail($sformatf("done desc %h, expected slot %0d %h", desc, slot, sent_desc[slot]));
    end
    if (probe_count > 0) begin
      probe_bins(slot, exponent, $urandom_range(FFT_N - 1), probe_count);
    end
    drops = drop_count;
    drop_symbol();
    @(negedge clk);
    if (drop_count != drops + 1) begin
      fail("drop not seen at the handshake");
    end
    if (release_bus.ready !== 1'b0 || cells.valid !== 1'b0) begin
      fail("result still held after its drop");
    end
    if (cfg_bus.fft_status.exponent !== EXP_W'(exponent)) begin
      fail("status exponent changed by the drop");
    end
  endtask

  // Releases and drops in turn at the elementary rate, one drop offered
  // before its transform ends
  task automatic test_drop_mix();
    bit drop_plan[8] = '{0, 1, 1, 0, 1, 0, 0, 1};
    int unsigned released;
    ready_pct = 60;
    released  = 0;
    for (int s = 0; s < 8; s++) make_symbol(s, 18000);
    fork
      begin
        for (int s = 0; s < 8; s++) begin
          send_symbol(s, ElemSpacing, ElemSpacing);
          repeat (GuardClocks) @(posedge clk);
        end
      end
      begin
        for (int s = 0; s < 8; s++) begin
          if (s == 4) begin
            // Offered once the symbol is complete, before its transform ends
            while (complete_cycle[4] == 0) @(posedge clk);
            start_drop();
            repeat (100) @(posedge clk);
            if (drop_count != 2) begin
              fail("drop taken before the result was held");
            end
            do @(posedge clk); while (release_bus.ready !== 1'b1);
            end_drop();
            begin
              timing_desc_t desc;
              int unsigned  exponent;
              wait_done(desc, exponent, 40000);
              if (desc !== sent_desc[4]) begin
                fail("done desc of the early drop");
              end
            end
          end else if (drop_plan[s]) begin
            drop_result(s, 8);
          end else begin
            take_result(s, 8, "");
            released++;
          end
        end
      end
    join
    repeat (200) @(posedge clk);
    if (drop_count != 4 || released != 4) begin
      fail($sformatf("%0d drops and %0d releases, expected 4 and 4", drop_count, released));
    end
    if (overrun_count != 0) begin
      fail($sformatf("%0d overruns", overrun_count));
    end
  endtask

  // A drop in the clock after the last sample frees the buffer for that
  // symbol. One clock later the symbol is lost.
  task automatic test_drop_overrun();
    timing_desc_t desc;
    int unsigned  exponent;
    longint       base_latency;
    int           held_i;
    int           held_q;
    bin_t         held_bin;
    for (int s = 0; s < 9; s++) make_symbol(s, 14000);

    send_symbol(0, 1, 1);
    wait_done(desc, exponent, 40000);
    base_latency = last_done_cycle - complete_cycle[0];
    held_bin = bin_t'($urandom);
    probe_bins(0, exponent, int'(held_bin), 4);
    held_i = probe_rsp_i[0];
    held_q = probe_rsp_q[0];

    // Drop and a probe of the dropped result in the completion clock
    send_symbol(1, 1, 1);
    start_drop();
    probe.req <= 1'b1;
    probe.bin <= held_bin;
    @(posedge clk);
    probe_cycle_q.push_back(cycle);
    end_drop();
    probe.req <= 1'b0;
    probe_rsp_i.delete();
    probe_rsp_q.delete();
    repeat (ProbeLatency + 2) @(posedge clk);
    if (drop_cycle != fill_end_cycle + 1) begin
      fail($sformatf("drop %0d clocks after the last sample", drop_cycle - fill_end_cycle));
    end
    if (probe_rsp_i.size() != 1) begin
      fail("no probe response in the drop clock");
    end else if (probe_rsp_i[0] != held_i || probe_rsp_q[0] != held_q) begin
      fail($sformatf(
           "probe in the drop clock gave (%0d, %0d), held result (%0d, %0d)",
           probe_rsp_i[0],
           probe_rsp_q[0],
           held_i,
           held_q
           ));
    end
    take_result(1, 8, "");
    if (last_done_cycle - complete_cycle[1] != base_latency) begin
      fail($sformatf(
           "transform after a drop took %0d clocks, plain %0d",
           last_done_cycle - complete_cycle[1],
           base_latency
           ));
    end
    if (overrun_count != 0) begin
      fail("overrun with the drop in the completion clock");
    end

    // Drop one clock late
    send_symbol(2, 1, 1);
    wait_done(desc, exponent, 40000);
    send_symbol(3, 1, 1);
    @(posedge clk);
    drop_symbol();
    repeat (20) @(posedge clk);
    if (drop_cycle != fill_end_cycle + 2) begin
      fail($sformatf("late drop %0d clocks after the last sample", drop_cycle - fill_end_cycle));
    end
    if (overrun_count != 1) begin
      fail($sformatf("late drop: %0d overruns, expected 1", overrun_count));
    end
    repeat (7000) @(posedge clk);
    if (done_desc_q.size() != 0) begin
      fail("symbol after a late drop was transformed");
    end
    send_symbol(4, 1, 1);
    take_result(4, 8, "");

    // Back to back symbols. The dropped result frees its buffer early, while
    // the slow drain of a released one costs the next two symbols.
    ready_pct = 20;
    fork
      begin
        for (int s = 5; s < 9; s++) send_symbol(s, 2, 2);
      end
      begin
        drop_result(5, 4);
        take_result(6, 4, "");
      end
    join
    if (overrun_count != 3) begin
      fail($sformatf("slow drain: %0d overruns, expected 3", overrun_count));
    end
    ready_pct = 100;
    send_symbol(2, 2, 2);
    take_result(2, 8, "");
    if (overrun_count != 3 || drop_count != 3) begin
      fail($sformatf("%0d overruns and %0d drops, expected 3 and 3", overrun_count, drop_count));
    end
  endtask

  // A grid that meets a held result is skipped even when the drop comes
  // within it. The slot opens in the clock after the drop.
  task automatic test_drop_cir();
    timing_desc_t desc;
    int unsigned  exponent;
    for (int s = 0; s < 3; s++) make_symbol(s, 20000);
    for (int g = 0; g < 5; g++) make_grid(g, g % 3);

    send_symbol(0, 2, 2);
    wait_done(desc, exponent, 40000);
    send_grid(0, 0, CirN, CirN - 1, 1'b0);
    check_skips(1, "grid over a held result");
    fork
      send_grid(1, 0, CirN, CirN - 1, 1'b0);
      begin
        repeat (300) @(posedge clk);
        drop_symbol();
      end
    join
    check_skips(2, "drop within a grid");
    send_grid(2, 0, CirN, CirN - 1, 1'b1);
    wait_cir(1, 10000);

    // First value in the drop clock, then in the clock after it
    send_symbol(1, 2, 2);
    wait_done(desc, exponent, 40000);
    fork
      drop_symbol();
      send_grid(3, 0, CirN, CirN - 1, 1'b0);
    join
    check_skips(3, "grid in the drop clock");
    send_symbol(2, 2, 2);
    wait_done(desc, exponent, 40000);
    fork
      drop_symbol();
      begin
        @(posedge clk);
        send_grid(4, 0, CirN, CirN - 1, 1'b1);
      end
    join
    wait_cir(2, 10000);
    check_skips(3, "grid after the drop clock");

    if (drop_count != 3 || overrun_count != 0) begin
      fail($sformatf("%0d drops and %0d overruns, expected 3 and 0", drop_count, overrun_count));
    end
  endtask

  // Reset with a drop waiting, in the drop clock, and right after a drop
  // that started a transform
  task automatic test_drop_reset();
    timing_desc_t desc;
    int unsigned  exponent;
    for (int s = 0; s < 6; s++) make_symbol(s, 20000);

    send_symbol(0, 1, 1);
    start_drop();
    repeat (2000) @(posedge clk);
    reset_dut(2);
    @(negedge clk);
    if (release_bus.ready !== 1'b0 || cells.valid !== 1'b0 || release_bus.done !== 1'b0) begin
      fail("state left after a reset with a drop waiting");
    end
    send_symbol(1, 2, 2);
    take_result(1, 8, "");

    send_symbol(2, 2, 2);
    wait_done(desc, exponent, 40000);
    start_drop();
    rst_n <= 1'b0;
    @(posedge clk);
    reset_dut(1);
    @(negedge clk);
    if (drop_count != 0 || release_bus.ready !== 1'b0 || cells.valid !== 1'b0) begin
      fail("state left after a reset in the drop clock");
    end

    send_symbol(3, 2, 2);
    wait_done(desc, exponent, 40000);
    send_symbol(4, 1, 1);
    drop_symbol();
    repeat (5) @(posedge clk);
    reset_dut(1);
    repeat (7000) @(posedge clk);
    if (done_desc_q.size() != 0 || overrun_count != 0) begin
      fail("transform or overrun after a reset in the dropped symbol's transform");
    end

    send_symbol(5, 2, 2);
    take_result(5, 8, "");
    if (drop_count != 1 || overrun_count != 0) begin
      fail($sformatf("%0d drops and %0d overruns, expected 1 and 0", drop_count, overrun_count));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cycle           = 0;
    errors          = 0;
    overrun_count   = 0;
    ready_pct       = 100;
    probe_first     = -1;
    drain_count     = 0;
    drain_seen_last = 1'b0;
    for (int e = 0; e < FFT_N; e++) begin
      cos_table[e] = $cos(2.0 * Pi * e / FFT_N);
      sin_table[e] = $sin(2.0 * Pi * e / FFT_N);
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    dump_file = $fopen("fft_dump.txt", "w");
    cfg_bus.cfg = '0;
    release_bus.desc = '0;
    release_bus.drop = 1'b0;
    drain_open = 1'b0;
    drop_count = 0;
    probe.bin = '0;
    cir.grid_valid = 1'b0;
    cir_ready_pct = 100;
    cir_done_count = 0;
    cir_abort_count = 0;
    cir_count = 0;
    cir.grid_i = '0;
    cir.grid_q = '0;
    cir.grid_last = 1'b0;
    reset_dut(16);
    repeat (5) @(posedge clk);

    case (test_name)
      "basic":            test_basic();
      "backpressure":     test_backpressure();
      "overrun":          test_overrun();
      "probe":            test_probe();
      "corner":           test_corner();
      "bound":            test_bound();
      "restart":          test_restart();
      "reset":            test_reset();
      "cir":              test_cir();
      "cir_backpressure": test_cir_backpressure();
      "cir_skip":         test_cir_skip();
      "cir_reset":        test_cir_reset();
      "drop_mix":         test_drop_mix();
      "drop_overrun":     test_drop_overrun();
      "drop_cir":         test_drop_cir();
      "drop_reset":       test_drop_reset();
      default:            fail({"unknown test ", test_name});
    endcase

    repeat (20) @(posedge clk);
    $fclose(dump_file);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("TEST FAILED %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
