// =============================================================================
// tb_cpd_fe_terms.sv : hold terms of each framed symbol
// =============================================================================

`timescale 1ns / 1ps

module tb_cpd_fe_terms;

  import cpd_pkg::*;

  localparam realtime CLK_PERIOD = 13.672ns;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned SYMBOL_OUTPUTS = 4160;
  localparam int unsigned WORDS = 10;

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
  int    log_file;
  int    cycle;
  int    errors;
  bit    running;
  int    words[WORDS];
  bit    rotate;
  int    word_count;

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

  // Term pulses
  always @(posedge clk) begin
    if (rst_n && dc_bus.term_valid) begin
      $fdisplay(log_file, "term %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                longint'(dc_bus.term_seq), longint'(dc_bus.term_held),
                longint'(dc_bus.term_carrier), longint'($signed(dc_bus.term_distance)),
                longint'(dc_bus.term_turn_64), longint'(dc_bus.term_turn_32),
                longint'(dc_bus.term_zone));
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration and stimulus
  // ---------------------------------------------------------------------------
  task automatic cfg_defaults();
    cfg_bus.cfg                = '0;
    cfg_bus.seq_state          = SEQ_IDLE;
    cfg_bus.loops_open         = 1'b0;
    cfg_bus.cfg.enable         = 1'b1;
    cfg_bus.cfg.manual         = 1'b0;
    cfg_bus.cfg.man_step       = 32'h2000_0000;
    cfg_bus.cfg.dc_shift       = 4'd12;
    cfg_bus.cfg.agc_shift      = 4'd2;
    cfg_bus.cfg.agc_gain_value = 16'd3000;
    cfg_bus.cfg.agc_target     = 16'd3000;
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
    loop_bus.apply_valid       = 1'b0;
    loop_bus.apply_index       = '0;
    loop_bus.restart_req       = 1'b0;
    loop_bus.restart_index     = '0;
    dc_bus.report_valid        = 1'b0;
    dc_bus.report_seq          = '0;
    dc_bus.report_raw_i        = '0;
    dc_bus.report_raw_q        = '0;
    dc_bus.report_fill_i       = '0;
    dc_bus.report_fill_q       = '0;
    dc_bus.report_continual    = 1'b0;
    dc_bus.report_distance     = '0;
    dc_bus.report_turn         = '0;
    in_bus.valid               = 1'b0;
    in_bus.i                   = '0;
    in_bus.q                   = '0;
  endtask

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int noise(real sigma);
    return $rtoi((uniform() + uniform() + uniform() + uniform() - 2.0) * 1.7320508 * sigma);
  endfunction

  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic run_input();
    while (running) begin
      in_bus.valid = 1'b1;
      in_bus.i     = in_sample_t'(noise(300.0));
      in_bus.q     = in_sample_t'(noise(300.0));
      @(negedge clk);
      in_bus.valid = 1'b0;
      idle(3);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Framer and loop
  // ---------------------------------------------------------------------------
  // Framed boundary at output index, reported 11 clocks after the output is formed as the
  // framer does
  task automatic pulse_framed(int seq, int index);
    while (int'(dut.u_timing.out_count) <= index) idle(1);
    idle(10);
    loop_bus.boundary   = 1'b1;
    loop_bus.bnd_framed = 1'b1;
    loop_bus.bnd_seq    = seq_t'(seq);
    loop_bus.bnd_index  = elem_index_t'(index);
    loop_bus.bnd_gi128  = cfg_bus.cfg.gi128;
    $fdisplay(log_file, "framed %0d %0d %0d", cycle, seq, index);
    @(negedge clk);
    loop_bus.boundary   = 1'b0;
    loop_bus.bnd_framed = 1'b0;
  endtask

  // With +rotate the words are taken in turn, else at random
  function automatic int next_word();
    word_count++;
    return rotate ? words[word_count % WORDS] : words[$urandom % WORDS];
  endfunction

  task automatic post(int index, int word);
    loop_bus.apply_valid = 1'b1;
    loop_bus.apply_index = elem_index_t'(index);
    loop_bus.nco_word    = NCO_W'(word);
    loop_bus.step_corr   = '0;
    loop_bus.step_jump   = '0;
    $fdisplay(log_file, "post %0d %0d %0d", cycle, index, word);
    @(negedge clk);
    loop_bus.apply_valid = 1'b0;
  endtask

  // One run: the first boundary takes a late word-only post for itself, as the fractional
  // offset does, and every boundary posts a word for the next one
  task automatic run_symbols(int symbols, bit restart_last);
    int index;
    for (int seq = 0; seq < symbols; seq++) begin
      index = (seq + 1) * int'(SYMBOL_OUTPUTS) - 1;
      pulse_framed(seq, index);
      if (seq == 0) begin
        post(index, next_word());
      end
      if (restart_last && seq == symbols - 1) begin
        loop_bus.restart_req   = 1'b1;
        loop_bus.restart_index = elem_index_t'(index);
        $fdisplay(log_file, "restart %0d %0d", cycle, index);
        @(negedge clk);
        loop_bus.restart_req = 1'b0;
        @(posedge loop_bus.restart);
        @(negedge clk);
        while (int'(dut.u_timing.out_count) >= int'(SYMBOL_OUTPUTS)) idle(1);
        $fdisplay(log_file, "restarted %0d", cycle);
        return;
      end
      idle(100 + $urandom % 400);
      post(index + int'(SYMBOL_OUTPUTS), next_word());
    end
  endtask

  task automatic test_terms();
    int unsigned centre;
    int          six;
    int          guard;
    int          shift;
    int          freeze;
    int          override;
    if (!$value$plusargs("centre=%d", centre)) begin
      centre = 6912;
    end
    if (!$value$plusargs("bw6=%d", six)) begin
      six = 0;
    end
    if (!$value$plusargs("gi128=%d", guard)) begin
      guard = 0;
    end
    if (!$value$plusargs("dc_shift=%d", shift)) begin
      shift = 12;
    end
    if (!$value$plusargs("dc_freeze=%d", freeze)) begin
      freeze = 0;
    end
    if (!$value$plusargs("dc_override=%d", override)) begin
      override = 0;
    end
    cfg_bus.cfg.window_start = CARRIER_W'(centre - 1704);
    cfg_bus.cfg.bw6          = 1'(six);
    cfg_bus.cfg.gi128        = 1'(guard);
    cfg_bus.cfg.dc_shift     = 4'(shift);
    cfg_bus.cfg.dc_freeze    = 1'(freeze);
    cfg_bus.cfg.dc_override  = 1'(override);
    $fdisplay(log_file, "cfg window_start %0d", centre - 1704);
    $fdisplay(log_file, "cfg bw6 %0d", six);
    $fdisplay(log_file, "cfg gi128 %0d", guard);
    $fdisplay(log_file, "cfg dc_shift %0d", shift);
    $fdisplay(log_file, "cfg dc_freeze %0d", freeze);
    $fdisplay(log_file, "cfg dc_override %0d", override);

    // Held and free words in both modes, with offsets on either side of 0 Hz. At centre
    // carrier 6918 only 12288 and 13312 reach a carrier on the grid.
    words = '{0, 100, 512, 1024, -1024, -1536, 4096, 12288, 13312, 700000};
    rotate = $test$plusargs("rotate");
    word_count = 0;
    @(negedge clk);
    rst_n = 1'b0;
    idle(5);
    rst_n   = 1'b1;
    running = 1'b1;
    fork
      run_input();
      begin
        run_symbols(12, 1'b1);
        run_symbols(10, 1'b0);
        idle(200);
        running = 1'b0;
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "terms";
    log_file = $fopen("terms_log.txt", "w");
    cfg_defaults();
    case (test_name)
      "terms": test_terms();
      default: begin
        $display("FAIL unknown test %s", test_name);
        errors++;
      end
    endcase
    $fclose(log_file);
    if (errors == 0) begin
      $display("TEST PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
