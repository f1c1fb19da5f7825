// =============================================================================
// tb_cpd_lock.sv : lock detector testbench
// =============================================================================

module tb_cpd_lock;
  import cpd_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned SETTLE_CLOCKS = 6;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cpd_cfg_if cfg_bus ();
  cpd_lock_if lock ();

  cpd_meas_lock u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_bus(cfg_bus.lock),
      .lock   (lock.lock)
  );

  string       test_name;
  int unsigned errors;
  int unsigned symbols;
  int unsigned lock_changes;
  int unsigned restarts;

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  task automatic pulse_restart();
    @(negedge clk);
    cfg_bus.restart = 1'b1;
    @(negedge clk);
    cfg_bus.restart = 1'b0;
    restarts++;
    if (cfg_bus.lock_status !== '0) begin
      fail($sformatf("status %p kept through the restart", cfg_bus.lock_status));
    end
  endtask

  initial begin
    int           file;
    int           code;
    string        kind;
    int           v    [11];
    lock_status_t last;

    errors                = 0;
    symbols               = 0;
    lock_changes          = 0;
    restarts              = 0;
    last                  = '0;
    cfg_bus.cfg           = '0;
    cfg_bus.cfg.manual    = 1'b0;
    cfg_bus.seq_state     = SEQ_FRAME;
    cfg_bus.restart       = 1'b0;
    lock.ratio_valid      = 1'b0;
    lock.ratio_seq        = '0;
    lock.ratio            = '0;
    lock.sym_valid        = 1'b0;
    lock.sym_seq          = '0;
    lock.sym_preamble     = 1'b0;
    lock.sym_gi128        = 1'b0;
    lock.sym_cpe_valid    = 1'b0;
    lock.sym_cpe          = '0;
    lock.sym_comb_decided = 1'b0;
    lock.sym_comb_agree   = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "lock_detect";
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    code  = $system("python3 \"$CPD_ROOT/dv/acq/lock_model.py\" --out lock_cases.txt");
    if (code != 0) begin
      fail("model failed");
    end
    file = $fopen("lock_cases.txt", "r");
    if (file == 0) begin
      fail("no case file");
    end else begin
      while (!$feof(
          file
      )) begin
        if ($fscanf(file, "%s", kind) != 1) begin
          break;
        end
        if (kind == "C") begin
          void'($fscanf(file, "%d %d %d %d %d\n", v[0], v[1], v[2], v[3], v[4]));
          cfg_bus.cfg.window_start    = CARRIER_W'(v[0]);
          cfg_bus.cfg.guard_threshold = 16'(v[1]);
          cfg_bus.cfg.lock_threshold  = 16'(v[2]);
          cfg_bus.cfg.lock_count      = 4'(v[3]);
          cfg_bus.cfg.loss_count      = 4'(v[4]);
          pulse_restart();
        end else if (kind == "X") begin
          pulse_restart();
        end else if (kind == "T") begin
          void'($fscanf(file, "%d %d\n", v[0], v[1]));
          @(negedge clk);
          lock.ratio_valid = 1'b1;
          lock.ratio_seq   = SEQ_W'(v[0]);
          lock.ratio       = 16'(v[1]);
          @(negedge clk);
          lock.ratio_valid = 1'b0;
        end else if (kind == "S") begin
          void'($fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d %d %d\n",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10]
          ));
          repeat ($urandom_range(3)) @(negedge clk);
          lock.sym_valid        = 1'b1;
          lock.sym_seq          = SEQ_W'(v[0]);
          lock.sym_preamble     = 1'(v[1]);
          lock.sym_gi128        = 1'(v[2]);
          lock.sym_cpe_valid    = 1'(v[3]);
          lock.sym_cpe          = PHASE_W'(v[4]);
          lock.sym_comb_decided = 1'(v[5]);
          lock.sym_comb_agree   = 1'(v[6]);
          @(negedge clk);
          lock.sym_valid = 1'b0;
          repeat (SETTLE_CLOCKS) @(negedge clk);
          symbols++;
          if (cfg_bus.lock_status.timing_lock !== 1'(v[7])
              || cfg_bus.lock_status.freq_lock !== 1'(v[8])
              || cfg_bus.lock_status.frame_lock !== 1'(v[9])
              || cfg_bus.lock_status.phase_error !== PHASE_W'(v[10])) begin
            fail($sformatf(
                 "symbol %0d seq %0d: status %p, expected %0d %0d %0d error %0d",
                 symbols,
                 v[0],
                 cfg_bus.lock_status,
                 v[7],
                 v[8],
                 v[9],
                 v[10]
                 ));
          end
          if (cfg_bus.lock_status[PHASE_W+2:PHASE_W] != last[PHASE_W+2:PHASE_W]) begin
            lock_changes++;
          end
          last = cfg_bus.lock_status;
          if (errors > 20) begin
            break;
          end
        end else begin
          fail($sformatf("unparsed line %s", kind));
          break;
        end
      end
      $fclose(file);
    end
    if (symbols < 1000 || lock_changes < 50) begin
      fail($sformatf("%0d symbols with %0d flag changes", symbols, lock_changes));
    end
    $display("FIGURE lock_symbols %0d", symbols);
    $display("FIGURE lock_flag_changes %0d", lock_changes);
    $display("FIGURE lock_restarts %0d", restarts);
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL %s: watchdog after %0d clocks", test_name, WATCHDOG_CLOCKS);
    $finish;
  end

endmodule
