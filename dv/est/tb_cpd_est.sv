// =============================================================================
// tb_cpd_est.sv : channel estimator unit testbench
// =============================================================================

module tb_cpd_est;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 3_000_000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real AMPLITUDE = 16384.0;
  localparam real PILOT = 7.0 / 3.0;
  localparam real ECHO = 0.31622776601683794;
  localparam int unsigned EXP_BASE = 13;

  logic clk = 1'b0;
  logic rst_n;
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
  cpd_cell_if cells ();
  cpd_class_if arrive ();
  cpd_class_if emit ();
  cpd_est_if out ();

  cpd_cir_if cir ();
  cpd_dc_if dc ();

  // Held carrier near 0 Hz from +held=K (absolute carrier), from symbol
  // +held_from on, with its terms. A symbol below +young_until names a zone of
  // half-width +zone_width around the held carrier or +zone_carrier.
  logic                            held_on = 1'b0;
  carrier_t                        held_k = '0;
  logic signed [DC_DISTANCE_W-1:0] held_delta = '0;
  logic        [    DC_TURN_W-1:0] held_step = '0;
  int unsigned                     held_from = 0;
  int unsigned                     young_until = 0;
  int unsigned                     zone_width = 63;

  assign dc.held          = held_on;
  assign dc.held_carrier  = held_k;
  assign dc.held_distance = held_delta;
  assign dc.held_turn_64  = held_step;
  assign dc.held_turn_32  = held_step;

  // The core alone sees each data symbol arrive once its terms are written
  logic arrival_pulse = 1'b0;

  // The terms of each symbol are written well ahead of its first cell, as the
  // front end writes them at the next boundary, long before the FFT drains it.
  initial begin
    dc.term_valid = 1'b0;
    dc.term_seq   = '0;
  end

  assign dc.term_held     = held_on && int'(dc.term_seq) >= int'(held_from);
  assign dc.term_carrier  = held_k;
  assign dc.term_distance = held_delta;
  assign dc.term_turn_64  = held_step;
  assign dc.term_turn_32  = held_step;
  assign dc.term_zone     = (int'(dc.term_seq) < young_until) ? DC_ZONE_W'(zone_width) : '0;

  initial begin
    int value;
    if ($value$plusargs("held=%d", value)) begin
      held_on = 1'b1;
      held_k  = CARRIER_W'(value);
    end
    if ($value$plusargs("held_distance=%d", value)) begin
      held_delta = DC_DISTANCE_W'(value);
    end
    if ($value$plusargs("held_turn=%d", value)) begin
      held_step = DC_TURN_W'(value);
    end
    if ($value$plusargs("zone_carrier=%d", value)) begin
      held_k = CARRIER_W'(value);
    end
    if ($value$plusargs("held_from=%d", value)) begin
      held_from = value;
    end
    if ($value$plusargs("young_until=%d", value)) begin
      young_until = value;
    end
    if ($value$plusargs("zone_width=%d", value)) begin
      zone_width = value;
    end
  end

  assign cir.cir_valid  = 1'b0;
  assign cir.cir_i      = '0;
  assign cir.cir_q      = '0;
  assign cir.cir_bin    = '0;
  assign cir.cir_last   = 1'b0;

`ifdef EST_CORE
  // The core alone, fed with emitted cells and pilot values as the timeline gives them
  cpd_est2d_if held ();
  logic        flush_event;

  assign flush_event = held.valid && held.ready && held.first && held.desc.flush;

  cpd_est_core dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus),
      .held       (held),
      .flush_event(flush_event),
      .flushed    (8'd0),
      .two_d_last (1'b0),
      .arrival    (arrival_pulse),
      .arrival_seq(sym_desc.seq),
      .out        (out),
      .cir        (cir.est),
      .dc     (dc.est)
  );
`else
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
`endif

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string       test_name = "flat";
  string       dump_name = "est_dump.txt";
  string       channel = "flat";
  real         echo_delay = 19.0;
  real         echo_gain = 0.5;
  real         echo_phase = 1.0;
  int unsigned symbols = 3;
  int          preamble_at = -1;
  int unsigned gi128 = 0;
  int unsigned mixed = 0;
  int unsigned notches = 0;
  int unsigned edges_inside = 0;
  int unsigned margin_edges = 0;
  int unsigned valid_percent = 100;
  int unsigned class_percent = 100;
  int unsigned ready_percent = 100;
  int unsigned grid_ready_percent = 100;
  int unsigned noise_sd = 0;
  int unsigned noise_after = 0;
  int          noise_step_at = -1;
  int unsigned first_lmod = 0;
  int          lidx_jump_at = -1;
  int          lidx_jump = 0;
  int          cpe = 0;
  int          cpe_step = 0;
  int unsigned exp_toggle = 0;
  int          exp_jump_at = -1;
  int          woff = 0;
  int unsigned fclass = 0;
  int unsigned window_start = 12345;
  int unsigned reset_at = 0;
  int          flush_at = -1;
  int unsigned two_d = 0;
  int          two_d_skip = -1;
  int          spread = -1;
  int          spread_from = 0;
  int          spread_late = -1;
  int          spread_late_from = 0;
  int          tone_at = 0;
  int          tone_db = 10;
  int          tone_from = 0;
  bit          tone_on = 1'b0;
  bit          sym_two_d;
  bit          spread_valid = 1'b0;
  bit          aborted = 1'b0;
  int          dump;
  int          seed = 7;
  int unsigned errors = 0;

  cfg_t        cfg;

  // ---------------------------------------------------------------------------
  // Symbol content
  // ---------------------------------------------------------------------------
  fft_sample_t cell_i                     [SPAN_CELLS];
  fft_sample_t cell_q                     [SPAN_CELLS];
  cell_class_e cell_cls                   [SPAN_CELLS];
  logic        cell_sign                  [SPAN_CELLS];
  logic        cell_pilot                 [SPAN_CELLS];
  est_sample_t pilot_i                    [SPAN_CELLS];
  est_sample_t pilot_q                    [SPAN_CELLS];
  sym_desc_t   sym_desc;

  function automatic logic carrier_live(input int k);
    if (k < int'(cfg.kmin) || k > int'(cfg.kmax)) return 1'b0;
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (cfg.notch[n].enable && k >= int'(cfg.notch[n].start) && k <= int'(cfg.notch[n].stop)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic cell_class_e carrier_class(input int k, input int lmod, input bit use_gi128);
    int step;
    int dx;
    step = use_gi128 ? 96 : 48;
    dx   = use_gi128 ? 24 : 12;
    if (!carrier_live(k)) return CLS_NULL;
    if (!carrier_live(k - 1) || !carrier_live(k + 1)) return CLS_EDGE;
    for (int c = 0; c < NUM_CP; c++) begin
      if (k % int'(KL1) == int'(CP_INDEX[c])) return CLS_CP;
    end
    if (k % step == dx * lmod) return CLS_SP;
    return CLS_DATA;
  endfunction

  function automatic logic pilot_sign(input int k);
    int unsigned h;
    h = (int'(k) * 32'd2654435761) >> 13;
    return h[0];
  endfunction

  function automatic int signed to_cell(input real value);
    int signed v;
    v = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (v > 131071) v = 131071;
    if (v < -131072) v = -131072;
    return v;
  endfunction

  task automatic channel_at(input int m, output real h_re, output real h_im);
    real delay;
    h_re = 1.0;
    h_im = 0.0;
    if (channel == "timing") begin
      delay = 3.0;
      h_re  = $cos(-TWO_PI * m * delay / 4096.0);
      h_im  = $sin(-TWO_PI * m * delay / 4096.0);
    end else if (channel == "twopath") begin
      delay = gi128 ? 25.0 : 50.0;
      h_re  = 1.0 + 0.5 * $cos(-TWO_PI * m * delay / 4096.0 + 1.0);
      h_im  = 0.5 * $sin(-TWO_PI * m * delay / 4096.0 + 1.0);
    end else if (channel == "inside") begin
      h_re = 1.0 + echo_gain * $cos(-TWO_PI * m * echo_delay / 4096.0 + echo_phase);
      h_im = echo_gain * $sin(-TWO_PI * m * echo_delay / 4096.0 + echo_phase);
    end else if (channel == "echo") begin
      // Echo at -10 dB and 90% of the guard
      delay = 0.9 * (gi128 ? 32.0 : 64.0);
      h_re  = 1.0 + ECHO * $cos(-TWO_PI * m * delay / 4096.0 + 1.0);
      h_im  = ECHO * $sin(-TWO_PI * m * delay / 4096.0 + 1.0);
    end
  endtask

  // Tone of symbol n in the derotated frame of its cells
  task automatic tone_derotated(input int n, input int m, output real t_re, output real t_im);
    real level;
    real phase;
    level = (n >= tone_from) ? AMPLITUDE * (10.0 ** (real'(tone_db) / 20.0)) : 0.0;
    phase = TWO_PI * (0.37 * real'(n) - real'(cpe + n * cpe_step) / 65536.0 -
                      real'(woff) * real'(m) / 4096.0);
    t_re = level * $cos(phase);
    t_im = level * $sin(phase);
  endtask

  // The tone on the cell of symbol n, and on the time-interpolated pilot value, which
  // mixes the least-squares values of symbols n + j - 4 and n + j with weights j/4 and
  // (4 - j)/4 as the timeline forms them
  task automatic tone_at_symbol(input int n, input int m, input int j, input logic sign,
                                output real t_re, output real t_im, output real p_re,
                                output real p_im);
    real e_re;
    real e_im;
    real a_re;
    real a_im;
    real ls;
    ls = (n >= tone_from) ? AMPLITUDE * (10.0 ** (real'(tone_db) / 20.0)) : 0.0;
    t_re = ls * $cos(TWO_PI * 0.37 * real'(n));
    t_im = ls * $sin(TWO_PI * 0.37 * real'(n));
    tone_derotated(n + j - 4, m, e_re, e_im);
    tone_derotated(n + j, m, a_re, a_im);
    ls = (sign ? -3.0 : 3.0) / 7.0;
    p_re = ls * (real'(j) * e_re + real'(4 - j) * a_re) / 4.0;
    p_im = ls * (real'(j) * e_im + real'(4 - j) * a_im) / 4.0;
  endtask

  task automatic build_symbol(input int number, input int lidx, input bit preamble);
    int          k;
    int          m;
    real         h_re;
    real         h_im;
    real         x_re;
    real         x_im;
    real         y_re;
    real         y_im;
    real         turn;
    real         n_re;
    real         n_im;
    real         p_re;
    real         p_im;
    real         gain;
    real         spread_weight;
    real         tone_re;
    real         tone_im;
    real         tone_pilot_re;
    real         tone_pilot_im;
    fft_sample_t twin_i;
    fft_sample_t twin_q;
    est_sample_t twin_pilot_i;
    est_sample_t twin_pilot_q;
    int          symbol_cpe;
    int unsigned symbol_noise;
    int          dx;
    int          comb;
    cell_class_e physical;
    symbol_cpe = cpe + number * cpe_step;
    symbol_noise = (noise_step_at >= 0 && number >= noise_step_at) ? noise_after : noise_sd;
    sym_desc = '0;
    sym_desc.seq = SEQ_W'(number);
    sym_desc.lidx = LIDX_W'(lidx);
    sym_desc.preamble = preamble;
    sym_desc.gi128 = (mixed != 0) ? number[0] : gi128[0];
    sym_desc.cpe = PHASE_W'(symbol_cpe);
    sym_desc.woff = WOFF_W'(woff);
    sym_desc.exponent = EXP_W'(EXP_BASE + ((exp_toggle != 0) ? number % 2 : 0) +
                               ((exp_jump_at >= 0 && number >= exp_jump_at) ? 3 : 0));
    sym_desc.flush = (number == flush_at);
    // Mantissas halve for every step of the block exponent
    gain = 1.0;
    for (int e = int'(EXP_BASE); e < int'(sym_desc.exponent); e++) begin
      gain = gain / 2.0;
    end
    sym_two_d = (two_d != 0) && !preamble && number != two_d_skip;
    dx = sym_desc.gi128 ? 24 : 12;
    if (spread >= 0 && number == spread_from) begin
      cfg_bus.meas_status.delay_spread <= 12'(spread);
      cfg_bus.meas_status.echo_updates <= cfg_bus.meas_status.echo_updates + 1'b1;
      spread_valid = 1'b1;
    end
    if (spread_late >= 0 && number == spread_late_from) begin
      cfg_bus.meas_status.delay_spread <= 12'(spread_late);
      cfg_bus.meas_status.echo_updates <= cfg_bus.meas_status.echo_updates + 1'b1;
      spread_valid = 1'b1;
    end
    // Let the core see a new spread before the symbol's first cell
    repeat (2) @(posedge clk);
    $fdisplay(dump, "SYM %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", number, lidx, preamble,
              sym_desc.gi128, int'(sym_desc.cpe), woff, sym_desc.flush, sym_desc.exponent,
              sym_two_d, spread_valid,
              (number >= spread_late_from && spread_late >= 0) ? spread_late : spread);
    for (int s = 0; s < int'(SPAN_CELLS); s++) begin
      k = int'(window_start) - int'(SPAN_MARGIN) + s;
      m = s - int'(SPAN_HALF);
      physical = carrier_class(k, lidx % 4, sym_desc.gi128);
      cell_cls[s] = (s < int'(SPAN_MARGIN) || s >= int'(SPAN_MARGIN + KL1)) ? CLS_MARGIN : physical;
      cell_sign[s] = (physical inside {CLS_EDGE, CLS_CP, CLS_SP}) && pilot_sign(k);
      channel_at(m, h_re, h_im);
      if (preamble) begin
        x_re = ($urandom_range(1) ? 1.0 : -1.0) * 0.7071;
        x_im = ($urandom_range(1) ? 1.0 : -1.0) * 0.7071;
      end else if (physical == CLS_NULL) begin
        x_re = 0.0;
        x_im = 0.0;
      end else if (physical == CLS_DATA) begin
        x_re = ($urandom_range(1) ? 1.0 : -1.0) * 0.7071;
        x_im = ($urandom_range(1) ? 1.0 : -1.0) * 0.7071;
      end else begin
        x_re = pilot_sign(k) ? -PILOT : PILOT;
        x_im = 0.0;
      end
      y_re = AMPLITUDE * (h_re * x_re - h_im * x_im);
      y_im = AMPLITUDE * (h_re * x_im + h_im * x_re);
      turn = TWO_PI * (real'(symbol_cpe) / 65536.0 + real'(woff) * real'(m) / 4096.0);
      if (!preamble) begin
        n_re = y_re * $cos(turn) - y_im * $sin(turn);
        n_im = y_re * $sin(turn) + y_im * $cos(turn);
        y_re = n_re;
        y_im = n_im;
      end
      n_re = 0.0;
      n_im = 0.0;
      if (symbol_noise != 0) begin
        n_re = real'($dist_normal(seed, 0, symbol_noise));
        n_im = real'($dist_normal(seed, 0, symbol_noise));
      end

      // Ingress tone on one span cell, its phase turning from symbol to symbol
      comb = ((k / dx) - lidx) % 4;
      if (comb < 0) comb += 4;
      tone_re = 0.0;
      tone_im = 0.0;
      tone_pilot_re = 0.0;
      tone_pilot_im = 0.0;
      if (tone_on && !preamble && s == tone_at + int'(SPAN_MARGIN)) begin
        tone_at_symbol(number, m, comb, cell_sign[s], tone_re, tone_im, tone_pilot_re,
                       tone_pilot_im);
      end

      cell_i[s] = FFT_W'(to_cell(gain * (y_re + tone_re + n_re)));
      cell_q[s] = FFT_W'(to_cell(gain * (y_im + tone_im + n_im)));
      twin_i = FFT_W'(to_cell(gain * (y_re + n_re)));
      twin_q = FFT_W'(to_cell(gain * (y_im + n_im)));
      // A time-interpolated pilot carries the noise of its two pilots by their weights
      spread_weight = $sqrt(real'((4 - comb) * (4 - comb) + comb * comb) / 16.0) * 3.0 / 7.0;
      cell_pilot[s] = sym_two_d && carrier_live(k) && (k % dx == 0);
      pilot_i[s] = '0;
      pilot_q[s] = '0;
      twin_pilot_i = '0;
      twin_pilot_q = '0;
      if (cell_pilot[s]) begin
        p_re = 0.0;
        p_im = 0.0;
        if (symbol_noise != 0) begin
          p_re = real'($dist_normal(seed, 0, symbol_noise)) * spread_weight;
          p_im = real'($dist_normal(seed, 0, symbol_noise)) * spread_weight;
        end
        pilot_i[s] = EST_W'(to_cell(gain * (AMPLITUDE * h_re + p_re + tone_pilot_re)));
        pilot_q[s] = EST_W'(to_cell(gain * (AMPLITUDE * h_im + p_im + tone_pilot_im)));
        twin_pilot_i = EST_W'(to_cell(gain * (AMPLITUDE * h_re + p_re)));
        twin_pilot_q = EST_W'(to_cell(gain * (AMPLITUDE * h_im + p_im)));
      end
      if (tone_on && !preamble && s == tone_at + int'(SPAN_MARGIN)) begin
        $fdisplay(dump, "TWIN %0d %0d %0d %0d %0d", s, twin_i, twin_q, int'(twin_pilot_i),
                  int'(twin_pilot_q));
      end
      $fdisplay(dump, "IN %0d %0d %0d %0d %f %f %f %f %0d %0d %0d", cell_i[s], cell_q[s],
                int'(cell_cls[s]), cell_sign[s], gain * AMPLITUDE * h_re, gain * AMPLITUDE * h_im,
                gain * n_re, gain * n_im, cell_pilot[s], int'(pilot_i[s]), int'(pilot_q[s]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic configure();
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.manual       = 1'b1;
    cfg.gi128        = gi128[0];
    cfg.window_start = CARRIER_W'(window_start);
    cfg.fclass_force = (fclass != 0);
    cfg.man_fclass   = FCLASS_W'(fclass);
    cfg.est_2d       = (two_d != 0);
    if (edges_inside != 0) begin
      cfg.kmin = CARRIER_W'(window_start + 37);
      cfg.kmax = CARRIER_W'(window_start + KL1 - 30);
    end else if (margin_edges != 0) begin
      cfg.kmin = CARRIER_W'(window_start - 89);
      cfg.kmax = CARRIER_W'(window_start + KL1 + 61);
      cfg.notch[3] = '{
          enable: 1'b1,
          start: CARRIER_W'(window_start - 60),
          stop: CARRIER_W'(window_start - 47)
      };
      cfg.notch[4] = '{
          enable: 1'b1,
          start: CARRIER_W'(window_start + KL1 + 20),
          stop: CARRIER_W'(window_start + KL1 + 31)
      };
    end else begin
      cfg.kmin = CARRIER_W'(window_start - 500);
      cfg.kmax = CARRIER_W'(window_start + KL1 + 500);
    end
    if (notches != 0) begin
      cfg.notch[0] = '{
          enable: 1'b1,
          start: CARRIER_W'(window_start + 1003),
          stop: CARRIER_W'(window_start + 1100)
      };
      cfg.notch[1] = '{
          enable: 1'b1,
          start: CARRIER_W'(window_start + 2501),
          stop: CARRIER_W'(window_start + 2517)
      };
      cfg.notch[2] = '{
          enable: 1'b1,
          start: CARRIER_W'(window_start - 60),
          stop: CARRIER_W'(window_start - 41)
      };
    end
    cfg_bus.cfg         = cfg;
    cfg_bus.meas_status = '0;
    $fwrite(dump, "CFG %0d %0d %0d %0d %0d", window_start, cfg.kmin, cfg.kmax, cfg.fclass_force,
            cfg.man_fclass);
    for (int n = 0; n < NUM_NOTCH; n++) begin
      $fwrite(dump, " %0d %0d %0d", cfg.notch[n].enable, cfg.notch[n].start, cfg.notch[n].stop);
    end
    $fwrite(dump, " %0d\n", cfg.est_2d);
  endtask

  // ---------------------------------------------------------------------------
  // Cell and class sources
  // ---------------------------------------------------------------------------
  int unsigned symbols_sent = 0;
  event        symbol_built;
  event        symbol_sent;

  initial begin
`ifdef EST_CORE
    held.valid       = 1'b0;
`endif
    cells.valid      = 1'b0;
    arrive.req_ready = 1'b0;
    arrive.valid     = 1'b0;
    emit.req_ready   = 1'b0;
    emit.valid       = 1'b0;
  end

  task automatic send_terms();
    dc.term_valid <= 1'b1;
    dc.term_seq   <= sym_desc.seq;
    @(posedge clk);
    dc.term_valid <= 1'b0;
    $fdisplay(dump, "TERMS %0d %0d %0d %0d %0d", int'(dc.term_seq), dc.term_held,
              int'(dc.term_carrier), int'(dc.term_distance), int'(dc.term_zone));
    repeat (3) @(posedge clk);
    arrival_pulse <= !sym_desc.preamble;
    @(posedge clk);
    arrival_pulse <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

`ifdef EST_CORE
  task automatic drive_held();
    int s;
    s = 0;
    while (s < int'(SPAN_CELLS) && !aborted) begin
      held.valid       <= ($urandom_range(99) < valid_percent);
      held.i           <= cell_i[s];
      held.q           <= cell_q[s];
      held.span        <= span_t'(s);
      held.first       <= (s == 0);
      held.last        <= (s == int'(SPAN_CELLS) - 1);
      held.desc        <= sym_desc;
      held.cls         <= sym_desc.preamble ? CLS_DATA : cell_cls[s];
      held.sign        <= !sym_desc.preamble && cell_sign[s];
      held.two_d       <= sym_two_d;
      held.flushed     <= 1'b0;
      held.pilot_valid <= cell_pilot[s];
      held.pilot_i     <= pilot_i[s];
      held.pilot_q     <= pilot_q[s];
      @(posedge clk);
      if (held.valid && held.ready) begin
        s++;
      end
    end
    held.valid <= 1'b0;
  endtask
`endif

  task automatic drive_cells();
    int s;
    s = 0;
    while (s < int'(SPAN_CELLS) && !aborted) begin
      cells.valid <= ($urandom_range(99) < valid_percent);
      cells.i     <= cell_i[s];
      cells.q     <= cell_q[s];
      cells.span  <= span_t'(s);
      cells.first <= (s == 0);
      cells.last  <= (s == int'(SPAN_CELLS) - 1);
      cells.desc  <= sym_desc;
      @(posedge clk);
      if (cells.valid && cells.ready) begin
        s++;
      end
    end
    cells.valid <= 1'b0;
  endtask

  task automatic drive_classes();
    int s;
    while (!arrive.req_valid && !aborted) begin
      @(posedge clk);
    end
    if (aborted) begin
      return;
    end
    repeat ($urandom_range(3)) @(posedge clk);
    arrive.req_ready <= 1'b1;
    @(posedge clk);
    arrive.req_ready <= 1'b0;
    if (arrive.req_lmod != 2'(sym_desc.lidx) || arrive.req_gi128 != sym_desc.gi128) begin
      errors++;
      $display("FAIL class request for lmod %0d gi128 %0d", arrive.req_lmod, arrive.req_gi128);
    end
    s = 0;
    while (s < int'(SPAN_CELLS) && !aborted) begin
      arrive.valid <= ($urandom_range(99) < class_percent);
      arrive.cls   <= cell_cls[s];
      arrive.sign  <= cell_sign[s];
      arrive.span  <= span_t'(s);
      arrive.last  <= (s == int'(SPAN_CELLS) - 1);
      @(posedge clk);
      if (arrive.valid && arrive.ready) begin
        s++;
      end
    end
    arrive.valid <= 1'b0;
  endtask

  initial begin
    int lidx;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("dump=%s", dump_name));
    void'($value$plusargs("channel=%s", channel));
    void'($value$plusargs("echo_delay=%f", echo_delay));
    void'($value$plusargs("echo_gain=%f", echo_gain));
    void'($value$plusargs("echo_phase=%f", echo_phase));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("preamble_at=%d", preamble_at));
    void'($value$plusargs("gi128=%d", gi128));
    void'($value$plusargs("mixed=%d", mixed));
    void'($value$plusargs("notches=%d", notches));
    void'($value$plusargs("inside=%d", edges_inside));
    void'($value$plusargs("margin_edges=%d", margin_edges));
    void'($value$plusargs("valid=%d", valid_percent));
    void'($value$plusargs("class=%d", class_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("grid_ready=%d", grid_ready_percent));
    void'($value$plusargs("noise=%d", noise_sd));
    void'($value$plusargs("noise_after=%d", noise_after));
    void'($value$plusargs("noise_step_at=%d", noise_step_at));
    void'($value$plusargs("lmod=%d", first_lmod));
    void'($value$plusargs("lidx_jump_at=%d", lidx_jump_at));
    void'($value$plusargs("lidx_jump=%d", lidx_jump));
    void'($value$plusargs("cpe=%d", cpe));
    void'($value$plusargs("cpe_step=%d", cpe_step));
    void'($value$plusargs("exp_toggle=%d", exp_toggle));
    void'($value$plusargs("exp_jump_at=%d", exp_jump_at));
    void'($value$plusargs("woff=%d", woff));
    void'($value$plusargs("fclass=%d", fclass));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("two_d=%d", two_d));
    void'($value$plusargs("two_d_skip=%d", two_d_skip));
    tone_on = $value$plusargs("tone_at=%d", tone_at);
    void'($value$plusargs("tone_from=%d", tone_from));
    void'($value$plusargs("window_start=%d", window_start));
    void'($value$plusargs("tone_db=%d", tone_db));
    void'($value$plusargs("spread=%d", spread));
    void'($value$plusargs("spread_from=%d", spread_from));
    void'($value$plusargs("spread_late=%d", spread_late));
    void'($value$plusargs("spread_late_from=%d", spread_late_from));
    dump = $fopen(dump_name, "w");
    configure();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    lidx = int'(first_lmod);
    for (int n = 0; n < int'(symbols); n++) begin
      if (n == lidx_jump_at) begin
        lidx += lidx_jump;
      end
      build_symbol(n, lidx, n == preamble_at);
      send_terms();
`ifdef EST_CORE
      drive_held();
      if (n != preamble_at) begin
        lidx++;
      end
`else
      if (n != preamble_at) begin
        fork
          drive_cells();
          drive_classes();
        join
        lidx++;
      end else begin
        drive_cells();
      end
`endif
      if (aborted) begin
        wait (rst_n === 1'b1);
        aborted = 1'b0;
      end
      symbols_sent++;
    end
  end

  // Datapath reset in mid-traffic, sources restart on the next symbol
  initial begin
    wait (rst_n === 1'b1);
    if (reset_at != 0) begin
      wait (cycle == reset_at);
      @(posedge clk);
      rst_n <= 1'b0;
      aborted = 1'b1;
      cells.valid      <= 1'b0;
      arrive.valid     <= 1'b0;
      arrive.req_ready <= 1'b0;
      // The sink may still log a cell taken on the edge that applies the reset
      repeat (3) @(posedge clk);
      $fdisplay(dump, "RESET");
      rst_n <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output sink
  // ---------------------------------------------------------------------------
  int unsigned received = 0;
  int unsigned in_symbol = 0;
  int          last_seq = -1;
  int          done_seq = -1;

  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // Grid export sink
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cir.grid_ready <= ($urandom_range(99) < grid_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && dc.report_valid) begin
      $fdisplay(dump, "DCREPORT %0d %0d %0d %0d %0d %0d %0d %0d", int'(dc.report_seq),
                int'(dc.report_raw_i), int'(dc.report_raw_q), int'(dc.report_fill_i),
                int'(dc.report_fill_q), int'(dc.report_continual), int'(dc.report_distance),
                int'(dc.report_turn));
    end
  end

  always @(posedge clk) begin
    if (rst_n && cir.grid_valid && cir.grid_ready) begin
      $fdisplay(dump, "GRID %0d %0d %0d", int'(cir.grid_i), int'(cir.grid_q), int'(cir.grid_last));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_symbol <= 0;
    end else if (out.valid && out.ready) begin
      $fdisplay(dump, "OUT %0d %0d %0d %0d %0d %0d %0d %0d", int'(out.span), int'(out.i),
                int'(out.q), int'(out.h_i), int'(out.h_q), int'(out.nvar), int'(out.nvar_exp),
                int'(out.cls));
      if (int'(out.span) != int'(in_symbol) || out.first != (out.span == '0) ||
          out.last != (out.span == span_t'(SPAN_CELLS - 1)) ||
          (out.first ? int'(out.desc.seq) <= last_seq : int'(out.desc.seq) != last_seq)) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL output %0d: span %0d first %0d last %0d seq %0d", received, out.span,
                   out.first, out.last, out.desc.seq);
        end
      end
      last_seq  <= int'(out.desc.seq);
      in_symbol <= out.last ? 0 : in_symbol + 1;
      if (out.last) begin
        done_seq <= int'(out.desc.seq);
      end
      received++;
    end
  end

  // Largest fill of the look-ahead line
  int unsigned line_peak = 0;

  always @(posedge clk) begin
`ifdef EST_CORE
    if (rst_n && int'(dut.u_line.count) > int'(line_peak)) begin
      line_peak <= int'(dut.u_line.count);
    end
`else
    if (rst_n && int'(dut.u_core.u_line.count) > int'(line_peak)) begin
      line_peak <= int'(dut.u_core.u_line.count);
    end
`endif
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1);
    wait (symbols_sent == symbols && done_seq == int'(symbols) - 1);
    repeat (50) @(posedge clk);
`ifdef EST_CORE
    wait (!dut.u_export.streaming);
`else
    wait (!dut.u_core.u_export.streaming);
`endif
    repeat (5) @(posedge clk);
    $fdisplay(dump, "DROPS %0d", int'(cfg_bus.est_status.grid_drops));
    $fclose(dump);
    if (out.valid) begin
      errors++;
      $display("FAIL extra output cell");
    end
    $display("FIGURE est_cycles_per_symbol %0d", cycle / symbols);
    $display("FIGURE est_line_peak %0d", line_peak);
    if (errors == 0) begin
      $display("TEST PASS %s: %0d symbols", test_name, symbols);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
