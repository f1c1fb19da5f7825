// =============================================================================
// tb_cpd_acq.sv : probe pass and release testbench
// =============================================================================

module tb_cpd_acq;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int unsigned MAX_SYMBOLS = 64;
  localparam int unsigned MAX_ENTRIES = NUM_CP + 2;
  localparam int unsigned PASS_LIMIT = 200;
  localparam int unsigned DATA_LEVEL = 20000;
  localparam int unsigned INGRESS_LEVEL = 120000;
  localparam logic [15:0] THRESHOLD = 16'd768;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_release_if release_bus ();
  cpd_probe_if probe ();
  cpd_cplist_if cplist ();
  cpd_cp_if cp ();
  cpd_loop_if loop ();

  cpd_acq u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus.acq),
      .release_bus(release_bus.acq),
      .probe      (probe.acq),
      .cplist     (cplist.acq),
      .cp         (cp.acq),
      .loop       (loop.acq)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned errors;
  int unsigned list_gap_percent;
  int unsigned ready_gap_percent;

  // current symbol's bins, list and expected vote
  int          bin_i             [      FFT_N];
  int          bin_q             [      FFT_N];
  int unsigned entry_count;
  logic        list_empty;
  span_t       entry_span        [MAX_ENTRIES];
  logic        entry_sign        [MAX_ENTRIES];
  logic        holding;

  int unsigned cp_beats;
  int unsigned cp_base;
  int unsigned max_pass_clocks;
  int unsigned preamble_events;

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Mock FFT probe port
  // ---------------------------------------------------------------------------
  localparam int unsigned LATENCY = probe.PROBE_LATENCY;

  logic [LATENCY-1:0] probe_pipe_valid;
  bin_t               probe_pipe_bin   [LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_pipe_valid <= '0;
    end else begin
      probe_pipe_valid <= {probe_pipe_valid[LATENCY-2:0], probe.req};
      if (probe.req && !holding) begin
        fail("probe request while no result is held");
      end
    end
    probe_pipe_bin[0] <= probe.bin;
    for (int stage = 1; stage < LATENCY; stage++) begin
      probe_pipe_bin[stage] <= probe_pipe_bin[stage-1];
    end
  end

  assign probe.rsp_valid = probe_pipe_valid[LATENCY-1];
  assign probe.rsp_i     = FFT_W'(bin_i[probe_pipe_bin[LATENCY-1]]);
  assign probe.rsp_q     = FFT_W'(bin_q[probe_pipe_bin[LATENCY-1]]);

  // ---------------------------------------------------------------------------
  // Mock CP list
  // ---------------------------------------------------------------------------
  initial begin
    cplist.valid = 1'b0;
    cplist.span  = '0;
    cplist.sign  = 1'b0;
    cplist.last  = 1'b0;
    cplist.empty = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && cplist.start) begin
        int unsigned count;
        logic        taken;
        count = list_empty ? 1 : entry_count;
        repeat (2) @(negedge clk);
        for (int unsigned entry = 0; entry < count; entry++) begin
          while ($urandom_range(99) < list_gap_percent) @(negedge clk);
          cplist.valid = 1'b1;
          cplist.span  = list_empty ? '0 : entry_span[entry];
          cplist.sign  = list_empty ? 1'b0 : entry_sign[entry];
          cplist.last  = (entry == count - 1);
          cplist.empty = list_empty;
          do begin
            taken = cplist.ready;
            @(negedge clk);
          end while (!taken && rst_n);
          cplist.valid = 1'b0;
          cplist.last  = 1'b0;
          cplist.empty = 1'b0;
          if (!rst_n) break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CP stream check
  // ---------------------------------------------------------------------------
  seq_t current_seq;

  always_ff @(posedge clk) begin
    if (rst_n && cp.valid) begin
      automatic int unsigned beat = cp_beats - cp_base;
      automatic bin_t        bin = BIN_W'(entry_span[beat] + BIN_W'(FFT_N - SPAN_HALF));
      if (beat >= entry_count || list_empty) begin
        fail($sformatf("CP beat %0d beyond the list of %0d", beat, entry_count));
      end else begin
        if (cp.span !== entry_span[beat] || cp.sign !== entry_sign[beat]) begin
          fail($sformatf(
               "CP beat %0d span %0d sign %0d, expected %0d %0d",
               beat,
               cp.span,
               cp.sign,
               entry_span[beat],
               entry_sign[beat]
               ));
        end
        if (int'(cp.i) != bin_i[bin] || int'(cp.q) != bin_q[bin]) begin
          fail($sformatf(
               "CP beat %0d value %0d %0d, expected %0d %0d",
               beat,
               cp.i,
               cp.q,
               bin_i[bin],
               bin_q[bin]
               ));
        end
        if (cp.first !== (beat == 0) || cp.last !== (beat == entry_count - 1)) begin
          fail($sformatf("CP beat %0d first %0d last %0d", beat, cp.first, cp.last));
        end
        if (cp.seq !== current_seq) begin
          fail($sformatf("CP beat %0d seq %0d, expected %0d", beat, cp.seq, current_seq));
        end
      end
      cp_beats <= cp_beats + 1;
    end
  end

  initial begin
    cp_beats        = 0;
    preamble_events = 0;
  end

  always_ff @(posedge clk) begin
    if (rst_n && cfg_bus.acq_events[EV_PREAMBLE]) begin
      preamble_events <= preamble_events + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol stimulus
  // ---------------------------------------------------------------------------

  // Continual pilots of a window that starts at absolute carrier 3408
  task automatic make_list(input int unsigned count);
    entry_count = count;
    list_empty  = (count == 0);
    for (int unsigned entry = 0; entry < count; entry++) begin
      entry_span[entry] = SPAN_W'(CP_INDEX[entry] + SPAN_MARGIN);
      entry_sign[entry] = 1'($urandom_range(1));
    end
  endtask

  function automatic int random_level(input int unsigned level);
    return $signed($urandom_range(2 * level)) - $signed(level);
  endfunction

  // Data cells everywhere, then the pilots boosted by 7/3 or left as data
  task automatic make_bins(input logic preamble, input int ingress_entry);
    int pilot_level;
    pilot_level = (DATA_LEVEL * 7 * 816) / (3 * 1000);
    for (int bin = 0; bin < FFT_N; bin++) begin
      bin_i[bin] = random_level(DATA_LEVEL);
      bin_q[bin] = random_level(DATA_LEVEL);
    end
    if (!preamble) begin
      for (int unsigned entry = 0; entry < entry_count; entry++) begin
        automatic int bin = int'(BIN_W'(entry_span[entry] + BIN_W'(FFT_N - SPAN_HALF)));
        bin_i[bin] = entry_sign[entry] ? -pilot_level : pilot_level;
        bin_q[bin] = 0;
      end
    end
    if (ingress_entry >= 0) begin
      automatic int bin = int'(BIN_W'(entry_span[ingress_entry] + BIN_W'(FFT_N - SPAN_HALF)));
      bin_i[bin] = INGRESS_LEVEL;
      bin_q[bin] = -int'(INGRESS_LEVEL / 2);
    end
  endtask

  // Vote by the datapath rule on the stimulus bins
  function automatic logic expected_preamble();
    int unsigned pass;
    pass = 0;
    if (list_empty) begin
      return 1'b0;
    end
    for (int unsigned entry = 0; entry < entry_count; entry++) begin
      automatic int     bin = int'(BIN_W'(entry_span[entry] + BIN_W'(FFT_N - SPAN_HALF)));
      automatic int     below = int'(BIN_W'(bin - 1));
      automatic int     above = int'(BIN_W'(bin + 1));
      automatic longint centre_power;
      automatic longint neighbour_power;
      centre_power = longint'(bin_i[bin]) * bin_i[bin] + longint'(bin_q[bin]) * bin_q[bin];
      neighbour_power = longint'(bin_i[below]) * bin_i[below]
          + longint'(bin_q[below]) * bin_q[below] + longint'(bin_i[above]) * bin_i[above]
          + longint'(bin_q[above]) * bin_q[above];
      if (centre_power * 512 > longint'(THRESHOLD) * neighbour_power) begin
        pass++;
      end
    end
    return (2 * pass < entry_count);
  endfunction

  // ---------------------------------------------------------------------------
  // One symbol through done, probe pass and release
  // ---------------------------------------------------------------------------
  lidx_t expected_lidx_next;
  logic  expected_lidx_known;
  logic  expected_seq_known;
  seq_t  expected_seq_last;

  task automatic run_symbol(input seq_t seq, input logic truth_preamble, input int ingress_entry,
                            input logic cpe_valid, input int unsigned list_size);
    timing_desc_t             timing;
    logic         [EXP_W-1:0] exponent;
    sym_desc_t                expected;
    int unsigned              clocks;
    logic                     vote;

    make_list(list_size);
    make_bins(truth_preamble, ingress_entry);
    vote = expected_preamble();
    if (!list_empty && vote !== truth_preamble) begin
      fail($sformatf(
           "seq %0d: the rule votes %0d on a symbol that is %0d", seq, vote, truth_preamble));
    end

    timing.seq            = seq;
    timing.woff           = WOFF_W'($urandom_range(4095));
    timing.gi128          = 1'($urandom_range(1));
    exponent              = EXP_W'($urandom_range(31));
    current_seq           = seq;
    cp_base               = cp_beats;
    cfg_bus.cfg.rc_enable = 1'($urandom_range(1));
    loop.cpe_valid        = cpe_valid;
    loop.cpe              = PHASE_W'($urandom);

    // done pulse
    @(negedge clk);
    holding                   = 1'b1;
    release_bus.done          = 1'b1;
    release_bus.done_desc     = timing;
    release_bus.done_exponent = exponent;
    @(negedge clk);
    release_bus.done          = 1'b0;
    release_bus.done_desc     = '0;
    release_bus.done_exponent = '0;

    // expected descriptor
    expected.seq              = seq;
    expected.preamble         = vote;
    expected.rc_enable        = cfg_bus.cfg.rc_enable;
    expected.gi128            = timing.gi128;
    expected.cpe              = cpe_valid ? loop.cpe : '0;
    expected.woff             = timing.woff;
    expected.exponent         = exponent;
    expected.flush            = !expected_seq_known || (seq != expected_seq_last + 1'b1);
    if (vote) begin
      expected.lidx = '0;
    end else if (expected_lidx_known) begin
      expected.lidx = expected_lidx_next;
    end else begin
      expected.lidx = LIDX_W'(cfg_bus.cfg.man_lmod);
    end
    expected_lidx_known = 1'b1;
    expected_lidx_next = vote ? '0 : expected.lidx + 1'b1;
    expected_seq_known = 1'b1;
    expected_seq_last = seq;

    // release
    clocks = 1;
    while (!release_bus.valid) begin
      @(negedge clk);
      clocks++;
      if (clocks > 4 * PASS_LIMIT) begin
        fail($sformatf("seq %0d: no release after %0d clocks", seq, clocks));
        return;
      end
    end
    if (list_gap_percent == 0 && clocks > max_pass_clocks) begin
      max_pass_clocks = clocks;
    end
    if (release_bus.desc !== expected) begin
      fail($sformatf("seq %0d: descriptor %p, expected %p", seq, release_bus.desc, expected));
    end
    if (cp_beats - cp_base != (list_empty ? 0 : entry_count)) begin
      fail($sformatf("seq %0d: %0d CP beats for %0d pilots", seq, cp_beats - cp_base, entry_count));
    end

    // hold off ready at random, then take the descriptor
    while ($urandom_range(99) < ready_gap_percent) @(negedge clk);
    holding           = 1'b0;
    release_bus.ready = 1'b1;
    @(negedge clk);
    release_bus.ready = 1'b0;
    if (release_bus.valid) begin
      fail($sformatf("seq %0d: valid held after the handshake", seq));
    end
    @(negedge clk);
    if (cfg_bus.acq_status.lidx !== expected.lidx
        || cfg_bus.acq_status.lmod !== expected.lidx[1:0]
        || cfg_bus.acq_status.preamble_last !== expected.preamble
        || cfg_bus.acq_status.int_cfo !== '0) begin
      fail($sformatf("seq %0d: status %p", seq, cfg_bus.acq_status));
    end
    repeat ($urandom_range(20)) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n = 1'b0;
    expected_lidx_known = 1'b0;
    expected_seq_known = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned preambles_sent;

  task automatic symbol(input seq_t seq, input logic preamble, input int ingress_entry = -1,
                        input logic cpe_valid = 1'b0, input int unsigned list_size = NUM_CP);
    run_symbol(seq, preamble, ingress_entry, cpe_valid, list_size);
    if (preamble) begin
      preambles_sent++;
    end
  endtask

  initial begin
    errors                         = 0;
    max_pass_clocks                = 0;
    preambles_sent                 = 0;
    holding                        = 1'b0;
    list_gap_percent               = 0;
    ready_gap_percent              = 0;
    entry_count                    = 0;
    list_empty                     = 1'b0;
    release_bus.done               = 1'b0;
    release_bus.done_desc          = '0;
    release_bus.done_exponent      = '0;
    release_bus.ready              = 1'b0;
    loop.cpe_valid                 = 1'b0;
    loop.cpe                       = '0;
    loop.nco_word                  = '0;
    loop.step_corr                 = '0;
    loop.slip_valid                = 1'b0;
    loop.slip_late                 = 1'b0;
    cfg_bus.cfg                    = '0;
    cfg_bus.cfg.enable             = 1'b1;
    cfg_bus.cfg.manual             = 1'b1;
    cfg_bus.cfg.man_lmod           = 2'd2;
    cfg_bus.cfg.preamble_threshold = THRESHOLD;
    cfg_bus.seq_state              = SEQ_LOCKED;
    cfg_bus.loops_open             = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "acq_release";
    end
    apply_reset();

    case (test_name)
      // lidx across preambles, flush after a gap, CPE and descriptor fields
      "acq_release": begin
        symbol(16'd0, 1'b0);
        symbol(16'd1, 1'b0, -1, 1'b1);
        symbol(16'd2, 1'b0);
        symbol(16'd3, 1'b1);
        symbol(16'd4, 1'b0, -1, 1'b1);
        symbol(16'd5, 1'b0);
        symbol(16'd7, 1'b0);
        symbol(16'd8, 1'b1);
        symbol(16'd9, 1'b1);
        symbol(16'd10, 1'b0);
        symbol(16'hffff, 1'b0);
        symbol(16'd0, 1'b0);
        for (int n = 1; n < 8; n++) begin
          symbol(SEQ_W'(n), 1'b0);
        end
      end
      // one strong pilot on a preamble, and on a data symbol
      "acq_ingress": begin
        symbol(16'd0, 1'b0, 0);
        symbol(16'd1, 1'b1, 0);
        symbol(16'd2, 1'b1, 0);
        symbol(16'd3, 1'b0, 0);
        symbol(16'd4, 1'b1, 0);
        symbol(16'd5, 1'b0, 0);
      end
      // CP list gaps, ready held off, short and empty lists, reset in mid-pass
      "acq_flow": begin
        list_gap_percent  = 40;
        ready_gap_percent = 90;
        for (int n = 0; n < 12; n++) begin
          symbol(SEQ_W'(n), 1'($urandom_range(1)), -1, 1'($urandom_range(1)), $urandom_range(
                 1, NUM_CP));
        end
        symbol(16'd12, 1'b0, -1, 1'b0, 0);
        symbol(16'd13, 1'b0, -1, 1'b0, 1);
        symbol(16'd14, 1'b1, -1, 1'b0, 2);
        // reset while a pass runs, then a symbol in the first clock after it
        make_list(NUM_CP);
        cp_base     = cp_beats;
        current_seq = '0;
        @(negedge clk);
        holding               = 1'b1;
        release_bus.done      = 1'b1;
        release_bus.done_desc = '0;
        @(negedge clk);
        release_bus.done = 1'b0;
        repeat (40) @(negedge clk);
        rst_n = 1'b0;
        holding = 1'b0;
        expected_lidx_known = 1'b0;
        expected_seq_known = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        if (release_bus.valid || probe.req || cplist.ready) begin
          fail("outputs active after reset");
        end
        // let the list model finish the cut pass
        repeat (100) @(negedge clk);
        cfg_bus.cfg.man_lmod = 2'd1;
        list_gap_percent = 0;
        symbol(16'd20, 1'b0);
        symbol(16'd21, 1'b0);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (10) @(negedge clk);
    if (preamble_events != preambles_sent) begin
      fail($sformatf("%0d preamble events for %0d preambles", preamble_events, preambles_sent));
    end
    if (max_pass_clocks > 0) begin
      $display("FIGURE acq_probe_pass_clocks %0d", max_pass_clocks);
      if (max_pass_clocks > PASS_LIMIT) begin
        fail($sformatf("probe pass took %0d clocks", max_pass_clocks));
      end
    end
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
