// =============================================================================
// tb_cpd_est_hold.sv : symbol timeline unit testbench
// =============================================================================

module tb_cpd_est_hold;
  import cpd_pkg::*;
  import cpd_est_hold_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned IDLE_W = 10;
  localparam int unsigned MAX_SYMBOLS = 64;
  localparam int unsigned WINDOW_START = 17500;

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
  cpd_cell_if cells ();
  cpd_class_if arrive ();
  cpd_class_if emit ();
  cpd_est2d_if out ();

  logic                            est_2d;
  logic                            restart;
  seq_t                            released_seq;
  logic                            released_any;
  carrier_t                        kmin;
  carrier_t                        kmax;
  notch_cfg_t [     NUM_NOTCH-1:0] notch;
  logic                            flush_event;
  logic       [HOLD_FLUSHED_W-1:0] flushed;
  logic                            two_d_last;

  cpd_est_hold #(
      .IDLE_W(IDLE_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .est_2d      (est_2d),
      .manual      (1'b1),
      .window_start(CARRIER_W'(WINDOW_START)),
      .kmin        (kmin),
      .kmax        (kmax),
      .notch       (notch),
      .restart     (restart),
      .released_seq(released_seq),
      .released_any(released_any),
      .cells       (cells),
      .arrive      (arrive),
      .emit        (emit),
      .out         (out),
      .flush_event (flush_event),
      .flushed     (flushed),
      .two_d_last  (two_d_last)
  );

  // ---------------------------------------------------------------------------
  // Settings and symbol list
  // ---------------------------------------------------------------------------
  string       dump_name = "hold_dump.txt";
  string       scenario = "steady";
  int unsigned valid_percent = 100;
  int unsigned class_percent = 100;
  int unsigned ready_percent = 100;
  int          dump;

  int unsigned exp_low = 10;
  int unsigned exp_high = 14;

  sym_desc_t   plan                        [MAX_SYMBOLS];
  logic        pause_before                [MAX_SYMBOLS];
  logic        restart_during              [MAX_SYMBOLS];
  int unsigned plan_count = 0;

  function automatic void add(input int unsigned lidx, input logic preamble, input logic gi128,
                              input logic flush);
    sym_desc_t d;
    d                = '0;
    d.seq            = seq_t'(plan_count + 100);
    d.lidx           = lidx_t'(lidx);
    d.preamble       = preamble;
    d.rc_enable      = 1'($urandom_range(0, 1));
    d.gi128          = gi128;
    d.cpe            = phase_t'($urandom);
    d.woff           = woff_t'($signed($urandom_range(0, 40)) - 20);
    d.exponent       = 5'($urandom_range(exp_low, exp_high));
    d.flush          = flush;
    plan[plan_count] = d;
    plan_count++;
  endfunction

  task automatic build_plan();
    int unsigned l;
    for (int n = 0; n < MAX_SYMBOLS; n++) begin
      pause_before[n]   = 1'b0;
      restart_during[n] = 1'b0;
    end
    case (scenario)
      "steady", "gi128", "pass": begin
        // Two frames, the first 12 data symbols long, so l mod 4 runs on
        for (l = 0; l < 12; l++) add(l, 1'b0, scenario == "gi128", l == 0);
        add(0, 1'b1, scenario == "gi128", 1'b0);
        for (l = 0; l < 8; l++) add(l, 1'b0, scenario == "gi128", 1'b0);
        add(0, 1'b1, scenario == "gi128", 1'b0);
      end
      default: begin
        for (l = 0; l < 6; l++) add(l, 1'b0, 1'b0, l == 0);
        add(6, 1'b0, 1'b0, 1'b1);  // flush with a full history
        add(7, 1'b0, 1'b0, 1'b0);
        add(8, 1'b0, 1'b0, 1'b1);  // flush after two symbols
        for (l = 9; l < 14; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(16, 1'b0, 1'b0, 1'b0);  // l mod 4 jump
        add(17, 1'b0, 1'b0, 1'b0);
        add(18, 1'b0, 1'b0, 1'b0);
        add(19, 1'b0, 1'b0, 1'b0);
        add(20, 1'b0, 1'b0, 1'b0);
        add(0, 1'b1, 1'b0, 1'b0);  // frame of 21 data symbols, jump after the preamble
        add(0, 1'b0, 1'b0, 1'b0);
        add(1, 1'b0, 1'b0, 1'b0);
        add(2, 1'b0, 1'b1, 1'b0);  // guard change
        for (l = 3; l < 9; l++) add(l, 1'b0, 1'b1, 1'b0);
        add(0, 1'b1, 1'b1, 1'b1);  // flush on a preamble
        for (l = 0; l < 3; l++) add(l, 1'b0, 1'b1, 1'b0);
      end
      "break": begin
        // Frames of 6, 7 and 5 data symbols, then breaks one, two and three symbols apart
        for (l = 0; l < 6; l++) add(l, 1'b0, 1'b0, l == 0);
        add(0, 1'b1, 1'b0, 1'b0);
        for (l = 0; l < 7; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(0, 1'b1, 1'b0, 1'b0);
        for (l = 0; l < 5; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(0, 1'b1, 1'b0, 1'b0);
        for (l = 0; l < 5; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(5, 1'b0, 1'b0, 1'b1);
        add(6, 1'b0, 1'b0, 1'b1);
        add(7, 1'b0, 1'b0, 1'b0);
        add(8, 1'b0, 1'b0, 1'b1);
        for (l = 9; l < 12; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(12, 1'b0, 1'b0, 1'b1);
        add(0, 1'b1, 1'b0, 1'b1);  // preamble break while flushed symbols wait
        for (l = 0; l < 6; l++) add(l, 1'b0, 1'b0, 1'b0);
        add(0, 1'b1, 1'b0, 1'b0);
      end
      "restart": begin
        // A restart during the last symbol of the old run, then the next run
        for (l = 0; l < 7; l++) add(l, 1'b0, 1'b0, l == 0);
        restart_during[plan_count-1] = 1'b1;
        for (l = 0; l < 6; l++) add(l, 1'b0, 1'b0, l == 0);
        restart_during[plan_count-1] = 1'b1;
        for (l = 6; l < 9; l++) add(l, 1'b0, 1'b0, l == 6);
      end
      "idle": begin
        // Idle flushes ahead of a restart and in a pause without a lost symbol
        for (l = 0; l < 7; l++) add(l, 1'b0, 1'b0, l == 0);
        pause_before[plan_count] = 1'b1;
        for (l = 3; l < 9; l++) add(l, 1'b0, 1'b0, l == 3);
        pause_before[plan_count] = 1'b1;
        for (l = 9; l < 11; l++) add(l, 1'b0, 1'b0, 1'b0);
        pause_before[plan_count] = 1'b1;
        for (l = 11; l < 16; l++) add(l, 1'b0, 1'b0, 1'b0);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Class streams
  // ---------------------------------------------------------------------------
  tb_cpd_est_hold_class u_arrive (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(class_percent),
      .stream       (arrive.gen)
  );

  tb_cpd_est_hold_class u_emit (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(class_percent),
      .stream       (emit.gen)
  );

  // ---------------------------------------------------------------------------
  // Output sink and dump
  // ---------------------------------------------------------------------------
  int unsigned out_cells = 0;
  int unsigned flush_events = 0;

  always @(posedge clk) begin
    out.ready <= $urandom_range(1, 100) <= ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready) begin
      $fdisplay(dump, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                int'(out.desc.seq), int'(out.span), int'(out.i), int'(out.q), int'(out.cls),
                int'(out.sign), int'(out.two_d), int'(out.pilot_valid), int'(out.pilot_i),
                int'(out.pilot_q), int'(out.first), int'(out.last), int'(out.flushed));
      out_cells++;
    end
    if (rst_n && flush_event) begin
      flush_events++;
    end
    if (rst_n && cells.valid && cells.ready) begin
      if (cells.first) begin
        $fdisplay(dump, "D %0d %0d %0d %0d %0d %0d %0d %0d %0d", int'(cells.desc.seq),
                  int'(cells.desc.lidx), int'(cells.desc.preamble), int'(cells.desc.rc_enable),
                  int'(cells.desc.gi128), int'(cells.desc.cpe), int'(cells.desc.woff),
                  int'(cells.desc.exponent), int'(cells.desc.flush));
      end
      $fdisplay(dump, "I %0d %0d %0d", int'(cells.span), int'(cells.i), int'(cells.q));
      if (cells.last) begin
        $fdisplay(dump, "E %0d", out_cells);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned sent;
    int unsigned quiet;
    int unsigned events_before;
    void'($value$plusargs("dump=%s", dump_name));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("valid=%d", valid_percent));
    void'($value$plusargs("class=%d", class_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("exp_low=%d", exp_low));
    void'($value$plusargs("exp_high=%d", exp_high));
    dump = $fopen(dump_name, "w");

    est_2d = scenario != "pass";
    restart = 1'b0;
    released_seq = '0;
    released_any = 1'b0;
    kmin = CARRIER_W'(WINDOW_START - 40);
    kmax = CARRIER_W'(WINDOW_START + 3300);
    notch = '0;
    notch[2].enable = 1'b1;
    notch[2].start = CARRIER_W'(WINDOW_START + 1203);
    notch[2].stop = CARRIER_W'(WINDOW_START + 1250);
    $fdisplay(dump, "C %0d %0d %0d %0d %0d %0d %0d", int'(est_2d), WINDOW_START, int'(kmin),
              int'(kmax), 1, int'(notch[2].start), int'(notch[2].stop));

    build_plan();
    cells.valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (30) @(posedge clk);

    sent = 0;
    for (int n = 0; n < plan_count; n++) begin
      if (pause_before[n]) begin
        cells.valid <= 1'b0;
        repeat (3 * (1 << IDLE_W)) @(posedge clk);
        $fdisplay(dump, "G");
      end
      for (int s = 0; s < SPAN_CELLS; s++) begin
        while ($urandom_range(
            1, 100
        ) > valid_percent) begin
          cells.valid <= 1'b0;
          @(posedge clk);
        end
        cells.valid <= 1'b1;
        cells.i     <= fft_sample_t'($signed($urandom_range(0, 120000)) - 60000);
        cells.q     <= fft_sample_t'($signed($urandom_range(0, 120000)) - 60000);
        cells.span  <= span_t'(s);
        cells.first <= s == 0;
        cells.last  <= s == SPAN_CELLS - 1;
        cells.desc  <= plan[n];
        if (restart_during[n] && s == 1000) begin
          fork
            begin
              restart      <= 1'b1;
              released_seq <= plan[n].seq;
              released_any <= 1'b1;
              @(posedge clk);
              restart <= 1'b0;
            end
          join_none
        end
        do @(posedge clk); while (!cells.ready);
      end
      sent++;
      if (restart_during[n]) begin
        // The restart flush starts without waiting for the idle limit
        events_before = flush_events;
        cells.valid <= 1'b0;
        repeat (200) @(posedge clk);
        if (flush_events != events_before + 1) begin
          $display("FAIL no flush within 200 clocks of the restart's last symbol");
        end
        $fdisplay(dump, "G");
      end
    end
    cells.valid <= 1'b0;

    // Held symbols leave by the idle flush
    quiet = 0;
    while (quiet < 4 * (1 << IDLE_W)) begin
      @(posedge clk);
      quiet = (out.valid && out.ready) ? 0 : quiet + 1;
    end
    $fdisplay(dump, "S %0d %0d %0d", int'(flushed), int'(two_d_last), flush_events);
    $fclose(dump);
    $display("TEST PASS %0d symbols in, %0d cells out", sent, out_cells);
    $finish;
  end

endmodule
