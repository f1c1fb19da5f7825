// =============================================================================
// tb_cpd_meas.sv : measurement unit testbench
// =============================================================================

module tb_cpd_meas;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 20_000_000;
  localparam int unsigned SETTLE_CLOCKS = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_eqc_if cells ();
  cpd_cir_if cir ();
  cpd_rdwin_if rdwin ();

  cpd_meas dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus.meas),
      .cells  (cells.mon),
      .cir    (cir.meas),
      .rdwin  (rdwin.meas)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string       dump_name = "meas_dump.txt";
  int unsigned group = 48;
  int unsigned qam_log2 = 12;
  int unsigned mer_avg = 2;
  int unsigned ingress_threshold = 40;
  int unsigned echo_avg = 1;
  int unsigned echo_threshold = 80;
  int unsigned bin_width = 85;
  int unsigned symbols = 20;
  int unsigned blocks = 0;
  int unsigned valid_percent = 90;
  int unsigned ready_percent = 90;
  int unsigned preamble_every = 9;
  int unsigned read_percent = 20;
  int unsigned resets = 0;
  int unsigned ingress_db = 0;
  int unsigned outlier_permille = 0;
  int unsigned erasure_permille = 10;
  int unsigned weak_permille = 10;
  int unsigned pilot_error_permille = 0;
  int unsigned sweeps = 1;
  int unsigned gap = 20000;
  int unsigned spike = 1;
  int unsigned move = 1;
  int unsigned abort_percent = 0;
  int unsigned tone = 0;
  int          ingress_at = -1;
  int unsigned exponent_spread = 0;
  real         snr_db = 35.0;
  int          dump;
  int unsigned tb_errors = 0;

  // Carriers with raised noise, window carrier indices
  int unsigned ingress_carriers            [] = '{201, 1234, 2999};

  initial begin
    cfg_bus.cfg = '0;
    void'($value$plusargs("dump=%s", dump_name));
    void'($value$plusargs("group=%d", group));
    void'($value$plusargs("qam=%d", qam_log2));
    void'($value$plusargs("avg=%d", mer_avg));
    void'($value$plusargs("ing_thr=%d", ingress_threshold));
    void'($value$plusargs("echo_avg=%d", echo_avg));
    void'($value$plusargs("echo_thr=%d", echo_threshold));
    void'($value$plusargs("bin_width=%d", bin_width));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("valid=%d", valid_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("preamble=%d", preamble_every));
    void'($value$plusargs("reads=%d", read_percent));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ingress_db=%d", ingress_db));
    void'($value$plusargs("outliers=%d", outlier_permille));
    void'($value$plusargs("erasures=%d", erasure_permille));
    void'($value$plusargs("weak=%d", weak_permille));
    void'($value$plusargs("pilot_errors=%d", pilot_error_permille));
    void'($value$plusargs("sweeps=%d", sweeps));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("spike=%d", spike));
    void'($value$plusargs("move=%d", move));
    void'($value$plusargs("aborts=%d", abort_percent));
    void'($value$plusargs("tone=%d", tone));
    void'($value$plusargs("ingress_at=%d", ingress_at));
    void'($value$plusargs("exponents=%d", exponent_spread));
    void'($value$plusargs("snr=%f", snr_db));
    if (ingress_at >= 0) ingress_carriers = '{ingress_at};
    cfg_bus.cfg.mer_group         = 7'(group);
    cfg_bus.cfg.mer_qam_log2      = 4'(qam_log2);
    cfg_bus.cfg.mer_avg           = 3'(mer_avg);
    cfg_bus.cfg.ingress_threshold = 8'(ingress_threshold);
    cfg_bus.cfg.echo_avg          = 3'(echo_avg);
    cfg_bus.cfg.echo_threshold    = 8'(echo_threshold);
    cfg_bus.cfg.echo_bin_width    = 16'(bin_width);
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function automatic int clamp16(input real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
  endfunction

  function automatic int clamp18(input real value);
    if (value > 131071.0) return 131071;
    if (value < -131072.0) return -131072;
    return $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
  endfunction

  // A notch with edge pilots, continual pilots on window carrier 96 and every 97th
  // span carrier, and scattered pilots every 12th carrier moving by 3 a symbol
  function automatic cell_class_e class_of(int unsigned span, int unsigned symbol);
    if (span < SPAN_MARGIN || span >= SPAN_MARGIN + KL1) return CLS_MARGIN;
    if (span >= 1500 && span < 1620) return CLS_NULL;
    if (span == 1499 || span == 1620) return CLS_EDGE;
    if (span % 97 == 5 || span == SPAN_MARGIN + 96) return CLS_CP;
    if (span % 12 == 3 * (symbol % 4)) return CLS_SP;
    return CLS_DATA;
  endfunction

  function automatic bit is_pilot(cell_class_e cls);
    return cls inside {CLS_CP, CLS_SP, CLS_EDGE};
  endfunction

  // Erased data cells: the first window carriers of every symbol, a carrier near the
  // window centre in every symbol, a neighbour of it that moves, and random cells
  function automatic bit is_erased(int unsigned span, int unsigned symbol);
    int unsigned carrier;
    carrier = span - SPAN_MARGIN;
    if (carrier < 1 + symbol % 4) return 1'b1;
    if (carrier == 1704 || carrier == 1700 + symbol % 7) return 1'b1;
    return ($urandom_range(999) < erasure_permille);
  endfunction

  // Data cells of weight 0 that are not erased, as from a large noise value
  function automatic bit is_weak(int unsigned span, int unsigned symbol);
    int unsigned carrier;
    carrier = span - SPAN_MARGIN;
    if (carrier == 4 + symbol % 3 || carrier == 1712 + symbol % 5) return 1'b1;
    return ($urandom_range(999) < weak_permille);
  endfunction

  function automatic bit is_ingress(int unsigned span);
    foreach (ingress_carriers[n]) begin
      if (span == ingress_carriers[n] + SPAN_MARGIN) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  bit cells_done = 1'b0;
  bit cells_pause = 1'b0;
  bit cells_idle = 1'b1;

  task automatic send_symbol(int unsigned symbol);
    int unsigned order;
    int          half;
    real         spacing;
    real         sigma;
    real         value_i;
    real         value_q;
    bit          preamble;
    bit          erased;
    int unsigned weight;
    cell_class_e cls;
    order    = (qam_log2 < 4) ? 2 : (qam_log2 > 12) ? 6 : qam_log2 / 2;
    half     = 1 << (order - 1);
    spacing  = 2048.0 * $sqrt(3.0 / (2.0 * (4.0 ** order - 1.0)));
    preamble = (preamble_every != 0) && (symbol % preamble_every == preamble_every - 1);
    $fdisplay(dump, "SYM %0d", preamble);
    for (int unsigned span = 0; span < SPAN_CELLS; span++) begin
      cls   = class_of(span, symbol);
      sigma = 2048.0 / $sqrt(2.0 * 10.0 ** (snr_db / 10.0));
      if (is_ingress(span) && tone == 0) begin
        sigma = sigma * 10.0 ** (real'(ingress_db) / 20.0);
      end
      value_i = real'(2 * ($signed($urandom_range(2 * half - 1)) - half) + 1) * spacing +
          sigma * gaussian();
      value_q = real'(2 * ($signed($urandom_range(2 * half - 1)) - half) + 1) * spacing +
          sigma * gaussian();

      // Pilots are real, 7/3 of unit amplitude, with a random sign
      if (is_pilot(cls)) begin
        value_i = (($urandom_range(1) == 0) ? 1.0 : -1.0) * 2048.0 * 7.0 / 3.0 +
            sigma * gaussian();
        value_q = sigma * gaussian();
      end

      // A tone turns its phase from symbol to symbol
      if (is_ingress(span) && tone != 0) begin
        value_i = value_i + sigma * $sqrt(2.0) * 10.0 ** (real'(ingress_db) / 20.0) *
            $cos(0.7 * real'(symbol) + real'(span));
        value_q = value_q + sigma * $sqrt(2.0) * 10.0 ** (real'(ingress_db) / 20.0) *
            $sin(0.7 * real'(symbol) + real'(span));
      end
      if ($urandom_range(999) < outlier_permille) begin
        value_i = ($urandom_range(1) == 0) ? 40000.0 : -40000.0;
      end

      // weights and erasures, never an erasure in a preamble
      // An erased cell leaves as zero or with a large error, which would stand out in its
      // carrier's level if it were measured. A cell of weight 0 that is not erased carries
      // the usual noise and is measured.
      weight = $urandom_range(1, 255);
      erased = 1'b0;
      if (preamble) begin
        weight = $urandom_range(255);
      end else if (cls == CLS_DATA) begin
        erased = is_erased(span, symbol);
        if (erased || is_weak(span, symbol)) begin
          weight = 0;
        end
      end else begin
        erased = ($urandom_range(3) == 0);
        if (erased) begin
          weight = 0;
        end
      end
      if (erased && cls == CLS_DATA) begin
        if ($urandom_range(1) == 0) begin
          value_i = 0.0;
          value_q = 0.0;
        end else begin
          value_i = ($urandom_range(1) == 0) ? 30000.0 : -30000.0;
        end
      end

      // An erased pilot is still measured. A large error on some of them flags their
      // carriers, which shows whether they reached the carrier sums.
      if (is_pilot(cls) && erased && $urandom_range(999) < pilot_error_permille) begin
        value_q = ($urandom_range(1) == 0) ? 3000.0 : -3000.0;
      end
      cells.i      <= OUT_W'(clamp16(value_i));
      cells.q      <= OUT_W'(clamp16(value_q));
      cells.weight <= WEIGHT_W'(weight);
      cells.erased <= erased;
      cells.cls    <= cls;
      cells.span   <= span_t'(span);
      cells.first  <= (span == 0);
      cells.last   <= (span == SPAN_CELLS - 1);
      cells.desc   <= '{seq: SEQ_W'(symbol), preamble: preamble, default: '0};
      cells.valid  <= 1'b0;
      cells.ready  <= 1'b0;
      do begin
        cells.valid <= ($urandom_range(99) < valid_percent);
        cells.ready <= ($urandom_range(99) < ready_percent);
        @(posedge clk);
      end while (!(cells.valid && cells.ready));
      if (!preamble && cls == CLS_DATA) begin
        $fdisplay(dump, "C %0d %0d %0d %0d %0d", span, clamp16(value_i), clamp16(value_q), weight,
                  erased);
      end
      if (!preamble && is_pilot(cls)) begin
        $fdisplay(dump, "P %0d %0d %0d", span, clamp16(value_i), clamp16(value_q));
      end
    end
    cells.valid <= 1'b0;
    $fdisplay(dump, "END");
  endtask

  initial begin
    cells.valid  = 1'b0;
    cells.ready  = 1'b0;
    cells.weight = '0;
    cells.erased = 1'b0;
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int unsigned symbol = 0; symbol < symbols; symbol++) begin
      while (cells_pause) @(posedge clk);
      cells_idle = 1'b0;
      send_symbol(symbol);
      cells_idle = 1'b1;
      repeat ($urandom_range(3) == 0 ? 0 : $urandom_range(gap)) @(posedge clk);
    end
    cells_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Impulse responses
  // ---------------------------------------------------------------------------
  bit cir_done = 1'b0;
  bit cir_idle = 1'b1;
  int unsigned main_bin;

  task automatic send_block(int unsigned index);
    real         amplitude;
    real         value_i;
    real         value_q;
    real         scale;
    int          offset;
    int unsigned exponent;
    int unsigned abort_at;
    exponent = 10 + $urandom_range(exponent_spread);
    scale    = 2.0 ** (10.0 - real'(exponent));
    abort_at = ($urandom_range(99) < abort_percent) ? $urandom_range(1023) : 1024;
    $fdisplay(dump, "BLK %0d %0d", main_bin, exponent);
    for (int unsigned b = 0; b < 1024; b++) begin
      offset    = (int'(b) - int'(main_bin) + 1536) % 1024 - 512;
      amplitude = 30.0;
      if (offset == 0) amplitude = 90000.0;
      if (offset == 1 || offset == -1) amplitude = 30000.0;
      if (offset == 37) amplitude = 20000.0;
      if (offset == -12) amplitude = 12000.0;
      if (offset == 150) amplitude = 4000.0;
      if (offset == 151) amplitude = 3000.0;
      if (offset == 300) amplitude = 900.0;
      value_i = (amplitude * (1.0 + 0.05 * gaussian()) + 20.0 * gaussian()) * scale;
      value_q = (20.0 * gaussian() + 0.3 * amplitude * gaussian()) * scale;
      if (spike != 0 && index % 5 == 4 && b == 700) begin
        value_i = 131071.0;
        value_q = -131072.0;
      end
      cir.cir_i        <= FFT_W'(clamp18(value_i));
      cir.cir_q        <= FFT_W'(clamp18(value_q));
      cir.cir_bin      <= 10'(b);
      cir.cir_last     <= (b == 1023);
      cir.cir_exponent <= EXP_W'(exponent);
      cir.cir_valid    <= 1'b0;
      if (b == abort_at) begin
        cir.cir_abort <= 1'b1;
        @(posedge clk);
        cir.cir_abort <= 1'b0;
        $fdisplay(dump, "BABORT");
        return;
      end
      do begin
        cir.cir_valid <= ($urandom_range(99) < valid_percent);
        @(posedge clk);
      end while (!(cir.cir_valid && cir.cir_ready));
      $fdisplay(dump, "B %0d %0d", clamp18(value_i), clamp18(value_q));
    end
    cir.cir_valid <= 1'b0;
    $fdisplay(dump, "BEND");
  endtask

  initial begin
    cir.cir_valid = 1'b0;
    cir.cir_abort = 1'b0;
    main_bin = $urandom_range(1023);
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int unsigned index = 0; index < blocks; index++) begin
      while (cells_pause) @(posedge clk);
      cir_idle = 1'b0;
      if (move != 0 && index % 4 == 3) main_bin = $urandom_range(1023);
      send_block(index);
      repeat (20) @(posedge clk);
      cir_idle = 1'b1;
      repeat ($urandom_range(3) == 0 ? 0 : $urandom_range(gap / 3)) @(posedge clk);
    end
    cir_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  int unsigned periods_seen = 0;
  int unsigned echo_updates_seen = 0;
  logic [3:0] echo_updates_q = '0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cfg_bus.meas_events[EV_MER]) begin
      periods_seen++;
      if (cfg_bus.meas_status.mer_periods != 16'(periods_seen)) begin
        $fdisplay(dump, "FAILTB periods %0d after %0d events", cfg_bus.meas_status.mer_periods,
                  periods_seen);
      end
      $fdisplay(dump, "MSTAT %0d %0d %0d %0d", periods_seen, cfg_bus.meas_status.ingress_count,
                cfg_bus.meas_status.ingress_any, cfg_bus.meas_events[EV_INGRESS]);
    end
    if (rst_n === 1'b1 && cfg_bus.meas_events[EV_INGRESS] && !cfg_bus.meas_events[EV_MER]) begin
      $fdisplay(dump, "FAILTB ingress event without a MER event");
    end
    if (rst_n === 1'b1 && cfg_bus.meas_status.echo_updates != echo_updates_q) begin
      echo_updates_seen++;
      echo_updates_q <= cfg_bus.meas_status.echo_updates;
      $fdisplay(dump, "ESTAT %0d %0d %0d %08h %08h %08h %0d", echo_updates_seen,
                cfg_bus.meas_status.main_bin, cfg_bus.meas_status.main_level, {
                cfg_bus.meas_status.echo[0].level, cfg_bus.meas_status.echo[0].valid, 5'd0,
                cfg_bus.meas_status.echo[0].delay}, {cfg_bus.meas_status.echo[1].level,
                                                     cfg_bus.meas_status.echo[1].valid, 5'd0,
                                                     cfg_bus.meas_status.echo[1].delay}, {
                cfg_bus.meas_status.echo[2].level, cfg_bus.meas_status.echo[2].valid, 5'd0,
                cfg_bus.meas_status.echo[2].delay}, cfg_bus.meas_status.delay_spread);
    end
  end

  // Evaluation lengths, for the timing bounds of the datasheet
  int unsigned mer_clocks = 0;
  int unsigned mer_clocks_max = 0;
  int unsigned echo_clocks = 0;
  int unsigned echo_clocks_max = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && dut.u_mer.evaluating) begin
      mer_clocks++;
      if (mer_clocks > mer_clocks_max) mer_clocks_max = mer_clocks;
    end else begin
      mer_clocks = 0;
    end
    if (rst_n === 1'b1 && dut.u_echo.evaluating) begin
      echo_clocks++;
      if (echo_clocks > echo_clocks_max) echo_clocks_max = echo_clocks;
    end else begin
      echo_clocks = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Window reads
  // ---------------------------------------------------------------------------
  int unsigned window_words[3] = '{4096, 1024, 128};
  int unsigned sweep_space[$];
  int unsigned sweep_addr[$];
  int unsigned reads_done = 0;

  task automatic window_read(int unsigned space, int unsigned addr);
    int unsigned count;
    bit          updating;
    count    = (space == 1) ? echo_updates_seen : periods_seen;
    updating = (space == 1) ? (!cir_idle || dut.u_echo.evaluating) : dut.u_mer.evaluating;
    rdwin.req   <= 1'b1;
    rdwin.space <= 2'(space);
    rdwin.addr  <= 12'(addr);
    @(posedge clk);
    rdwin.req <= 1'b0;
    #1;
    if (rdwin.rsp_valid !== 1'b1) begin
      $fdisplay(dump, "FAILTB no answer one clock after the request");
      tb_errors++;
    end
    // The counts are taken again once they have settled, because an update can end in the
    // request clock.
    count = (space == 1) ? echo_updates_seen : periods_seen;
    $fdisplay(dump, "W %0d %0d %08h %0d %0d", space, addr, rdwin.rsp_data, count,
              updating || (space == 1 ? dut.u_echo.evaluating : dut.u_mer.evaluating));
    reads_done++;
  endtask

  task automatic queue_sweep(int unsigned space, int unsigned words);
    for (int unsigned w = 0; w < words; w++) begin
      sweep_space.push_back(space);
      sweep_addr.push_back(w);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cfg_bus.meas_events[EV_MER] && sweeps != 0) begin
      queue_sweep(2, 128);
      queue_sweep(0, (KL1 + group - 1) / group + 2);
    end
    if (rst_n === 1'b1 && cfg_bus.meas_status.echo_updates != echo_updates_q && sweeps != 0) begin
      queue_sweep(1, 1024);
    end
  end

  bit reader_enable = 1'b0;
  bit reader_busy = 1'b0;

  initial begin
    rdwin.req   = 1'b0;
    rdwin.space = '0;
    rdwin.addr  = '0;
    forever begin
      @(posedge clk);
      reader_busy = 1'b0;
      if (reader_enable && rst_n === 1'b1) begin
        reader_busy = 1'b1;
        // The register file leaves at least 4 clocks between window requests
        if (sweep_space.size() != 0) begin
          window_read(sweep_space.pop_front(), sweep_addr.pop_front());
          repeat (2) @(posedge clk);
        end else if ($urandom_range(99) < read_percent) begin
          int unsigned space;
          space = $urandom_range(2);
          window_read(space, $urandom_range(window_words[space] - 1));
          repeat (2) @(posedge clk);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic reset_unit();
    reader_enable = 1'b0;
    wait (!reader_busy);
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 6)) @(posedge clk);
    sweep_space.delete();
    sweep_addr.delete();
    periods_seen      = 0;
    echo_updates_seen = 0;
    echo_updates_q    = '0;
    $fdisplay(dump, "RESET");
    rst_n <= 1'b1;

    // one read of each window in the first clocks after the reset
    for (int unsigned space = 0; space < 3; space++) begin
      window_read(space, $urandom_range(window_words[space] - 1));
    end
    $fdisplay(dump, "FIRST_READS_DONE");
    reader_enable = 1'b1;
  endtask

  initial begin
    dump = $fopen(dump_name, "w");
    #1;
    $fdisplay(dump, "CFG %0d %0d %0d %0d %0d %0d %0d", group, qam_log2, mer_avg, ingress_threshold,
              echo_avg, echo_threshold, bin_width);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    reset_unit();

    for (int unsigned r = 0; r < resets; r++) begin
      repeat ($urandom_range(60_000, 160_000)) @(posedge clk);
      cells_pause = 1'b1;
      wait (cells_idle && cir_idle);
      reset_unit();
      cells_pause = 1'b0;
    end

    wait (cells_done && cir_done);
    repeat (SETTLE_CLOCKS) @(posedge clk);
    wait (sweep_space.size() == 0);
    repeat (10) @(posedge clk);
    $fdisplay(dump, "DONE");
    $fclose(dump);
    $display("FIGURE meas_tb_window_reads %0d", reads_done);
    $display("FIGURE meas_mer_evaluation_clocks_max %0d", mer_clocks_max);
    $display("FIGURE meas_echo_evaluation_clocks_max %0d", echo_clocks_max);
    if (tb_errors == 0) begin
      $display("TEST PASS");
    end else begin
      $display("FAIL %0d testbench errors", tb_errors);
    end
    $finish;
  end

endmodule
