// =============================================================================
// tb_cpd_acq_int.sv : integer offset search testbench
// =============================================================================

module tb_cpd_acq_int;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned LATENCY = 3;
  localparam int unsigned READS = 105;
  localparam int unsigned DECISION_CLOCKS = 212;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned MAX_ENTRIES = NUM_CP + 2;
  localparam bin_t BIN_BASE = BIN_W'(FFT_N - SPAN_HALF);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic              clear;
  logic              list_start;
  logic              entry_take;
  span_t             entry_span;
  logic              start;
  seq_t              seq;
  logic              probe_req;
  bin_t              probe_bin;
  fft_sample_t       rsp_i;
  fft_sample_t       rsp_q;
  logic              done;
  logic              decided;
  logic signed [6:0] hypothesis;
  logic              int_valid;
  logic signed [7:0] int_cfo;

  cpd_acq_int #(
      .LATENCY(LATENCY)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .list_start(list_start),
      .entry_take(entry_take),
      .entry_span(entry_span),
      .start     (start),
      .seq       (seq),
      .threshold (16'd768),
      .probe_req (probe_req),
      .probe_bin (probe_bin),
      .rsp_i     (rsp_i),
      .rsp_q     (rsp_q),
      .done      (done),
      .decided   (decided),
      .hypothesis(hypothesis),
      .int_valid (int_valid),
      .int_cfo   (int_cfo)
  );

  // ---------------------------------------------------------------------------
  // Probe port model
  // ---------------------------------------------------------------------------
  int          bin_i      [      FFT_N];
  int          bin_q      [      FFT_N];
  bin_t        pipe_bin   [    LATENCY];
  span_t       spans      [MAX_ENTRIES];
  int unsigned span_count;
  int unsigned reads_seen;
  int unsigned errors;
  string       test_name;

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  always_ff @(posedge clk) begin
    pipe_bin[0] <= probe_bin;
    for (int stage = 1; stage < LATENCY; stage++) begin
      pipe_bin[stage] <= pipe_bin[stage-1];
    end
  end

  assign rsp_i = FFT_W'(bin_i[pipe_bin[LATENCY-1]]);
  assign rsp_q = FFT_W'(bin_q[pipe_bin[LATENCY-1]]);

  // Reads must walk 105 bins around each pilot in list order
  always_ff @(posedge clk) begin
    if (rst_n && probe_req) begin
      automatic int unsigned entry = reads_seen / READS;
      automatic int          offset = int'(reads_seen % READS) - (READS - 1) / 2;
      automatic bin_t        expect_bin = BIN_W'(int'(spans[entry]) + int'(BIN_BASE) + offset);
      if (entry >= span_count) begin
        fail($sformatf("read %0d beyond %0d pilots", reads_seen, span_count));
      end else if (probe_bin !== expect_bin) begin
        fail($sformatf("read %0d at bin %0d, expected %0d", reads_seen, probe_bin, expect_bin));
      end
      reads_seen <= reads_seen + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cases from the model
  // ---------------------------------------------------------------------------
  int unsigned symbols;
  int unsigned decided_count;
  int unsigned confirmed_count;
  int unsigned clocks_max;

  task automatic run_symbol(input int file, input int expect_seq, input int count,
                            input int expect_decided, input int expect_hypothesis,
                            input int expect_valid, input int expect_cfo);
    int          value_i;
    int          value_q;
    int          span;
    int unsigned clocks;

    for (int entry = 0; entry < count; entry++) begin
      void'($fscanf(file, "%d\n", span));
      spans[entry] = SPAN_W'(span);
    end
    for (int b = 0; b < FFT_N; b++) begin
      void'($fscanf(file, "%d %d\n", value_i, value_q));
      bin_i[b] = value_i;
      bin_q[b] = value_q;
    end
    span_count = count;
    reads_seen = 0;

    // list pass, entries with random gaps
    @(negedge clk);
    list_start = 1'b1;
    @(negedge clk);
    list_start = 1'b0;
    for (int entry = 0; entry < count; entry++) begin
      repeat ($urandom_range(2)) @(negedge clk);
      entry_take = 1'b1;
      entry_span = spans[entry];
      @(negedge clk);
      entry_take = 1'b0;
    end
    repeat ($urandom_range(5, 1)) @(negedge clk);

    seq   = SEQ_W'(expect_seq);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    clocks = 1;
    while (!done) begin
      @(negedge clk);
      clocks++;
      if (clocks > count * READS + 1000) begin
        fail("no decision");
        return;
      end
    end
    // an empty list decides nothing at once
    if (clocks != ((count == 0) ? 1 : count * READS + DECISION_CLOCKS)) begin
      fail($sformatf("decision after %0d clocks for %0d pilots", clocks, count));
    end
    if (clocks > clocks_max) begin
      clocks_max = clocks;
    end
    if (reads_seen != count * READS) begin
      fail($sformatf("%0d reads for %0d pilots", reads_seen, count));
    end
    if (decided !== 1'(expect_decided) || (decided && hypothesis !== 7'(expect_hypothesis))) begin
      fail($sformatf(
           "seq %0d: decided %0d hypothesis %0d, expected %0d %0d",
           expect_seq,
           decided,
           hypothesis,
           expect_decided,
           expect_hypothesis
           ));
    end
    @(negedge clk);
    if (int_valid !== 1'(expect_valid) || int_cfo !== 8'(expect_cfo)) begin
      fail($sformatf(
           "seq %0d: int_valid %0d int_cfo %0d, expected %0d %0d",
           expect_seq,
           int_valid,
           int_cfo,
           expect_valid,
           expect_cfo
           ));
    end
    symbols++;
    decided_count += decided;
  endtask

  initial begin
    int    file;
    int    code;
    int    fields;
    string kind;
    int    expect_seq;
    int    count;
    int    expect_decided;
    int    expect_hypothesis;
    int    expect_valid;
    int    expect_cfo;
    int    votes_best;
    int    votes_second;
    logic  valid_before;

    errors          = 0;
    symbols         = 0;
    decided_count   = 0;
    confirmed_count = 0;
    clocks_max      = 0;
    clear           = 1'b0;
    list_start      = 1'b0;
    entry_take      = 1'b0;
    entry_span      = '0;
    start           = 1'b0;
    seq             = '0;
    reads_seen      = 0;
    span_count      = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "acq_int";
    end

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    code = $system("python3 \"$CPD_ROOT/dv/acq/int_model.py\" --out int_cases.txt");
    if (code != 0) begin
      fail("model failed");
    end
    file = $fopen("int_cases.txt", "r");
    if (file == 0) begin
      fail("no case file");
    end else begin
      while (!$feof(
          file
      )) begin
        fields = $fscanf(file, "%s", kind);
        if (fields != 1) begin
          break;
        end
        if (kind == "C") begin
          @(negedge clk);
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
          if (int_valid !== 1'b0 || int_cfo !== '0) begin
            fail("result kept through clear");
          end
        end else if (kind == "S") begin
          void'($fscanf(
              file,
              "%d %d %d %d %d %d %d %d\n",
              expect_seq,
              count,
              expect_decided,
              expect_hypothesis,
              expect_valid,
              expect_cfo,
              votes_best,
              votes_second
          ));
          valid_before = int_valid;
          // a confirmed search is not run again
          if (!valid_before) begin
            run_symbol(file, expect_seq, count, expect_decided, expect_hypothesis, expect_valid,
                       expect_cfo);
            confirmed_count += int_valid;
          end else begin
            for (int line = 0; line < count + FFT_N; line++) begin
              void'($fgets(kind, file));
            end
          end
        end else begin
          fail($sformatf("unparsed line %s", kind));
          break;
        end
      end
      $fclose(file);
    end

    if (symbols < 40) begin
      fail($sformatf("only %0d symbols searched", symbols));
    end
    $display("FIGURE acq_int_searched_symbols %0d", symbols);
    $display("FIGURE acq_int_decided_symbols %0d", decided_count);
    $display("FIGURE acq_int_confirmations %0d", confirmed_count);
    $display("FIGURE acq_int_search_clocks_max %0d", clocks_max);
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
