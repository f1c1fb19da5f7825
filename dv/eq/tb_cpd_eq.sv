// =============================================================================
// tb_cpd_eq.sv : equalizer unit testbench
// =============================================================================

module tb_cpd_eq;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned SYMBOL_CELLS = 120;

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
  cpd_est_if in ();
  cpd_eqc_if out ();

  cpd_eq dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in),
      .out  (out)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string       test_name = "random";
  string       dump_name = "eq_dump.txt";
  int unsigned cells = 20000;
  int unsigned valid_percent = 100;
  int unsigned ready_percent = 100;
  int unsigned preamble_percent = 20;
  int unsigned reset_at = 0;
  int unsigned lost = 0;
  int          dump;
  int unsigned errors = 0;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int signed clamp18(input real value);
    if (value > 131071.0) return 131071;
    if (value < -131072.0) return -131072;
    return $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  sym_desc_t desc;
  sym_desc_t sent_desc[$];
  logic [1:0] sent_edge[$];
  int unsigned sent = 0;
  int unsigned symbol = 0;

  task automatic next_cell();
    int unsigned span;
    real         magnitude;
    real         angle;
    real         x_i;
    real         x_q;
    real         h_i;
    real         h_q;
    span = sent % SYMBOL_CELLS;
    if (span == 0) begin
      desc          = '0;
      desc.seq      = SEQ_W'(symbol);
      desc.preamble = ($urandom_range(99) < preamble_percent);
      desc.exponent = EXP_W'($urandom_range(31));
      desc.cpe      = PHASE_W'($urandom);
      symbol++;
    end
    magnitude = 2.0 ** (17.0 * uniform());
    angle     = 6.283185307 * uniform();
    h_i       = magnitude * $cos(angle);
    h_q       = magnitude * $sin(angle);
    if ($urandom_range(99) < 2) begin
      h_i = 0.0;
      h_q = 0.0;
    end
    x_i = 2.6 * uniform() - 1.3;
    x_q = 2.6 * uniform() - 1.3;
    in.h_i <= EST_W'(clamp18(h_i));
    in.h_q <= EST_W'(clamp18(h_q));
    if ($urandom_range(99) < 5) begin
      in.i <= FFT_W'($urandom);
      in.q <= FFT_W'($urandom);
    end else begin
      in.i <= FFT_W'(clamp18(h_i * x_i - h_q * x_q));
      in.q <= FFT_W'(clamp18(h_i * x_q + h_q * x_i));
    end
    in.nvar     <= ($urandom_range(99) < 5) ? '0 : NVAR_W'($urandom >> $urandom_range(31, 16));
    in.nvar_exp <= 5'($urandom_range(24));
    in.cls      <= cell_class_e'($urandom_range(6));
    in.span     <= span_t'(span);
    in.first    <= (span == 0);
    in.last     <= (span == SYMBOL_CELLS - 1);
    in.desc     <= desc;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("dump=%s", dump_name));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("valid=%d", valid_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("preamble=%d", preamble_percent));
    void'($value$plusargs("reset_at=%d", reset_at));
    dump = $fopen(dump_name, "w");
    in.valid = 1'b0;
    rst_n    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    next_cell();
    while (sent < cells) begin
      in.valid <= ($urandom_range(99) < valid_percent);
      @(posedge clk);
      if (rst_n && in.valid && in.ready) begin
        $fdisplay(dump, "IN %0d %0d %0d %0d %0d %0d %0d %0d %0d", in.i, in.q, in.h_i, in.h_q,
                  in.nvar, in.nvar_exp, in.desc.preamble, in.desc.exponent, in.span);
        sent_desc.push_back(in.desc);
        sent_edge.push_back({in.first, in.last});
        sent++;
        if (sent < cells) begin
          next_cell();
        end
      end
    end
    in.valid <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Output sink
  // ---------------------------------------------------------------------------
  int unsigned received = 0;

  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < ready_percent);
  end

  // Datapath reset in mid-traffic: cells in flight are lost, the source carries on
  initial begin
    wait (rst_n === 1'b1);
    if (reset_at != 0) begin
      wait (cycle == reset_at);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      lost = sent_desc.size();
      sent_desc.delete();
      sent_edge.delete();
      $fdisplay(dump, "RESET");
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready) begin
      sym_desc_t expect_desc;
      logic [1:0] expect_edge;
      $fdisplay(dump, "OUT %0d %0d %0d %0d %0d", int'(out.i), int'(out.q), int'(out.weight),
                int'(out.span), int'(out.erased));
      expect_desc = sent_desc.pop_front();
      expect_edge = sent_edge.pop_front();
      if (out.desc != expect_desc || {out.first, out.last} != expect_edge) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL cell %0d: descriptor or first/last not forwarded", received);
        end
      end
      received++;
    end
  end

  // ---------------------------------------------------------------------------
  // Throughput and end of test
  // ---------------------------------------------------------------------------
  int unsigned busy_cycles = 0;
  int unsigned stall_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && in.valid) begin
      busy_cycles++;
      if (!in.ready) begin
        stall_cycles++;
      end
    end
  end

  initial begin
    wait (received + lost == cells && cells != 0);
    repeat (20) @(posedge clk);
    $fclose(dump);
    if (out.valid) begin
      errors++;
      $display("FAIL extra output cell");
    end
    if (ready_percent == 100 && reset_at == 0 && stall_cycles != 0) begin
      errors++;
      $display("FAIL input stalled %0d times with the output always ready", stall_cycles);
    end
    $display("FIGURE eq_input_stall_cycles %0d", stall_cycles);
    if (errors == 0) begin
      $display("TEST PASS %s: %0d cells", test_name, received);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
