// =============================================================================
// tb_cpd_est_pilot.sv : estimator against the pilot generator's class stream
// =============================================================================

module tb_cpd_est_pilot;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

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
  // Pilot generator and estimator
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_cell_if cells ();
  cpd_class_if arrive ();
  cpd_class_if emit ();
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();
  cpd_cplist_if cplist ();
  cpd_est_if out ();

  cpd_pilot u_pilot (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_bus  (cfg_bus),
      .arrive   (arrive),
      .emit     (emit),
      .s0_arrive(s0_arrive),
      .s0_emit  (s0_emit),
      .cplist   (cplist)
  );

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

  assign cplist.start = 1'b0;
  assign cplist.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // S0 table, random content, two-clock read latency
  // ---------------------------------------------------------------------------
  logic [31:0] s0_mem      [S0_WORDS];
  logic [ 9:0] arrive_addr [       2];
  logic [ 9:0] emit_addr   [       2];
  logic [ 1:0] arrive_pipe;
  logic [ 1:0] emit_pipe;

  assign s0_arrive.gnt = 1'b1;
  assign s0_emit.gnt   = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_pipe <= '0;
      emit_pipe   <= '0;
    end else begin
      arrive_pipe    <= {arrive_pipe[0], s0_arrive.req};
      arrive_addr[0] <= s0_arrive.addr;
      arrive_addr[1] <= arrive_addr[0];
      emit_pipe      <= {emit_pipe[0], s0_emit.req};
      emit_addr[0]   <= s0_emit.addr;
      emit_addr[1]   <= emit_addr[0];
    end
  end

  assign s0_arrive.rsp_valid = arrive_pipe[1];
  assign s0_arrive.rsp_data  = s0_mem[arrive_addr[1]];
  assign s0_emit.rsp_valid   = emit_pipe[1];
  assign s0_emit.rsp_data    = s0_mem[emit_addr[1]];

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  string       test_name = "pilot";
  int unsigned setting = 0;
  int unsigned symbols = 8;
  int unsigned errors = 0;
  cfg_t        cfg;

  task automatic configure();
    int unsigned start;
    start            = 20000 + $urandom_range(4000);
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.manual       = 1'b1;
    cfg.rc_enable    = 1'b1;
    cfg.window_start = CARRIER_W'(start);
    cfg.kmin         = CARRIER_W'(start - 300);
    cfg.kmax         = CARRIER_W'(start + KL1 + 300);
    if (setting == 1) begin
      cfg.kmin = CARRIER_W'(start + 5 + $urandom_range(200));
      cfg.kmax = CARRIER_W'(start + KL1 - 5 - $urandom_range(200));
    end
    if (setting >= 1) begin
      for (int n = 0; n < 4; n++) begin
        int unsigned first;
        first = start + 300 + n * 700 + $urandom_range(300);
        cfg.notch[n] = '{
            enable: 1'b1,
            start: CARRIER_W'(first),
            stop: CARRIER_W'(first + $urandom_range(120))
        };
      end
    end
    cfg_bus.cfg         = cfg;
    cfg_bus.meas_status = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Cell source, random data, random lmod and guard per symbol
  // ---------------------------------------------------------------------------
  sym_desc_t desc;

  task automatic drive_symbol(input int number);
    int s;
    desc           = '0;
    desc.seq       = SEQ_W'(number);
    desc.lidx      = LIDX_W'($urandom_range(447));
    desc.gi128     = $urandom_range(1);
    desc.rc_enable = $urandom_range(1);
    desc.preamble  = ($urandom_range(7) == 0);
    s              = 0;
    while (s < int'(SPAN_CELLS)) begin
      cells.valid <= ($urandom_range(99) < 80);
      cells.i     <= FFT_W'($urandom_range(40000) - 20000);
      cells.q     <= FFT_W'($urandom_range(40000) - 20000);
      cells.span  <= span_t'(s);
      cells.first <= (s == 0);
      cells.last  <= (s == int'(SPAN_CELLS) - 1);
      cells.desc  <= desc;
      @(posedge clk);
      if (cells.valid && cells.ready) begin
        s++;
      end
    end
    cells.valid <= 1'b0;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("setting=%d", setting));
    void'($value$plusargs("symbols=%d", symbols));
    for (int w = 0; w < int'(S0_WORDS); w++) begin
      s0_mem[w] = $urandom;
    end
    configure();
    cells.valid = 1'b0;
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < int'(symbols); n++) begin
      drive_symbol(n);
    end
  end

  // ---------------------------------------------------------------------------
  // Output sink
  // ---------------------------------------------------------------------------
  int unsigned received = 0;
  int unsigned expect_span = 0;

  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < 70);
  end

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready) begin
      if (int'(out.span) != int'(expect_span)) begin
        errors++;
        $display("FAIL output span %0d, expected %0d", out.span, expect_span);
      end
      expect_span <= out.last ? 0 : expect_span + 1;
      received++;
    end
  end

  initial begin
    wait (rst_n === 1'b1);
    wait (received == symbols * SPAN_CELLS);
    repeat (50) @(posedge clk);
    if (out.valid) begin
      errors++;
      $display("FAIL extra output cell");
    end
    if (errors == 0) begin
      $display("TEST PASS %s: %0d symbols against the pilot generator", test_name, symbols);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
