// =============================================================================
// tb_cpd_seq.sv : sequencer walk testbench with forced unit status
// =============================================================================

module tb_cpd_seq;
  import cpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned WATCHDOG_CLOCKS = 20_000_000;
  localparam int unsigned OffCtrl = 'h004;
  localparam int unsigned OffTimeoutA = 'h08C;
  localparam int unsigned OffTimeoutB = 'h090;
  localparam int unsigned OffStatus = 'h100;
  localparam int unsigned OffCountFirst = 'h180;
  localparam int unsigned OffIrqStatus = 'h1C0;
  localparam int unsigned OffIrqEnable = 'h1C4;
  localparam logic [31:0] SeqEvents = (32'd1 << EV_TIMEOUT) | (32'd1 << EV_LOCK)
                                    | (32'd1 << EV_LOCK_LOST);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  dp_rst_n;
  logic                  elem_valid;
  logic                  boundary;

  always #5 clk = ~clk;

  cpd_cfg_if cfg_bus ();
  cpd_s0_if s0_arrive ();
  cpd_s0_if s0_emit ();
  cpd_rdwin_if rdwin ();

  cpd_regs u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (3'd0),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .inst_id   (4'd5),
      .irq       (irq),
      .dp_rst_n  (dp_rst_n),
      .elem_valid(elem_valid),
      .boundary  (boundary),
      .cfg_bus   (cfg_bus),
      .s0_arrive (s0_arrive),
      .s0_emit   (s0_emit),
      .rdwin     (rdwin)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned errors;
  int unsigned restarts_seen;
  int unsigned events_seen          [IRQ_W];
  int unsigned samples;
  int unsigned first_cycle_accesses;
  bit          states_seen          [    8];

  task automatic fail(input string text);
    $display("FAIL %s: %s", test_name, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Starts in the current cycle, which must follow a negative edge
  task automatic apb(input bit write, input int unsigned addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output int unsigned waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = write ? wdata : '0;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
    end
    rdata = prdata;
    if (pslverr) begin
      fail($sformatf("PSLVERR at 0x%03h", addr));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
  endtask

  task automatic write_reg(input int unsigned addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    int unsigned waits;
    apb(1'b1, addr, wdata, rdata, waits);
  endtask

  task automatic read_reg(input int unsigned addr, output logic [31:0] rdata);
    int unsigned waits;
    apb(1'b0, addr, '0, rdata, waits);
    if (waits != 0) begin
      fail($sformatf("read 0x%03h took %0d wait states", addr, waits));
    end
  endtask

  // A STATUS read from the first cycle after a reset or restart
  task automatic first_cycle_status(input seq_state_e expect_state, input string what);
    logic [31:0] rdata;
    read_reg(OffStatus, rdata);
    first_cycle_accesses++;
    if (rdata[6:4] !== 3'(expect_state) || rdata[8] !== 1'b1) begin
      fail($sformatf("%s: STATUS 0x%08h, expected state %0d and running", what, rdata, expect_state
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Forced unit status
  // ---------------------------------------------------------------------------
  initial begin
    cfg_bus.fe_status    = '0;
    cfg_bus.ts_status    = '0;
    cfg_bus.fft_status   = '0;
    cfg_bus.pilot_status = '0;
    cfg_bus.acq_status   = '0;
    cfg_bus.loop_status  = '0;
    cfg_bus.est_status   = '0;
    cfg_bus.meas_status  = '0;
    cfg_bus.fmt_status   = '0;
    cfg_bus.lock_status  = '0;
    cfg_bus.fe_events    = '0;
    cfg_bus.ts_events    = '0;
    cfg_bus.fft_events   = '0;
    cfg_bus.pilot_events = '0;
    cfg_bus.acq_events   = '0;
    cfg_bus.loop_events  = '0;
    cfg_bus.est_events   = '0;
    cfg_bus.meas_events  = '0;
    cfg_bus.fmt_events   = '0;
    s0_arrive.req        = 1'b0;
    s0_arrive.addr       = '0;
    s0_emit.req          = 1'b0;
    s0_emit.addr         = '0;
    rdwin.rsp_valid      = 1'b0;
    rdwin.rsp_data       = '0;
  end

  // Release point, followed from the expected states: R is F plus the
  // boundaries from FRAME to FILL plus the hold
  int unsigned hold;
  int unsigned frame_boundaries;
  int          previous_state;
  logic        expect_drain_open;
  seq_t        expect_drain_from;
  int unsigned drain_checks;

  // Restart pulses are counted where they happen
  always_ff @(posedge clk) begin
    if (rst_n && cfg_bus.restart) begin
      restarts_seen <= restarts_seen + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario start: timeouts, guard, datapath reset
  // ---------------------------------------------------------------------------
  task automatic start_case(input int gi128, input int t_agc, input int t_timing, input int t_cfo,
                            input int t_frame, input int t_pullin, input int t_fill);
    logic [31:0] rdata;
    write_reg(OffTimeoutA, {8'(t_pullin), 8'(t_cfo), 8'(t_timing), 8'(t_agc)});
    hold = $urandom_range(15);
    write_reg(OffTimeoutB, {12'd0, 4'(hold), 8'(t_frame), 8'(t_fill)});
    write_reg(OffCtrl, 32'h0000_0000);
    write_reg(OffCtrl, 32'h0000_0001 | (32'(gi128) << 6));
    // first cycle after the datapath reset ends
    while (!dp_rst_n) @(negedge clk);
    first_cycle_status(SEQ_AGC, "after datapath reset");
    read_reg(OffIrqStatus, rdata);
    write_reg(OffIrqStatus, rdata);
  endtask

  // ---------------------------------------------------------------------------
  // One elementary sample
  // ---------------------------------------------------------------------------
  task automatic run_sample(input int is_boundary, input int settled, input int int_valid,
                            input int tl, input int fl, input int frl, input int expect_state,
                            input int expect_open, input int expect_index, input int expect_restart,
                            input int expect_events, input int expect_release_open,
                            input int expect_release_from, input int act, input int expect_framed);
    int unsigned restarts_before;
    logic [31:0] rdata;

    cfg_bus.fe_status.agc_settled = 1'(settled);
    cfg_bus.acq_status.int_valid = 1'(int_valid);
    cfg_bus.lock_status.timing_lock = 1'(tl);
    cfg_bus.lock_status.freq_lock = 1'(fl);
    cfg_bus.lock_status.frame_lock = 1'(frl);
    repeat ($urandom_range(8, 3)) @(negedge clk);

    restarts_before = restarts_seen;
    elem_valid = 1'b1;
    @(negedge clk);
    elem_valid = 1'b0;
    boundary   = 1'(is_boundary);
    @(negedge clk);
    boundary = 1'b0;
    samples++;

    // the clock after the action clock
    if (cfg_bus.restart !== 1'(expect_restart)) begin
      fail($sformatf(
           "sample %0d: restart %0d, expected %0d", samples, cfg_bus.restart, expect_restart));
    end
    if (cfg_bus.seq_state !== seq_state_e'(expect_state)) begin
      fail($sformatf(
           "sample %0d: state %s, expected %0d", samples, cfg_bus.seq_state.name(), expect_state));
    end
    if (cfg_bus.loops_open !== 1'(expect_open)) begin
      fail($sformatf(
           "sample %0d: loops_open %0d, expected %0d", samples, cfg_bus.loops_open, expect_open));
    end
    if (expect_restart != 0 && cfg_bus.restart_index !== 32'(expect_index)) begin
      fail($sformatf(
           "sample %0d: restart index %0d, expected %0d",
           samples,
           cfg_bus.restart_index,
           expect_index
           ));
    end
    if (cfg_bus.release_open !== 1'(expect_release_open)
        || (expect_release_open && cfg_bus.release_from !== 16'(expect_release_from))) begin
      fail($sformatf(
           "sample %0d: release %0d from %0d, expected %0d from %0d",
           samples,
           cfg_bus.release_open,
           cfg_bus.release_from,
           expect_release_open,
           expect_release_from
           ));
    end
    if (expect_state == SEQ_FRAME && previous_state != SEQ_FRAME) begin
      frame_boundaries = 0;
    end else if (is_boundary != 0 && previous_state inside {SEQ_FRAME, SEQ_PULLIN}) begin
      frame_boundaries++;
    end
    if (!(expect_state inside {SEQ_FILL, SEQ_LOCKED}) || expect_restart != 0) begin
      expect_drain_open = 1'b0;
    end else if (expect_state == SEQ_FILL && previous_state == SEQ_PULLIN) begin
      expect_drain_open = 1'b1;
      expect_drain_from = 16'(expect_release_from) + 16'(frame_boundaries) + 16'(hold);
    end
    previous_state = expect_state;
    if (cfg_bus.drain_open !== expect_drain_open
        || (expect_drain_open && cfg_bus.drain_from !== expect_drain_from)) begin
      fail($sformatf(
           "sample %0d: drain %0d from %0d, expected %0d from %0d",
           samples,
           cfg_bus.drain_open,
           cfg_bus.drain_from,
           expect_drain_open,
           expect_drain_from
           ));
    end
    if (expect_drain_open) begin
      drain_checks++;
    end
    if (cfg_bus.run_framed !== 1'(expect_framed)) begin
      fail($sformatf(
           "sample %0d: run_framed %0d, expected %0d", samples, cfg_bus.run_framed, expect_framed));
    end
    states_seen[cfg_bus.seq_state] = 1'b1;

    if (act != 0) begin
      if (expect_restart != 0) begin
        first_cycle_status(SEQ_AGC, "after restart");
      end else begin
        @(negedge clk);
      end
      read_reg(OffIrqStatus, rdata);
      if ((rdata & SeqEvents) !== 32'(expect_events)) begin
        fail($sformatf(
             "sample %0d: IRQ_STATUS 0x%03h, expected events 0x%03h", samples, rdata, expect_events
             ));
      end
      if ((expect_events != 0) !== irq) begin
        fail($sformatf("sample %0d: irq %0d with events 0x%03h", samples, irq, expect_events));
      end
      for (int e = 0; e < IRQ_W; e++) begin
        events_seen[e] += rdata[e];
      end
      if (rdata != 0) begin
        write_reg(OffIrqStatus, rdata);
        @(negedge clk);
        if (irq !== 1'b0) begin
          fail($sformatf("sample %0d: irq still high after the clear", samples));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int                 file;
    int                 code;
    string              kind;
    string              name;
    int                 v                 [16];
    logic        [31:0] rdata;
    int unsigned        restarts_expected;

    errors               = 0;
    restarts_seen        = 0;
    restarts_expected    = 0;
    samples              = 0;
    first_cycle_accesses = 0;
    hold                 = 0;
    frame_boundaries     = 0;
    previous_state       = SEQ_IDLE;
    expect_drain_open    = 1'b0;
    expect_drain_from    = '0;
    drain_checks         = 0;
    foreach (events_seen[e]) events_seen[e] = 0;
    foreach (states_seen[s]) states_seen[s] = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    elem_valid = 1'b0;
    boundary   = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "seq_walk";
    end

    // hard reset, then an access in the first cycle after it
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    read_reg(OffStatus, rdata);
    first_cycle_accesses++;
    if (rdata !== 32'h0000_0285) begin
      fail($sformatf("STATUS after hard reset 0x%08h", rdata));
    end
    write_reg(OffIrqEnable, SeqEvents);

    code = $system("python3 \"$CPD_ROOT/dv/regs/seq_model.py\" --out seq_cases.txt");
    if (code != 0) begin
      fail("model failed");
    end
    file = $fopen("seq_cases.txt", "r");
    if (file == 0) begin
      fail("no case file");
    end else begin
      while (!$feof(
          file
      )) begin
        if ($fscanf(file, "%s", kind) != 1) begin
          break;
        end
        if (kind == "R") begin
          void'($fscanf(
              file, "%d %d %d %d %d %d %d %s\n", v[0], v[1], v[2], v[3], v[4], v[5], v[6], name
          ));
          start_case(v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
        end else if (kind == "S") begin
          void'($fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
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
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15]
          ));
          restarts_expected += v[9];
          cfg_bus.loop_status.settled = 1'(v[15]);
          run_sample(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11],
                     v[12], v[13], v[14]);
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

    if (restarts_seen != restarts_expected) begin
      fail($sformatf("%0d restart pulses, expected %0d", restarts_seen, restarts_expected));
    end
    for (int s = 1; s < 8; s++) begin
      if (!states_seen[s]) begin
        fail($sformatf("state %0d never reached", s));
      end
    end
    // the sequencer's events have no counter
    for (int c = 0; c < 6; c++) begin
      read_reg(OffCountFirst + 4 * c, rdata);
      if (rdata !== '0) begin
        fail($sformatf("counter %0d counted 0x%08h", c, rdata));
      end
    end
    // manual mode goes to LOCKED and raises nothing
    write_reg(OffCtrl, 32'h0000_0000);
    write_reg(OffCtrl, 32'h0000_0011);
    while (!dp_rst_n) @(negedge clk);
    first_cycle_status(SEQ_LOCKED, "manual mode");
    expect_drain_open = 1'b0;
    repeat (50) begin
      run_sample(1, 0, 0, 0, 0, 0, SEQ_LOCKED, 1, 1, 0, 0, 0, 0, 1, 1);
    end

    $display("FIGURE seq_samples %0d", samples);
    $display("FIGURE seq_restarts %0d", restarts_seen);
    $display("FIGURE seq_drain_open_samples %0d", drain_checks);
    $display("FIGURE seq_timeout_events %0d", events_seen[EV_TIMEOUT]);
    $display("FIGURE seq_lock_events %0d", events_seen[EV_LOCK]);
    $display("FIGURE seq_lock_lost_events %0d", events_seen[EV_LOCK_LOST]);
    $display("FIGURE seq_first_cycle_accesses %0d", first_cycle_accesses);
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
