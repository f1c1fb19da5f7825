// =============================================================================
// tb_cpd_fe.sv : front-end unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_cpd_fe;

  import cpd_pkg::*;

  localparam realtime CLK_PERIOD = 13.672ns;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979;
  localparam int unsigned STEP_ONE = 1 << STEP_FRAC;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  cpd_cfg_if cfg_bus ();
  cpd_sample_if #(.WIDTH(IN_W)) in_bus ();
  cpd_sample_if #(.WIDTH(ELEM_W)) out_bus ();
  cpd_loop_if loop_bus ();
  cpd_dc_if dc_bus ();

  cpd_fe dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus),
      .in     (in_bus),
      .out    (out_bus),
      .loop   (loop_bus),
      .dc     (dc_bus)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string test_name;
  int    stim_file;
  int    out_file;
  int    log_file;
  int    cycle;
  int    errors;
  int    out_count;
  int    clip_events;
  int    rate_events;
  int    expected_drops;
  int    last_accept;
  int    strobes;
  bit    logging;

  // Cycle counter from the release of reset
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
  end

  // First output count with the AGC settled
  int settle_outputs;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_outputs <= -1;
    end else if (cfg_bus.fe_status.agc_settled && settle_outputs < 0) begin
      settle_outputs <= out_count;
    end
  end

  // Output and event capture
  always @(posedge clk) begin
    if (rst_n && logging) begin
      if (out_bus.valid) begin
        $fdisplay(out_file, "%0d %0d %0d", cycle, out_bus.i, out_bus.q);
        out_count++;
      end
      if (cfg_bus.fe_events[EV_CLIP]) begin
        clip_events++;
      end
      if (cfg_bus.fe_events[EV_INPUT_RATE]) begin
        rate_events++;
      end
    end
  end

  // Hold terms of each framed symbol
  always @(posedge clk) begin
    if (rst_n && logging && dc_bus.term_valid) begin
      $fdisplay(log_file, "term %0d %0d %0d %0d", cycle, longint'(dc_bus.term_seq),
                longint'(dc_bus.term_held), longint'(dc_bus.term_zone));
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic cfg_defaults();
    cfg_bus.cfg                = '0;
    cfg_bus.seq_state          = SEQ_IDLE;
    cfg_bus.loops_open         = 1'b1;
    cfg_bus.cfg.enable         = 1'b1;
    cfg_bus.cfg.manual         = 1'b1;
    cfg_bus.cfg.man_step       = 32'h2000_0000;
    cfg_bus.cfg.agc_gain_value = 16'd4096;
    cfg_bus.cfg.agc_target     = 16'd2048;
    loop_bus.nco_word          = '0;
    loop_bus.step_corr         = '0;
    loop_bus.step_jump         = '0;
    loop_bus.slip_valid        = 1'b0;
    loop_bus.slip_late         = 1'b0;
    loop_bus.cpe_valid         = 1'b0;
    loop_bus.cpe               = '0;
    loop_bus.boundary          = 1'b0;
    loop_bus.bnd_framed        = 1'b0;
    loop_bus.bnd_seq           = '0;
    loop_bus.bnd_index         = '0;
    loop_bus.bnd_gi128         = 1'b0;
    dc_bus.report_valid        = 1'b0;
    dc_bus.report_seq          = '0;
    dc_bus.report_raw_i        = '0;
    dc_bus.report_raw_q        = '0;
    dc_bus.report_fill_i       = '0;
    dc_bus.report_fill_q       = '0;
    dc_bus.report_continual    = 1'b0;
    dc_bus.report_distance     = '0;
    dc_bus.report_turn         = '0;
    loop_bus.apply_valid       = 1'b0;
    loop_bus.apply_index       = '0;
    loop_bus.restart_req       = 1'b0;
    loop_bus.restart_index     = '0;
    in_bus.valid               = 1'b0;
    in_bus.i                   = '0;
    in_bus.q                   = '0;
  endtask

  task automatic write_cfg();
    $fdisplay(log_file, "cfg bw6 %0d", longint'(cfg_bus.cfg.bw6));
    $fdisplay(log_file, "cfg loops_open %0d", longint'(cfg_bus.loops_open));
    $fdisplay(log_file, "cfg man_nco %0d", longint'(cfg_bus.cfg.man_nco));
    $fdisplay(log_file, "cfg man_step %0d", longint'(cfg_bus.cfg.man_step));
    $fdisplay(log_file, "cfg nco_word %0d", longint'(loop_bus.nco_word));
    $fdisplay(log_file, "cfg step_corr %0d", longint'(loop_bus.step_corr));
    $fdisplay(log_file, "cfg dc_freeze %0d", longint'(cfg_bus.cfg.dc_freeze));
    $fdisplay(log_file, "cfg dc_override %0d", longint'(cfg_bus.cfg.dc_override));
    $fdisplay(log_file, "cfg iq_freeze %0d", longint'(cfg_bus.cfg.iq_freeze));
    $fdisplay(log_file, "cfg iq_override %0d", longint'(cfg_bus.cfg.iq_override));
    $fdisplay(log_file, "cfg agc_freeze %0d", longint'(cfg_bus.cfg.agc_freeze));
    $fdisplay(log_file, "cfg agc_override %0d", longint'(cfg_bus.cfg.agc_override));
    $fdisplay(log_file, "cfg dc_shift %0d", longint'(cfg_bus.cfg.dc_shift));
    $fdisplay(log_file, "cfg iq_shift %0d", longint'(cfg_bus.cfg.iq_shift));
    $fdisplay(log_file, "cfg agc_shift %0d", longint'(cfg_bus.cfg.agc_shift));
    $fdisplay(log_file, "cfg dc_i_value %0d", longint'(cfg_bus.cfg.dc_i_value));
    $fdisplay(log_file, "cfg dc_q_value %0d", longint'(cfg_bus.cfg.dc_q_value));
    $fdisplay(log_file, "cfg iq_gain_value %0d", longint'(cfg_bus.cfg.iq_gain_value));
    $fdisplay(log_file, "cfg iq_phase_value %0d", longint'(cfg_bus.cfg.iq_phase_value));
    $fdisplay(log_file, "cfg agc_gain_value %0d", longint'(cfg_bus.cfg.agc_gain_value));
    $fdisplay(log_file, "cfg agc_target %0d", longint'(cfg_bus.cfg.agc_target));
    $fdisplay(log_file, "cfg window_start %0d", longint'(cfg_bus.cfg.window_start));
    $fdisplay(log_file, "cfg gi128 %0d", longint'(cfg_bus.cfg.gi128));
  endtask

  task automatic write_status();
    $fdisplay(log_file, "status dc_i %0d", longint'(cfg_bus.fe_status.dc_i));
    $fdisplay(log_file, "status dc_q %0d", longint'(cfg_bus.fe_status.dc_q));
    $fdisplay(log_file, "status iq_gain %0d", longint'(cfg_bus.fe_status.iq_gain));
    $fdisplay(log_file, "status iq_phase %0d", longint'(cfg_bus.fe_status.iq_phase));
    $fdisplay(log_file, "status agc_gain %0d", longint'(cfg_bus.fe_status.agc_gain));
    $fdisplay(log_file, "status agc_settled %0d", longint'(cfg_bus.fe_status.agc_settled));
    $fdisplay(log_file, "status agc_geared %0d", longint'(cfg_bus.fe_status.agc_geared));
    $fdisplay(log_file, "count outputs %0d", out_count);
    $fdisplay(log_file, "count clip_events %0d", clip_events);
    $fdisplay(log_file, "count rate_events %0d", rate_events);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and stimulus
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n          = 1'b1;
    out_count      = 0;
    clip_events    = 0;
    rate_events    = 0;
    expected_drops = 0;
    last_accept    = -100;
    strobes        = 0;
    logging        = 1'b1;
  endtask

  // Present one strobe in the current cycle, then idle for gap-1 cycles
  task automatic strobe(int value_i, int value_q, int gap);
    in_bus.valid = 1'b1;
    in_bus.i     = in_sample_t'(value_i);
    in_bus.q     = in_sample_t'(value_q);
    $fdisplay(stim_file, "%0d %0d %0d", cycle, value_i, value_q);
    if (cycle - last_accept < 4) begin
      expected_drops++;
    end else begin
      last_accept = cycle;
    end
    strobes++;
    @(negedge clk);
    in_bus.valid = 1'b0;
    repeat (gap - 1) @(negedge clk);
  endtask

  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // Boundary pulse in the current cycle, logged with its clock
  task automatic pulse_boundary();
    loop_bus.boundary = 1'b1;
    $fdisplay(log_file, "boundary %0d %0d %0d %0d %0d %0d", cycle, longint'(cfg_bus.loops_open),
              longint'(cfg_bus.cfg.man_nco), longint'(loop_bus.nco_word),
              longint'(cfg_bus.cfg.man_step), longint'(loop_bus.step_corr));
    @(negedge clk);
    loop_bus.boundary = 1'b0;
  endtask

  function automatic int clamp12(real value);
    int rounded;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return (uniform() + uniform() + uniform() + uniform() - 2.0) * 1.7320508;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random complex noise with DC and imbalance, loops running
  task automatic run_random(int count, real sigma, real dc_i, real dc_q, real gain_err,
                            real phase_deg, int gap_mode);
    real phi;
    phi = phase_deg * PI / 180.0;
    for (int n = 0; n < count; n++) begin
      real re;
      real im;
      int  gap;
      re  = gauss() * sigma;
      im  = gauss() * sigma;
      gap = 4;
      if (gap_mode == 1) gap = 4 + (($urandom % 8) == 0 ? 1 + $urandom % 5 : 0);
      if (gap_mode == 2) gap = 1 + $urandom % 6;
      strobe(clamp12(re + dc_i), clamp12(gain_err * (im * $cos(phi) - re * $sin(phi)) + dc_q), gap);
    end
  endtask

  task automatic test_bitexact(bit six, bit closed, bit nominal, int gap_mode);
    cfg_bus.cfg.bw6            = six;
    cfg_bus.cfg.man_nco        = 24'sd117_053;
    cfg_bus.cfg.man_step       = six ? 32'd715_863_675 : 32'd536_924_560;
    cfg_bus.cfg.dc_shift       = 4'd1;
    cfg_bus.cfg.iq_shift       = 4'd0;
    cfg_bus.cfg.agc_shift      = 4'd2;
    cfg_bus.cfg.dc_i_value     = 16'sd40;
    cfg_bus.cfg.agc_gain_value = 16'd3000;
    cfg_bus.cfg.agc_target     = 16'd3000;
    if (closed) begin
      cfg_bus.loops_open = 1'b0;
      loop_bus.nco_word  = -24'sd80_001;
      loop_bus.step_corr = -32'sd26_843;
    end
    if (nominal) begin
      cfg_bus.cfg.man_nco  = '0;
      cfg_bus.cfg.man_step = 32'h2000_0000;
    end
    write_cfg();
    apply_reset(5);
    run_random(24000, 400.0, 60.0, -35.0, 1.04, 2.5, gap_mode);
    idle(64);
    write_status();
  endtask

  // Every configuration field drawn at random, with strong input to reach the limits
  task automatic test_bitexact_random();
    cfg_bus.cfg.bw6            = 1'($urandom);
    cfg_bus.loops_open         = 1'($urandom);
    cfg_bus.cfg.man_nco        = NCO_W'($urandom);
    cfg_bus.cfg.man_step       = $urandom % 32'h4000_0000;
    loop_bus.nco_word          = NCO_W'($urandom);
    loop_bus.step_corr         = STEP_W'($signed($urandom % 32'h4000_0000) - 32'sh2000_0000);
    cfg_bus.cfg.dc_freeze      = ($urandom % 4) == 0;
    cfg_bus.cfg.dc_override    = ($urandom % 4) == 0;
    cfg_bus.cfg.iq_freeze      = ($urandom % 4) == 0;
    cfg_bus.cfg.iq_override    = ($urandom % 4) == 0;
    cfg_bus.cfg.agc_freeze     = ($urandom % 4) == 0;
    cfg_bus.cfg.agc_override   = ($urandom % 4) == 0;
    cfg_bus.cfg.dc_shift       = 4'($urandom);
    cfg_bus.cfg.iq_shift       = 4'($urandom);
    cfg_bus.cfg.agc_shift      = 4'($urandom);
    cfg_bus.cfg.dc_i_value     = 16'($urandom);
    cfg_bus.cfg.dc_q_value     = 16'($urandom);
    cfg_bus.cfg.iq_gain_value  = 16'($urandom);
    cfg_bus.cfg.iq_phase_value = 16'($urandom);
    cfg_bus.cfg.agc_gain_value = 16'($urandom);
    cfg_bus.cfg.agc_target     = 16'($urandom);
    // centre carrier on a multiple of 64, of 48 or anywhere
    case ($urandom % 3)
      0: cfg_bus.cfg.window_start = CARRIER_W'(64 * (30 + $urandom % 16000) - 1704);
      1: cfg_bus.cfg.window_start = CARRIER_W'(48 * (40 + $urandom % 21000) - 1704);
      default: cfg_bus.cfg.window_start = CARRIER_W'(96 + $urandom % 1_044_977);
    endcase
    write_cfg();
    apply_reset(5);
    run_random(12000, 300.0 + 900.0 * uniform(), 400.0 * (uniform() - 0.5),
               400.0 * (uniform() - 0.5), 0.7 + 0.6 * uniform(), 20.0 * (uniform() - 0.5), 2);
    idle(64);
    write_status();
  endtask

  task automatic test_reset_mid();
    cfg_bus.cfg.man_nco   = 24'sd200_003;
    cfg_bus.cfg.man_step  = 32'd536_924_560;
    cfg_bus.cfg.agc_shift = 4'd2;
    write_cfg();
    apply_reset(5);
    run_random(3000, 400.0, 20.0, 10.0, 1.0, 0.0, 1);
    // Reset in mid-traffic, the first strobe lands in the first cycle after it
    in_bus.valid = 1'b1;
    rst_n        = 1'b0;
    idle(3);
    in_bus.valid = 1'b0;
    $fclose(stim_file);
    $fclose(out_file);
    stim_file      = $fopen("stim.txt", "w");
    out_file       = $fopen("out.txt", "w");
    rst_n          = 1'b1;
    out_count      = 0;
    last_accept    = -100;
    expected_drops = 0;
    run_random(6000, 400.0, 20.0, 10.0, 1.0, 0.0, 1);
    idle(64);
    write_status();
  endtask

  task automatic test_rate();
    write_cfg();
    apply_reset(5);
    run_random(12000, 300.0, 0.0, 0.0, 1.0, 0.0, 2);
    idle(64);
    write_status();
    if (rate_events != expected_drops) begin
      $display("FAIL rate events %0d, expected %0d", rate_events, expected_drops);
      errors++;
    end
    $display("FIGURE fe_rate_drops %0d", rate_events);
  endtask

  // Sum of tones inside the span, for the interpolation error
  task automatic test_farrow(bit six);
    localparam int TONES = 12;
    real freq[TONES];
    real phase[TONES];
    real span_edge;
    span_edge                = six ? 1800.0 / 4096.0 * 3.0 / 8.0 : 1800.0 / 4096.0 / 2.0;
    cfg_bus.cfg.bw6          = six;
    cfg_bus.cfg.man_step     = six ? 32'd715_899_465 : 32'd536_924_560;
    cfg_bus.cfg.dc_override  = 1'b1;
    cfg_bus.cfg.iq_override  = 1'b1;
    cfg_bus.cfg.agc_override = 1'b1;
    for (int t = 0; t < TONES; t++) begin
      freq[t]  = (t == 0) ? span_edge : (t == 1) ? -span_edge : (2.0 * uniform() - 1.0) * span_edge;
      phase[t] = 2.0 * PI * uniform();
      $fdisplay(log_file, "tone %.17g %.17g", freq[t], phase[t]);
    end
    write_cfg();
    apply_reset(5);
    for (int n = 0; n < 24000; n++) begin
      real re;
      real im;
      re = 0.0;
      im = 0.0;
      for (int t = 0; t < TONES; t++) begin
        re += 150.0 * $cos(2.0 * PI * freq[t] * n + phase[t]);
        im += 150.0 * $sin(2.0 * PI * freq[t] * n + phase[t]);
      end
      strobe(clamp12(re), clamp12(im), 4);
    end
    idle(64);
    write_status();
  endtask

  // Slow tone, step 100 ppm off nominal either way
  task automatic test_slip(bit fast);
    cfg_bus.cfg.man_step     = fast ? 32'd536_924_560 : 32'd536_817_472;
    cfg_bus.cfg.dc_override  = 1'b1;
    cfg_bus.cfg.iq_override  = 1'b1;
    cfg_bus.cfg.agc_override = 1'b1;
    write_cfg();
    apply_reset(5);
    for (int n = 0; n < 24000; n++) begin
      strobe(clamp12(1500.0 * $cos(2.0 * PI * 0.0123 * n)), clamp12(
             1500.0 * $sin(2.0 * PI * 0.0123 * n)), 4);
    end
    idle(64);
    write_status();
  endtask

  task automatic test_spur();
    cfg_bus.cfg.man_nco      = 24'sd801_375;
    cfg_bus.cfg.dc_override  = 1'b1;
    cfg_bus.cfg.iq_override  = 1'b1;
    cfg_bus.cfg.agc_override = 1'b1;
    write_cfg();
    apply_reset(5);
    for (int n = 0; n < 2 * 32768 + 400; n++) begin
      strobe(1900, 0, 4);
    end
    idle(64);
    write_status();
  endtask

  // Word and step changes at boundaries at any clock relative to the strobes
  task automatic test_boundary(bit closed);
    cfg_bus.cfg.man_nco = 24'sd300_000;
    cfg_bus.cfg.man_step = 32'd536_924_560;
    cfg_bus.cfg.dc_override = 1'b1;
    cfg_bus.cfg.iq_override = 1'b1;
    cfg_bus.cfg.agc_override = 1'b1;
    if (closed) begin
      cfg_bus.loops_open = 1'b0;
      loop_bus.nco_word  = 24'sd250_000;
      loop_bus.step_corr = 32'sd53_687;
    end
    write_cfg();
    apply_reset(5);
    for (int n = 0; n < 16000; n++) begin
      int gap;
      gap = 4;
      if (n % 1500 == 700) begin
        if (closed) begin
          loop_bus.nco_word  = NCO_W'($signed($urandom % 600_001) - 300_000);
          loop_bus.step_corr = STEP_W'($signed($urandom % 200_001) - 100_000);
        end else begin
          cfg_bus.cfg.man_nco  = NCO_W'($signed($urandom % 600_001) - 300_000);
          cfg_bus.cfg.man_step = 32'd536_870_912 + ($urandom % 200_001) - 100_000;
        end
      end
      // The pulse lands at a varying offset from the strobe
      if (n % 1500 == 701) begin
        int offset;
        offset = $urandom % 4;
        in_bus.valid = 1'b1;
        in_bus.i = in_sample_t'(1800);
        in_bus.q = '0;
        $fdisplay(stim_file, "%0d %0d %0d", cycle, 1800, 0);
        last_accept = cycle;
        if (offset == 0) begin
          pulse_boundary();
          in_bus.valid = 1'b0;
          idle(3);
        end else begin
          @(negedge clk);
          in_bus.valid = 1'b0;
          idle(offset - 1);
          pulse_boundary();
          idle(3 - offset);
        end
      end else begin
        strobe(1800, 0, gap);
      end
    end
    idle(64);
    write_status();
  endtask

  // Each draw is sent at four quarter-turn rotations, so that the sample
  // mean, the I and Q powers and their correlation are exact before imbalance
  task automatic run_circular(int groups, real sigma, real dc_i, real dc_q, real gain_err,
                              real phase_deg);
    real phi;
    phi = phase_deg * PI / 180.0;
    for (int n = 0; n < groups; n++) begin
      real re;
      real im;
      real turn_re;
      real turn_im;
      re = gauss() * sigma;
      im = gauss() * sigma;
      for (int quarter = 0; quarter < 4; quarter++) begin
        strobe(clamp12(re + dc_i), clamp12(gain_err * (im * $cos(phi) - re * $sin(phi)) + dc_q), 4);
        turn_re = -im;
        turn_im = re;
        re = turn_re;
        im = turn_im;
      end
    end
  endtask

  // Loops converge, then the estimates are logged while they track
  // Framed boundaries every FRAMER_OUTPUTS outputs, at which the DC correction
  // takes the loop's estimate
  localparam int unsigned FRAMER_OUTPUTS = 512;

  bit framer_running;
  bit framed_gi128;  // guard of the framed boundaries
  int framer_delay;  // outputs before the first period of the framer

  task automatic test_dc_iq();
    cfg_bus.cfg.dc_shift     = 4'd0;
    cfg_bus.cfg.iq_shift     = 4'd0;
    cfg_bus.cfg.agc_override = 1'b1;
    write_cfg();
    $fdisplay(log_file, "truth dc_i 100");
    $fdisplay(log_file, "truth dc_q -60");
    $fdisplay(log_file, "truth gain 1.05");
    $fdisplay(log_file, "truth phase_deg 3.0");
    apply_reset(5);
    framed_gi128   = 1'b0;
    framer_running = 1'b1;
    fork
      begin
        run_circular(15000, 550.0, 100.0, -60.0, 1.05, 3.0);
        for (int n = 0; n < 1000; n++) begin
          run_circular(10, 550.0, 100.0, -60.0, 1.05, 3.0);
          $fdisplay(log_file, "track %0d %0d %0d %0d", longint'(cfg_bus.fe_status.dc_i),
                    longint'(cfg_bus.fe_status.dc_q), longint'(cfg_bus.fe_status.iq_gain),
                    longint'(cfg_bus.fe_status.iq_phase));
        end
        framer_running = 1'b0;
      end
      framer();
    join
    idle(64);
    write_status();
  endtask

  task automatic test_agc();
    cfg_bus.cfg.agc_shift      = 4'd1;
    cfg_bus.cfg.agc_gain_value = 16'd1024;
    cfg_bus.cfg.agc_target     = 16'd2500;
    cfg_bus.cfg.dc_override    = 1'b1;
    cfg_bus.cfg.iq_override    = 1'b1;
    write_cfg();
    apply_reset(5);
    run_random(30000, 150.0, 0.0, 0.0, 1.0, 0.0, 0);
    idle(64);
    write_status();
    if (!cfg_bus.fe_status.agc_settled) begin
      $display("FAIL AGC not settled");
      errors++;
    end
    $display("FIGURE fe_agc_settle_outputs %0d", settle_outputs);
  endtask

  // Register reset values with no corrections posted, and a noise input at
  // +level (complex RMS, input LSBs). Automatic mode unless +manual is given.
  task automatic test_agc_gear();
    int level;
    bit manual;
    if (!$value$plusargs("level=%d", level)) begin
      level = 512;
    end
    manual = $test$plusargs("manual");
    cfg_bus.cfg.dc_shift       = 4'd12;
    cfg_bus.cfg.iq_shift       = 4'd12;
    cfg_bus.cfg.agc_shift      = 4'd12;
    cfg_bus.cfg.agc_gain_value = 16'd4096;
    cfg_bus.cfg.agc_target     = 16'd4096;
    cfg_bus.cfg.manual         = manual;
    write_cfg();
    $fdisplay(log_file, "cfg manual %0d", manual);
    apply_reset(5);
    run_random(12000, real'(level) / $sqrt(2.0), 0.0, 0.0, 1.0, 0.0, 0);
    idle(64);
    write_status();
    if (!cfg_bus.fe_status.agc_settled) begin
      $display("FAIL AGC not settled at level %0d", level);
      errors++;
    end
    $display("FIGURE fe_agc_settle_outputs %0d", settle_outputs);
  endtask

  task automatic test_clip();
    cfg_bus.cfg.agc_override   = 1'b1;
    cfg_bus.cfg.agc_gain_value = 16'd20000;
    cfg_bus.cfg.dc_override    = 1'b1;
    cfg_bus.cfg.iq_override    = 1'b1;
    write_cfg();
    apply_reset(5);
    run_random(8000, 300.0, 0.0, 0.0, 1.0, 0.0, 0);
    idle(64);
    write_status();
  endtask

  task automatic test_override();
    cfg_bus.cfg.dc_override    = 1'b1;
    cfg_bus.cfg.iq_override    = 1'b1;
    cfg_bus.cfg.agc_override   = 1'b1;
    cfg_bus.cfg.dc_i_value     = 16'sd480;
    cfg_bus.cfg.dc_q_value     = -16'sd333;
    cfg_bus.cfg.iq_gain_value  = -16'sd1200;
    cfg_bus.cfg.iq_phase_value = 16'sd900;
    cfg_bus.cfg.agc_gain_value = 16'd6000;
    cfg_bus.cfg.man_nco        = 24'sd150_001;
    write_cfg();
    apply_reset(5);
    run_random(8000, 400.0, 60.0, -40.0, 1.03, 2.0, 0);
    idle(64);
    write_status();
    if (cfg_bus.fe_status.dc_i !== 16'sd480 || cfg_bus.fe_status.dc_q !== -16'sd333
        || cfg_bus.fe_status.iq_gain !== -16'sd1200 || cfg_bus.fe_status.iq_phase !== 16'sd900
        || cfg_bus.fe_status.agc_gain !== 16'd6000) begin
      $display("FAIL override values not reported in the status");
      errors++;
    end
  endtask

  // DC on the input and a pilot at tuner 0 Hz that returns, where the DC loop
  // must keep its preset while the fast loop would move it at once. With
  // +expect_run the carrier at 0 Hz does not return and the loop must run.
  task automatic test_dc_hold();
    int unsigned centre;
    int          word;
    int          six;
    int          guard;
    logic        expect_run;
    if (!$value$plusargs("centre=%d", centre)) begin
      centre = 6912;
    end
    if (!$value$plusargs("word=%d", word)) begin
      word = 0;
    end
    if (!$value$plusargs("bw6=%d", six)) begin
      six = 0;
    end
    expect_run               = $test$plusargs("expect_run");
    if ($value$plusargs("gi128=%d", guard)) begin
      cfg_bus.cfg.gi128 = 1'(guard);
    end
    cfg_bus.cfg.window_start = CARRIER_W'(centre - 1704);
    cfg_bus.cfg.man_nco      = NCO_W'(word);
    cfg_bus.cfg.bw6          = 1'(six);
    cfg_bus.cfg.dc_shift     = 4'd1;
    cfg_bus.cfg.iq_shift     = 4'd0;
    cfg_bus.cfg.agc_shift    = 4'd2;
    cfg_bus.cfg.dc_i_value   = 16'sd40;
    cfg_bus.cfg.dc_q_value   = -16'sd24;
    write_cfg();
    apply_reset(5);
    framed_gi128   = cfg_bus.cfg.gi128;
    framer_running = 1'b1;
    fork
      begin
        run_random(12000, 400.0, 60.0, -35.0, 1.0, 0.0, 1);
        framer_running = 1'b0;
      end
      framer();
    join
    idle(64);
    write_status();
    if (expect_run && cfg_bus.fe_status.dc_i === 16'sd40) begin
      $display("FAIL centre %0d, word %0d: DC loop held", centre, word);
      errors++;
    end
    if (!expect_run && (cfg_bus.fe_status.dc_i !== 16'sd40
                        || cfg_bus.fe_status.dc_q !== -16'sd24)) begin
      $display("FAIL centre %0d, word %0d: DC estimate %0d %0d left the preset", centre, word,
               cfg_bus.fe_status.dc_i, cfg_bus.fe_status.dc_q);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // DC gears
  // ---------------------------------------------------------------------------
  localparam int signed GEAR_DC_I = 60;
  localparam int signed GEAR_DC_Q = -35;
  localparam int signed GEAR_PRESET_I = 40;
  localparam int signed GEAR_PRESET_Q = -24;
  localparam int unsigned GEAR_SETTLED = 40;  // outputs after a boundary, past its sample J

  task automatic gear_setup(int unsigned centre, bit guard);
    cfg_bus.cfg.window_start = CARRIER_W'(centre - 1704);
    cfg_bus.cfg.gi128        = guard;
    cfg_bus.cfg.dc_shift     = 4'd12;
    cfg_bus.cfg.iq_shift     = 4'd0;
    cfg_bus.cfg.agc_shift    = 4'd2;
    cfg_bus.cfg.dc_i_value   = 16'(GEAR_PRESET_I);
    cfg_bus.cfg.dc_q_value   = 16'(GEAR_PRESET_Q);
    write_cfg();
    apply_reset(5);
    framed_gi128 = guard;
  endtask

  // D in use against a value in front-end LSBs
  task automatic gear_expect(string what, int want_i, int want_q, int tolerance);
    int miss_i;
    int miss_q;
    miss_i = int'(cfg_bus.fe_status.dc_i) - want_i;
    miss_q = int'(cfg_bus.fe_status.dc_q) - want_q;
    $display("FIGURE fe_dc_gear_%s_i %0d", what, miss_i);
    $display("FIGURE fe_dc_gear_%s_q %0d", what, miss_q);
    if (miss_i > tolerance || miss_i < -tolerance || miss_q > tolerance || miss_q < -tolerance)
    begin
      $display("FAIL %s: D %0d %0d against %0d %0d", what, cfg_bus.fe_status.dc_i,
               cfg_bus.fe_status.dc_q, want_i, want_q);
      errors++;
    end
  endtask

  task automatic wait_outputs(int count);
    while (int'(dut.u_timing.out_count) < count) idle(1);
  endtask

  // The first framed boundary comes after 5000 outputs. Before its sample J the loop runs at
  // the last gear, so the correction taken there has hardly left the preset, and the gears
  // bring it to the DC within the next few framer periods.
  task automatic test_dc_gear_late();
    gear_setup(6918, 1'b0);
    framer_delay   = 5000;
    framer_running = 1'b1;
    fork
      begin
        run_random(24000, 200.0, GEAR_DC_I, GEAR_DC_Q, 1.0, 0.0, 1);
        framer_running = 1'b0;
      end
      framer();
      begin
        wait_outputs(framer_delay + FRAMER_OUTPUTS + GEAR_SETTLED);
        gear_expect("first", GEAR_PRESET_I, GEAR_PRESET_Q, 16);
        wait_outputs(framer_delay + 6 * FRAMER_OUTPUTS + GEAR_SETTLED);
        gear_expect("geared", 8 * GEAR_DC_I, 8 * GEAR_DC_Q, 100);
      end
    join
    idle(64);
    write_status();
  endtask

  // Centre carrier 6960 under GI 1/128 gives the carrier at 0 Hz to the estimator without
  // stopping the loop, so the gears must neither speed the loop up nor count. A word of two
  // carriers then moves 0 Hz off the grid, and the gears start from the first gain.
  task automatic test_dc_gear_held();
    gear_setup(6960, 1'b1);
    framer_delay   = 0;
    framer_running = 1'b1;
    fork
      begin
        run_random(16000, 200.0, GEAR_DC_I, GEAR_DC_Q, 1.0, 0.0, 1);
        gear_expect("held", GEAR_PRESET_I, GEAR_PRESET_Q, 24);
        cfg_bus.cfg.man_nco = 24'sd4096;
        run_random(8000, 200.0, GEAR_DC_I, GEAR_DC_Q, 1.0, 0.0, 1);
        gear_expect("free", 8 * GEAR_DC_I, 8 * GEAR_DC_Q, 100);
        framer_running = 1'b0;
      end
      framer();
    join
    idle(64);
    write_status();
  endtask

  // A held window with a returning pilot and DC on the input. A framer pulse
  // names every 4160th output, and the reports of the held pilot are formed
  // from the DC error in use, as the estimator would measure them, two
  // symbols after their boundary. The report of the first symbol comes
  // before any framed boundary, so it must be dropped.
  localparam int unsigned REPORT_SYMBOL = 4160;
  localparam int signed PILOT_I = 24;
  localparam int signed PILOT_Q = 10;
  localparam int signed DC_I = 60;
  localparam int signed DC_Q = -35;

  bit report_running;
  real pilot_turn;  // turn of the pilot from one symbol to the next, turns

  task automatic send_report(int seq, int raw_i, int raw_q, int fill_i, int fill_q);
    dc_bus.report_valid     = 1'b1;
    dc_bus.report_seq       = seq_t'(seq);
    dc_bus.report_raw_i     = est_sample_t'(raw_i);
    dc_bus.report_raw_q     = est_sample_t'(raw_q);
    dc_bus.report_fill_i    = est_sample_t'(fill_i);
    dc_bus.report_fill_q    = est_sample_t'(fill_q);
    dc_bus.report_continual = 1'b1;
    dc_bus.report_distance  = dc_bus.held_distance;
    dc_bus.report_turn      = cfg_bus.cfg.gi128 ? dc_bus.held_turn_32 : dc_bus.held_turn_64;
    $fdisplay(log_file, "dcreport %0d %0d %0d %0d %0d %0d 1 %0d %0d", cycle, seq, raw_i, raw_q,
              fill_i, fill_q, longint'(dc_bus.report_distance), longint'(dc_bus.report_turn));
    @(negedge clk);
    dc_bus.report_valid = 1'b0;
  endtask

  // Pilot gain F = 60 (1 + j/2) into the estimator's units
  task automatic report_error(int seq);
    int error_i;
    int error_q;
    int fill_i;
    int fill_q;
    error_i = 8 * DC_I - int'(cfg_bus.fe_status.dc_i);
    error_q = 8 * DC_Q - int'(cfg_bus.fe_status.dc_q);
    fill_i  = 60 * (8 * pilot_i(seq)) - 30 * (8 * pilot_q(seq));
    fill_q  = 60 * (8 * pilot_q(seq)) + 30 * (8 * pilot_i(seq));
    send_report(seq, fill_i + 60 * error_i - 30 * error_q, fill_q + 60 * error_q + 30 * error_i,
                fill_i, fill_q);
  endtask

  task automatic pulse_framed(int seq);
    int index;
    @(posedge dut.fire);
    @(negedge clk);
    index               = int'(dut.u_timing.out_count) - 1;
    loop_bus.bnd_framed = 1'b1;
    loop_bus.bnd_seq    = seq_t'(seq);
    loop_bus.bnd_index  = elem_index_t'(index);
    loop_bus.bnd_gi128  = framed_gi128;
    $fdisplay(log_file, "dcboundary %0d %0d %0d %0d", cycle, seq, index, framed_gi128);
    pulse_boundary();
    loop_bus.bnd_framed = 1'b0;
  endtask

  task automatic dc_reporter(int symbols);
    report_error(0);
    for (int seq = 1; seq <= symbols && report_running; seq++) begin
      while (report_running && int'(dut.u_timing.out_count) < seq * REPORT_SYMBOL) idle(1);
      if (!report_running) break;
      pulse_framed(seq);
      if (seq >= 2 && (seq - 2) % 4 == 0) begin
        idle(2000);
        report_error(seq - 2);
      end
    end
  endtask

  task automatic framer();
    for (int seq = 1; framer_running; seq++) begin
      while (framer_running && int'(dut.u_timing.out_count) < framer_delay + seq * FRAMER_OUTPUTS)
        idle(1);
      if (!framer_running) break;
      pulse_framed(seq);
    end
  endtask

  // Pilot of a symbol, two input samples per output in the 8 MHz mode
  function automatic int pilot_i(int seq);
    real angle;
    angle = 2.0 * PI * pilot_turn * real'(seq);
    return $rtoi($floor(real'(PILOT_I) * $cos(angle) - real'(PILOT_Q) * $sin(angle) + 0.5));
  endfunction

  function automatic int pilot_q(int seq);
    real angle;
    angle = 2.0 * PI * pilot_turn * real'(seq);
    return $rtoi($floor(real'(PILOT_I) * $sin(angle) + real'(PILOT_Q) * $cos(angle) + 0.5));
  endfunction

  task automatic run_pilot(int count, real sigma);
    int seq;
    for (int n = 0; n < count; n++) begin
      seq = n / (2 * int'(REPORT_SYMBOL));
      strobe(clamp12(gauss() * sigma + DC_I + pilot_i(seq)),
             clamp12(gauss() * sigma + DC_Q + pilot_q(seq)), 4);
    end
  endtask

  task automatic test_dc_report();
    int unsigned centre;
    int          word;
    int          two_d;
    int          guard;
    int          symbols;
    int          miss_i;
    int          miss_q;
    if (!$value$plusargs("centre=%d", centre)) begin
      centre = 6912;
    end
    if (!$value$plusargs("word=%d", word)) begin
      word = 0;
    end
    if (!$value$plusargs("two_d=%d", two_d)) begin
      two_d = 0;
    end
    if ($value$plusargs("gi128=%d", guard)) begin
      cfg_bus.cfg.gi128 = 1'(guard);
    end
    framed_gi128 = cfg_bus.cfg.gi128;
    if ($value$plusargs("bnd_gi128=%d", guard)) begin
      framed_gi128 = 1'(guard);
    end

    // a pilot that turns by the step P_64 of the window in every symbol
    pilot_turn = 0.0;
    if ($test$plusargs("pilot_turn")) begin
      pilot_turn = real'((130 * ((longint'(word) - 2048 * longint'(centre)) % 262144 + 262144))
                         % 262144) / 262144.0;
    end
    symbols                  = 24;
    cfg_bus.cfg.window_start = CARRIER_W'(centre - 1704);
    cfg_bus.cfg.man_nco      = NCO_W'(word);
    cfg_bus.cfg.est_2d       = 1'(two_d);
    cfg_bus.cfg.dc_shift     = 4'd12;
    cfg_bus.cfg.iq_shift     = 4'd12;
    cfg_bus.cfg.agc_shift    = 4'd2;
    write_cfg();
    $fdisplay(log_file, "cfg est_2d %0d", two_d);
    apply_reset(5);
    report_running = 1'b1;
    fork
      begin
        run_pilot(symbols * REPORT_SYMBOL * 2 + 4000, 200.0);
        report_running = 1'b0;
      end
      dc_reporter(symbols);
    join
    idle(64);
    write_status();
    miss_i = int'(cfg_bus.fe_status.dc_i) - 8 * DC_I;
    miss_q = int'(cfg_bus.fe_status.dc_q) - 8 * DC_Q;
    $display("FIGURE fe_dc_report_error_i %0d", miss_i);
    $display("FIGURE fe_dc_report_error_q %0d", miss_q);
    // The stimulus pilot is constant, so it returns as a pilot of the configured guard does.
    // Under another framed guard the loop runs on it and learns part of it. A turning pilot
    // whose step still lies within 1/16 turn of a whole number is checked with +dc_bound.
    if ((word == 0 && framed_gi128 == cfg_bus.cfg.gi128 || $test$plusargs("dc_bound"))
        && (miss_i > 2 || miss_i < -2 || miss_q > 2 || miss_q < -2)) begin
      $display("FAIL DC estimate %0d %0d against %0d %0d", cfg_bus.fe_status.dc_i,
               cfg_bus.fe_status.dc_q, 8 * DC_I, 8 * DC_Q);
      errors++;
    end
  endtask

  // Loops converge, freeze, then the stimulus moves and the estimates must hold
  task automatic test_freeze();
    fe_status_t held;
    cfg_bus.cfg.agc_shift = 4'd1;
    write_cfg();
    apply_reset(5);
    framed_gi128   = 1'b0;
    framer_running = 1'b1;
    fork
      framer();
    join_none
    run_random(20000, 400.0, 80.0, -50.0, 1.04, 2.0, 0);
    cfg_bus.cfg.dc_freeze  = 1'b1;
    cfg_bus.cfg.iq_freeze  = 1'b1;
    cfg_bus.cfg.agc_freeze = 1'b1;
    idle(64);
    held = cfg_bus.fe_status;
    for (int n = 0; n < 40; n++) begin
      run_random(200, 900.0, -150.0, 120.0, 0.9, -4.0, 0);
      if (cfg_bus.fe_status.dc_i !== held.dc_i || cfg_bus.fe_status.dc_q !== held.dc_q
          || cfg_bus.fe_status.iq_gain !== held.iq_gain
          || cfg_bus.fe_status.iq_phase !== held.iq_phase
          || cfg_bus.fe_status.agc_gain !== held.agc_gain) begin
        $display("FAIL frozen estimate moved");
        errors++;
        break;
      end
    end
    cfg_bus.cfg.dc_freeze = 1'b0;
    run_random(4000, 900.0, -150.0, 120.0, 0.9, -4.0, 0);
    framer_running = 1'b0;
    if (cfg_bus.fe_status.dc_i === held.dc_i) begin
      $display("FAIL DC estimate does not move after the freeze is released");
      errors++;
    end
    $display("FIGURE fe_freeze_hold_samples %0d", 40 * 200);
    write_status();
  endtask

  // Automatic mode: corrections posted for outputs ahead, late word-only
  // posts, and a restart, all logged with the output index they name
  bit auto_running;

  task automatic post_correction(int index, int word, int step_corr, bit late, int jump = 0);
    loop_bus.apply_valid = 1'b1;
    loop_bus.apply_index = elem_index_t'(index);
    loop_bus.nco_word    = NCO_W'(word);
    loop_bus.step_corr   = STEP_W'(step_corr);
    loop_bus.step_jump   = STEP_W'(jump);
    $fdisplay(log_file, "post %0d %0d %0d %0d %0d", index, word, step_corr, late, jump);
    @(negedge clk);
    loop_bus.apply_valid = 1'b0;
  endtask

  task automatic auto_poster(bit with_restart);
    int step_in_use;
    int index;
    int word;
    int step_corr;
    int round;
    step_in_use = 0;
    round       = 0;
    while (auto_running) begin
      idle(200 + $urandom % 1200);
      if (!auto_running) break;
      round++;
      if (with_restart && round == 12) begin
        index = int'(dut.u_timing.out_count) - 1;
        loop_bus.restart_req = 1'b1;
        loop_bus.restart_index = elem_index_t'(index);
        $fdisplay(log_file, "restart %0d", index);
        @(negedge clk);
        loop_bus.restart_req = 1'b0;
        step_in_use = 0;
        idle(400);
      end else if ($urandom % 4 == 0) begin
        @(posedge dut.fire);
        @(negedge clk);
        index = int'(dut.u_timing.out_count) - 1;
        post_correction(index, $signed($urandom % 8_000_000) - 4_000_000, step_in_use, 1'b1);
      end else begin
        index     = int'(dut.u_timing.out_count) + 30 + $urandom % 300;
        word      = $signed($urandom % 8_000_000) - 4_000_000;
        step_corr = $signed($urandom % 400_001) - 200_000;
        post_correction(index, word, step_corr, 1'b0,
                        ($urandom % 3 == 0) ? 0 : $signed($urandom % 32'h3000_0000) - 32'sh1000_0000);
        while (auto_running && int'(dut.u_timing.out_count) <= index) idle(1);
        step_in_use = step_corr;
      end
    end
  endtask

  task automatic test_auto(bit six, bit with_restart);
    cfg_bus.cfg.manual         = 1'b0;
    cfg_bus.loops_open         = 1'b0;
    cfg_bus.cfg.bw6            = six;
    cfg_bus.cfg.dc_shift       = 4'd1;
    cfg_bus.cfg.agc_shift      = 4'd2;
    cfg_bus.cfg.agc_gain_value = 16'd3000;
    cfg_bus.cfg.agc_target     = 16'd3000;
    write_cfg();
    $fdisplay(log_file, "cfg manual 0");
    apply_reset(5);
    auto_running = 1'b1;
    fork
      begin
        run_random(40000, 400.0, 60.0, -35.0, 1.04, 2.5, 1);
        auto_running = 1'b0;
      end
      auto_poster(with_restart);
    join
    idle(64);
    write_status();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors  = 0;
    logging = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bitexact_8m";
    stim_file = $fopen("stim.txt", "w");
    out_file  = $fopen("out.txt", "w");
    log_file  = $fopen("log.txt", "w");
    cfg_defaults();
    $fdisplay(log_file, "test %s", test_name);
    case (test_name)
      "bitexact_nominal":   test_bitexact(1'b0, 1'b0, 1'b1, 0);
      "bitexact_8m":        test_bitexact(1'b0, 1'b0, 1'b0, 1);
      "bitexact_6m_closed": test_bitexact(1'b1, 1'b1, 1'b0, 1);
      "bitexact_random":    test_bitexact_random();
      "reset_mid":          test_reset_mid();
      "rate":               test_rate();
      "farrow_8m":          test_farrow(1'b0);
      "farrow_6m":          test_farrow(1'b1);
      "slip_fast":          test_slip(1'b1);
      "slip_slow":          test_slip(1'b0);
      "spur":               test_spur();
      "boundary_open":      test_boundary(1'b0);
      "boundary_closed":    test_boundary(1'b1);
      "dc_iq":              test_dc_iq();
      "dc_hold":            test_dc_hold();
      "dc_report":          test_dc_report();
      "dc_gear_late":       test_dc_gear_late();
      "dc_gear_held":       test_dc_gear_held();
      "agc":                test_agc();
      "agc_gear":           test_agc_gear();
      "clip":               test_clip();
      "override":           test_override();
      "freeze":             test_freeze();
      "auto_8m":            test_auto(1'b0, 1'b0);
      "auto_6m":            test_auto(1'b1, 1'b0);
      "auto_restart":       test_auto(1'b0, 1'b1);
      "auto_restart_6m":    test_auto(1'b1, 1'b1);
      default: begin
        $display("FAIL unknown test %s", test_name);
        errors++;
      end
    endcase
    $fclose(stim_file);
    $fclose(out_file);
    $fclose(log_file);
    $display("outputs %0d, strobes %0d, clip events %0d, rate events %0d", out_count, strobes,
             clip_events, rate_events);
    if (errors == 0) begin
      $display("TEST PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
