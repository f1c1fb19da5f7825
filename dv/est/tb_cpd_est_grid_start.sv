// =============================================================================
// tb_cpd_est_grid_start.sv : segment starting on a scattered pilot
// =============================================================================

module tb_cpd_est_grid_start;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SymbolClocks = 4 * SPAN_CELLS + 4000;  // budget per symbol
  localparam real Amplitude = 16384.0;
  localparam real Pilot = 7.0 / 3.0;
  localparam real ErrorLimitDb = -40.0;  // per cell, against the flat channel

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  cpd_cfg_if cfg_bus ();
  cpd_cell_if cells ();
  cpd_class_if arrive ();
  cpd_class_if emit ();
  cpd_est_if out ();

  cpd_cir_if cir ();
  cpd_dc_if dc ();

  assign dc.held         = 1'b0;
  assign dc.held_carrier = '0;
  assign dc.held_distance = '0;
  assign dc.held_turn_64 = '0;
  assign dc.held_turn_32 = '0;
  assign dc.term_valid   = 1'b0;
  assign dc.term_seq     = '0;
  assign dc.term_held    = 1'b0;
  assign dc.term_carrier = '0;
  assign dc.term_distance = '0;
  assign dc.term_turn_64 = '0;
  assign dc.term_turn_32 = '0;
  assign dc.term_zone    = '0;

  assign cir.grid_ready = 1'b1;
  assign cir.cir_valid  = 1'b0;
  assign cir.cir_i      = '0;
  assign cir.cir_q      = '0;
  assign cir.cir_bin    = '0;
  assign cir.cir_last   = 1'b0;

  cpd_est dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus),
      .cells  (cells),
      .arrive (arrive),
      .emit   (emit),
      .out    (out),
      .cir    (cir.est),
      .dc     (dc.est)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string       label = "grid_start";
  int unsigned gi128 = 0;
  int unsigned first_lmod = 0;
  int unsigned window_start = 17496;
  int          kmin_offset = 0;  // Kmin relative to the window start
  int          kmax_offset = KL1 + 500;  // Kmax relative to the window start
  int          notch_start = 0;  // notch 0, relative to the window start
  int          notch_stop = -1;  // notch 0 is disabled while stop < start
  int unsigned symbols = 2;
  int unsigned errors = 0;
  cfg_t        cfg;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol content
  // ---------------------------------------------------------------------------
  fft_sample_t cell_i   [SPAN_CELLS];
  fft_sample_t cell_q   [SPAN_CELLS];
  cell_class_e cell_cls [SPAN_CELLS];
  logic        cell_sign[SPAN_CELLS];
  logic        checked  [SPAN_CELLS];
  sym_desc_t   sym_desc;

  function automatic bit carrier_live(input int k);
    if (cfg.notch[0].enable && k >= int'(cfg.notch[0].start) && k <= int'(cfg.notch[0].stop)) begin
      return 1'b0;
    end
    return k >= int'(cfg.kmin) && k <= int'(cfg.kmax);
  endfunction

  function automatic cell_class_e carrier_class(input int k, input int lmod);
    int step;
    int dx;
    step = (gi128 != 0) ? DX_1_128 * DY : DX_1_64 * DY;
    dx   = (gi128 != 0) ? DX_1_128 : DX_1_64;
    if (!carrier_live(k)) return CLS_NULL;
    if (!carrier_live(k - 1) || !carrier_live(k + 1)) return CLS_EDGE;
    for (int c = 0; c < NUM_CP; c++) begin
      if (k % int'(KL1) == int'(CP_INDEX[c])) return CLS_CP;
    end
    if (k % step == dx * lmod) return CLS_SP;
    return CLS_DATA;
  endfunction

  // Any sign pattern will do, since the estimator removes it
  function automatic logic pilot_sign(input int k);
    int unsigned hash;
    hash = (k * 32'd2654435761) >> 13;
    return hash[0];
  endfunction

  // Flat channel of gain Amplitude, QPSK data
  task automatic build_symbol(input int number, input int lidx);
    int  k;
    real x_re;
    real x_im;

    sym_desc       = '0;
    sym_desc.seq   = SEQ_W'(number);
    sym_desc.lidx  = LIDX_W'(lidx);
    sym_desc.gi128 = gi128[0];
    for (int s = 0; s < int'(SPAN_CELLS); s++) begin
      k = int'(window_start) - int'(SPAN_MARGIN) + s;
      cell_cls[s] = carrier_class(k, lidx % DY);
      checked[s] = (cell_cls[s] != CLS_NULL) && s >= int'(SPAN_MARGIN) &&
          s < int'(SPAN_MARGIN + KL1);
      cell_sign[s] = (cell_cls[s] inside {CLS_EDGE, CLS_CP, CLS_SP}) && pilot_sign(k);
      if (s < int'(SPAN_MARGIN) || s >= int'(SPAN_MARGIN + KL1)) cell_cls[s] = CLS_MARGIN;
      if (!carrier_live(k)) begin
        x_re = 0.0;
        x_im = 0.0;
      end else if (carrier_class(k, lidx % DY) == CLS_DATA) begin
        x_re = ($urandom_range(1) != 0) ? 0.7071 : -0.7071;
        x_im = ($urandom_range(1) != 0) ? 0.7071 : -0.7071;
      end else begin
        x_re = pilot_sign(k) ? -Pilot : Pilot;
        x_im = 0.0;
      end
      cell_i[s] = FFT_W'($rtoi(Amplitude * x_re));
      cell_q[s] = FFT_W'($rtoi(Amplitude * x_im));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cell and class sources
  // ---------------------------------------------------------------------------
  initial begin
    cells.valid      = 1'b0;
    arrive.req_ready = 1'b0;
    arrive.valid     = 1'b0;
    emit.req_ready   = 1'b0;
    emit.valid       = 1'b0;
    out.ready        = 1'b1;
  end

  task automatic drive_cells();
    int s;
    s = 0;
    while (s < int'(SPAN_CELLS)) begin
      cells.valid <= 1'b1;
      cells.i     <= cell_i[s];
      cells.q     <= cell_q[s];
      cells.span  <= span_t'(s);
      cells.first <= (s == 0);
      cells.last  <= (s == int'(SPAN_CELLS) - 1);
      cells.desc  <= sym_desc;
      @(posedge clk);
      if (cells.valid && cells.ready) s++;
    end
    cells.valid <= 1'b0;
  endtask

  task automatic drive_classes();
    int s;
    while (!arrive.req_valid) @(posedge clk);
    arrive.req_ready <= 1'b1;
    @(posedge clk);
    arrive.req_ready <= 1'b0;
    s = 0;
    while (s < int'(SPAN_CELLS)) begin
      arrive.valid <= 1'b1;
      arrive.cls   <= cell_cls[s];
      arrive.sign  <= cell_sign[s];
      arrive.span  <= span_t'(s);
      arrive.last  <= (s == int'(SPAN_CELLS) - 1);
      @(posedge clk);
      if (arrive.valid && arrive.ready) s++;
    end
    arrive.valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  int unsigned next_span = 0;
  int unsigned done_symbols = 0;
  real         worst_db = -200.0;

  always @(posedge clk) begin
    real error_re;
    real error_im;
    real error_db;

    if (rst_n && out.valid && out.ready) begin
      if (int'(out.span) != int'(next_span)) begin
        fail($sformatf("span %0d, expected %0d", out.span, next_span));
      end
      if (checked[out.span]) begin
        error_re = real'(out.h_i) - Amplitude;
        error_im = real'(out.h_q);
        error_db = 10.0 *
            $log10((error_re * error_re + error_im * error_im + 1.0e-3) / (Amplitude * Amplitude));
        if (error_db > worst_db) worst_db = error_db;
        if (error_db > ErrorLimitDb) begin
          fail($sformatf(
               "span %0d: estimate %0d %0d, error %0.1f dB", out.span, out.h_i, out.h_q, error_db));
        end
      end
      next_span = out.last ? 0 : next_span + 1;
      if (out.last) done_symbols++;
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned waited;

    void'($value$plusargs("label=%s", label));
    void'($value$plusargs("gi128=%d", gi128));
    void'($value$plusargs("lmod=%d", first_lmod));
    void'($value$plusargs("window_start=%d", window_start));
    void'($value$plusargs("kmin_offset=%d", kmin_offset));
    void'($value$plusargs("kmax_offset=%d", kmax_offset));
    void'($value$plusargs("notch_start=%d", notch_start));
    void'($value$plusargs("notch_stop=%d", notch_stop));
    void'($value$plusargs("symbols=%d", symbols));

    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.manual       = 1'b1;
    cfg.gi128        = gi128[0];
    cfg.window_start = CARRIER_W'(window_start);
    cfg.kmin         = CARRIER_W'(int'(window_start) + kmin_offset);
    cfg.kmax         = CARRIER_W'(int'(window_start) + kmax_offset);
    if (notch_stop >= notch_start) begin
      cfg.notch[0] = '{
          enable: 1'b1,
          start: CARRIER_W'(int'(window_start) + notch_start),
          stop: CARRIER_W'(int'(window_start) + notch_stop)
      };
    end
    cfg_bus.cfg         = cfg;
    cfg_bus.meas_status = '0;
    $display("window %0d, Kmin %0d, Kmax %0d, first l mod 4 %0d, GI 1/%0d", window_start, cfg.kmin,
             cfg.kmax, first_lmod, (gi128 != 0) ? 128 : 64);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Each symbol must leave whole before its budget runs out
    for (int n = 0; n < int'(symbols); n++) begin
      build_symbol(n, int'(first_lmod) + n);
      fork
        drive_cells();
        drive_classes();
      join_none
      waited = 0;
      while (done_symbols != n + 1 && waited < SymbolClocks) begin
        @(posedge clk);
        waited++;
      end
      if (done_symbols != n + 1) begin
        fail($sformatf(
             "symbol %0d: %0d of %0d estimates after %0d clocks",
             n,
             next_span,
             SPAN_CELLS,
             SymbolClocks
             ));
        break;
      end
      wait fork;
    end

    repeat (50) @(posedge clk);
    if (out.valid) fail("estimate left over after the last symbol");
    $display("FIGURE est_%s_worst_error_db %0.1f", label, worst_db);
    if (errors == 0) $display("TEST PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
