// =============================================================================
// tb_cpd_pilot.sv : pilot reference generator unit testbench
// =============================================================================

module tb_cpd_pilot;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned REQUESTS = 8;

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
  cpd_class_if arrive ();
  cpd_class_if emit ();
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();
  cpd_cplist_if cplist ();

  cpd_pilot dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_bus  (cfg_bus),
      .arrive   (arrive),
      .emit     (emit),
      .s0_arrive(s0_arrive),
      .s0_emit  (s0_emit),
      .cplist   (cplist)
  );

  // ---------------------------------------------------------------------------
  // S0 table and read ports
  // ---------------------------------------------------------------------------
  logic [31:0] s0_mem[S0_WORDS];
  int unsigned gnt_percent = 100;

  logic [9:0] arrive_addr[2];
  logic [1:0] arrive_pipe;
  logic [9:0] emit_addr[2];
  logic [1:0] emit_pipe;

  always @(posedge clk) begin
    s0_arrive.gnt <= ($urandom_range(99) < gnt_percent);
    s0_emit.gnt   <= ($urandom_range(99) < gnt_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_pipe <= '0;
      emit_pipe   <= '0;
    end else begin
      arrive_pipe    <= {arrive_pipe[0], s0_arrive.req && s0_arrive.gnt};
      arrive_addr[0] <= s0_arrive.addr;
      arrive_addr[1] <= arrive_addr[0];
      emit_pipe      <= {emit_pipe[0], s0_emit.req && s0_emit.gnt};
      emit_addr[0]   <= s0_emit.addr;
      emit_addr[1]   <= emit_addr[0];
    end
  end

  assign s0_arrive.rsp_valid = arrive_pipe[1];
  assign s0_arrive.rsp_data  = s0_mem[arrive_addr[1]];
  assign s0_emit.rsp_valid   = emit_pipe[1];
  assign s0_emit.rsp_data    = s0_mem[emit_addr[1]];

  // ---------------------------------------------------------------------------
  // Dump for the model
  // ---------------------------------------------------------------------------
  int dump;
  int errors = 0;
  int unsigned ready_percent[2];
  logic abort = 1'b0;
  logic abort_done;
  int unsigned abort_after = 0;
  int unsigned init_max = 0;

  task automatic write_config();
    $fwrite(dump, "CFG %0d %0d %0d", cfg_bus.cfg.window_start, cfg_bus.cfg.kmin, cfg_bus.cfg.kmax);
    for (int n = 0; n < NUM_NOTCH; n++) begin
      $fwrite(dump, " %0d %0d %0d", cfg_bus.cfg.notch[n].enable, cfg_bus.cfg.notch[n].start,
              cfg_bus.cfg.notch[n].stop);
    end
    $fwrite(dump, "\nS0");
    for (int w = 0; w < S0_WORDS; w++) begin
      $fwrite(dump, " %08x", s0_mem[w]);
    end
    $fwrite(dump, "\n");
  endtask

  // ---------------------------------------------------------------------------
  // Stream drivers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    arrive.ready <= ($urandom_range(99) < ready_percent[0]);
    emit.ready   <= ($urandom_range(99) < ready_percent[1]);
  end

  // One request and its SPAN_CELLS class entries
  task automatic run_arrive(input logic [1:0] lmod, input logic gi128, input logic rc);
    int unsigned count = 0;
    arrive.req_valid     <= 1'b1;
    arrive.req_lmod      <= lmod;
    arrive.req_gi128     <= gi128;
    arrive.req_rc_enable <= rc;
    do @(posedge clk); while (!arrive.req_ready);
    arrive.req_valid <= 1'b0;
    $fwrite(dump, "REQ 0 %0d %0d %0d\n", lmod, gi128, rc);
    forever begin
      @(posedge clk);
      if (abort) break;
      if (arrive.valid && arrive.ready) begin
        $fwrite(dump, "C 0 %0d %0d %0d %0d\n", arrive.span, arrive.cls, arrive.sign, arrive.last);
        count++;
        if (arrive.last) break;
      end
    end
    if (!abort && count != SPAN_CELLS) begin
      $display("FAIL arrive stream gave %0d entries", count);
      errors++;
    end
  endtask

  task automatic run_emit(input logic [1:0] lmod, input logic gi128, input logic rc);
    int unsigned count = 0;
    emit.req_valid     <= 1'b1;
    emit.req_lmod      <= lmod;
    emit.req_gi128     <= gi128;
    emit.req_rc_enable <= rc;
    do @(posedge clk); while (!emit.req_ready);
    emit.req_valid <= 1'b0;
    $fwrite(dump, "REQ 1 %0d %0d %0d\n", lmod, gi128, rc);
    forever begin
      @(posedge clk);
      if (abort) break;
      if (emit.valid && emit.ready) begin
        $fwrite(dump, "C 1 %0d %0d %0d %0d\n", emit.span, emit.cls, emit.sign, emit.last);
        count++;
        if (emit.last) break;
      end
    end
    if (!abort && count != SPAN_CELLS) begin
      $display("FAIL emit stream gave %0d entries", count);
      errors++;
    end
  endtask

  task automatic run_cplist();
    int unsigned count = 0;
    cplist.start <= 1'b1;
    @(posedge clk);
    cplist.start <= 1'b0;
    $fwrite(dump, "LIST\n");
    forever begin
      @(posedge clk);
      if (cplist.valid && cplist.ready) begin
        $fwrite(dump, "L %0d %0d %0d %0d\n", cplist.span, cplist.sign, cplist.last, cplist.empty);
        count++;
        if (cplist.last) break;
      end
    end
    if (count > NUM_CP + 2) begin
      $display("FAIL continual-pilot list gave %0d entries", count);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    cplist.ready <= ($urandom_range(99) < 60);
  end

  // ---------------------------------------------------------------------------
  // One configuration
  // ---------------------------------------------------------------------------
  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic fill_s0(input int unsigned density_shift);
    for (int w = 0; w < S0_WORDS; w++) begin
      s0_mem[w] = $urandom();
      for (int d = 0; d < density_shift; d++) begin
        s0_mem[w] &= $urandom();
      end
    end
  endtask

  task automatic run_config(input int unsigned arrive_ready, input int unsigned emit_ready,
                            input logic early_list);
    int unsigned start_cycle;
    int unsigned ready_cycle;
    ready_percent[0] = arrive_ready;
    ready_percent[1] = emit_ready;
    write_config();
    reset_dut();
    start_cycle = cycle;

    // Requests and a list pass are issued while the table is being built
    abort_done  = (abort_after == 0);
    fork
      begin
        if (abort_after != 0) begin
          wait (cfg_bus.pilot_status.ready);
          repeat (abort_after) @(posedge clk);
          abort = 1'b1;
          @(posedge clk);
          $fwrite(dump, "ABORT\n");
          reset_dut();
          abort      = 1'b0;
          abort_done = 1'b1;
        end
      end
      begin
        while (!cfg_bus.pilot_status.ready) begin
          if (arrive.req_ready || emit.req_ready) begin
            $display("FAIL request accepted before the table was ready");
            errors++;
          end
          @(posedge clk);
        end
        ready_cycle = cycle;
        if (ready_cycle - start_cycle > init_max) init_max = ready_cycle - start_cycle;
        $fwrite(dump, "RK %0d %b\n", $bits(dut.u_ref.rk), dut.u_ref.rk);
      end
      begin
        for (int r = 0; r < REQUESTS; r++) begin
          run_arrive(2'(r), 1'(r >> 2), 1'(r));
        end
      end
      begin
        for (int r = 0; r < REQUESTS; r++) begin
          run_emit(2'(r + 1), 1'((r >> 2) ^ 1), 1'((r >> 1) ^ 1));
        end
      end
      begin
        if (!early_list) begin
          wait (abort_done);
          @(posedge clk);
          wait (cfg_bus.pilot_status.ready);
        end
        run_cplist();
        run_cplist();
      end
    join
  endtask

  task automatic clear_config(input int unsigned window_start);
    cfg_bus.cfg              = '0;
    cfg_bus.cfg.enable       = 1'b1;
    cfg_bus.cfg.manual       = 1'b1;
    cfg_bus.cfg.window_start = CARRIER_W'(window_start);
    cfg_bus.cfg.kmin         = '0;
    cfg_bus.cfg.kmax         = '1;
  endtask

  task automatic set_notch(input int n, input int unsigned start, input int unsigned stop);
    cfg_bus.cfg.notch[n].enable = 1'b1;
    cfg_bus.cfg.notch[n].start  = CARRIER_W'(start);
    cfg_bus.cfg.notch[n].stop   = CARRIER_W'(stop);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  string dump_name;
  int unsigned random_windows;
  int unsigned wrap_origin[3] = '{S0_BITS * 3 - 96 - 1000, S0_BITS * 5, S0_BITS * 7 + 56};

  // Random window with Kmin, Kmax and notches near or inside it
  task automatic random_config();
    int unsigned start = $urandom_range(1_000_000, SPAN_MARGIN);
    clear_config(start);
    if ($urandom_range(1)) cfg_bus.cfg.kmin = CARRIER_W'(start - 200 + $urandom_range(1500));
    if ($urandom_range(1)) cfg_bus.cfg.kmax = CARRIER_W'(start + 2000 + $urandom_range(1700));
    for (int n = 0; n < NUM_NOTCH; n++) begin
      int unsigned first = start - 150 + $urandom_range(3700);
      if ($urandom_range(2) == 0) set_notch(n, first, first + $urandom_range(60));
    end
    gnt_percent = $urandom_range(100, 30);
    fill_s0($urandom_range(3));
  endtask

  int unsigned configs = 0;

  initial begin
    rst_n                = 1'b0;
    arrive.req_valid     = 1'b0;
    arrive.req_lmod      = '0;
    arrive.req_gi128     = 1'b0;
    arrive.req_rc_enable = 1'b0;
    emit.req_valid       = 1'b0;
    emit.req_lmod        = '0;
    emit.req_gi128       = 1'b0;
    emit.req_rc_enable   = 1'b0;
    cplist.start         = 1'b0;
    if (!$value$plusargs("dump=%s", dump_name)) dump_name = "pilot_dump.txt";
    dump = $fopen(dump_name, "w");
    repeat (3) @(posedge clk);

    if ($test$plusargs("s0_wrap")) begin
      // Windows across an 8*KL1 boundary with the top of S0 set, no notches
      foreach (wrap_origin[w]) begin
        clear_config(wrap_origin[w]);
        gnt_percent = 50 + 25 * w;
        fill_s0(w);
        for (int t = S0_WORDS - 3; t < S0_WORDS; t++) begin
          s0_mem[t] = '1;
        end
        run_config(100 - 20 * w, 60 + 20 * w, 1'(w));
        configs++;
      end
    end else if ($value$plusargs("random=%d", random_windows)) begin
      for (int c = 0; c < random_windows; c++) begin
        random_config();
        run_config($urandom_range(100, 20), $urandom_range(100, 20), 1'($urandom_range(1)));
        configs++;
      end
    end else begin
      // Window inside one KL1 block, signal wider than the span
      clear_config(3 * KL1 + 500);
      fill_s0(2);
      run_config(100, 100, 1'b1);
      configs++;

      // Kmin, Kmax and notch borders inside the span margins
      clear_config(4 * KL1 + 2001);
      cfg_bus.cfg.kmin = CARRIER_W'(4 * KL1 + 2001 - 40);
      cfg_bus.cfg.kmax = CARRIER_W'(4 * KL1 + 2001 + KL1 + 60);
      set_notch(1, 4 * KL1 + 2001 - 90, 4 * KL1 + 2001 - 70);
      set_notch(3, 4 * KL1 + 2001 + KL1 - 8, 4 * KL1 + 2001 + KL1 + 20);
      gnt_percent = 70;
      fill_s0(1);
      run_config(80, 60, 1'b0);
      configs++;

      // Window across a KL1 boundary, Kmin and Kmax inside the window
      clear_config(5 * KL1 - 1000);
      cfg_bus.cfg.kmin = CARRIER_W'(5 * KL1 - 1000 + 37);
      cfg_bus.cfg.kmax = CARRIER_W'(5 * KL1 - 1000 + 3300);
      gnt_percent = 60;
      fill_s0(1);
      run_config(70, 30, 1'b0);
      configs++;

      // Window across an 8*KL1 boundary with notches
      clear_config(2 * S0_BITS - 1700);
      set_notch(0, 2 * S0_BITS - 1700 + 400, 2 * S0_BITS - 1700 + 415);
      set_notch(2, 2 * S0_BITS - 1700 + 1003, 2 * S0_BITS - 1700 + 1003);
      set_notch(5, 2 * S0_BITS + 7, 2 * S0_BITS + 100);
      cfg_bus.cfg.notch[6].start = CARRIER_W'(2 * S0_BITS + 500);
      cfg_bus.cfg.notch[6].stop = CARRIER_W'(2 * S0_BITS + 600);
      gnt_percent = 35;
      fill_s0(3);
      run_config(50, 90, 1'b1);
      configs++;

      // Span across two KL1 boundaries
      clear_config(7 * KL1 + 95);
      cfg_bus.cfg.kmin = CARRIER_W'(7 * KL1 + 95);
      cfg_bus.cfg.kmax = CARRIER_W'(7 * KL1 + 95 + KL1 - 1);
      gnt_percent = 100;
      fill_s0(0);
      run_config(100, 60, 1'b0);
      configs++;

      // Span origin at carrier 0, overlapping notches and edges beside Kmin
      clear_config(SPAN_MARGIN);
      cfg_bus.cfg.kmin = CARRIER_W'(200);
      cfg_bus.cfg.kmax = CARRIER_W'(3000);
      set_notch(1, 202, 230);
      set_notch(3, 228, 260);
      set_notch(4, 2995, 3100);
      set_notch(7, 1500, 1502);
      gnt_percent = 80;
      fill_s0(2);
      run_config(40, 40, 1'b0);
      configs++;

      // Near the top of the carrier range, notch at the window border
      clear_config(1_040_003);
      cfg_bus.cfg.kmin = CARRIER_W'(1_040_003 + 1);
      set_notch(0, 1_040_003 + KL1 - 5, 1_040_003 + KL1 + 50);
      fill_s0(1);
      run_config(90, 100, 1'b0);
      configs++;

      // Signal that ends before the window: no continual pilot listed
      clear_config(10 * KL1 + 1234);
      cfg_bus.cfg.kmin = CARRIER_W'(10 * KL1);
      cfg_bus.cfg.kmax = CARRIER_W'(10 * KL1 + 1234 + 5);
      fill_s0(2);
      run_config(100, 100, 1'b1);
      configs++;

      // Block start 185 * KL1 carries in the first fold modulo 2047
      clear_config(185 * KL1 + SPAN_MARGIN);
      fill_s0(1);
      run_config(100, 100, 1'b1);
      configs++;

      // Same carry at block 304, span across the next block
      clear_config(304 * KL1 + SPAN_MARGIN + 3000);
      cfg_bus.cfg.kmax = CARRIER_W'(304 * KL1 + SPAN_MARGIN + 3000 + 2000);
      fill_s0(2);
      run_config(90, 70, 1'b0);
      configs++;

      // Kmin and Kmax on the window border, random origin
      begin
        int unsigned start = $urandom_range(600_000, 100);
        clear_config(start);
        cfg_bus.cfg.kmin = CARRIER_W'(start);
        cfg_bus.cfg.kmax = CARRIER_W'(start + KL1 - 1);
        set_notch(2, start + 1000 + $urandom_range(5), start + 1010 + $urandom_range(7));
        fill_s0(2);
        run_config(80, 80, 1'b0);
        configs++;
      end

      // Reset in the middle of both streams, then the same window again
      begin
        int unsigned start = $urandom_range(900_000, 100);
        clear_config(start);
        cfg_bus.cfg.kmax = CARRIER_W'(start + 2000);
        set_notch(4, start + 300, start + 333);
        fill_s0(1);
        abort_after = 2500;
        run_config(70, 50, 1'b0);
        abort_after = 0;
        configs++;
      end
    end

    $fclose(dump);
    $display("FIGURE pilot_init_clocks_max %0d", init_max);
    $display("FIGURE pilot_configs %0d", configs);
    if (errors == 0) begin
      $display("TEST PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
