// =============================================================================
// tb_cpd_top.sv : top-level testbench replaying model cases
// =============================================================================

module tb_cpd_top;
  import cpd_pkg::*;

  import "DPI-C" function string cpd_tb_getenv(input string name);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 6836;  // ps, default time unit
  localparam int unsigned ResetClocks = 20;
  localparam int unsigned SymbolClocks = 33280;
  localparam int unsigned SoftResetHold = 4;  // datapath reset after the write

  // Register header names the testbench needs
  localparam string CtrlOffset = "CPD_CTRL_OFFSET";
  localparam string EnableMask = "CPD_CTRL_ENABLE_MASK";
  localparam string SoftResetMask = "CPD_CTRL_SOFT_RESET_MASK";
  localparam string RcEnableMask = "CPD_CTRL_RC_ENABLE_MASK";
  localparam string S0Base = "CPD_S0_BASE";
  localparam string IdOffset = "CPD_ID_OFFSET";
  localparam string IdReset = "CPD_ID_RESET";

  // ---------------------------------------------------------------------------
  // Clock, reset and device
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;

  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  in_valid;
  logic [      IN_W-1:0] in_i;
  logic [      IN_W-1:0] in_q;
  logic [ INST_ID_W-1:0] inst_id;
  logic                  irq;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [          31:0] m_axis_tdata;
  logic [          47:0] m_axis_tuser;
  logic                  m_axis_tlast;

  always #(HalfPeriod) clk = ~clk;

  cpd_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .inst_id      (inst_id),
      .irq          (irq),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  cpd_tb_apb_master u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  cpd_tb_sample_src u_source (
      .clk     (clk),
      .in_valid(in_valid),
      .in_i    (in_i),
      .in_q    (in_q)
  );

  cpd_tb_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  cpd_tb_scoreboard u_scoreboard (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       case_dir;
  string       test_name;
  string       label;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      max_cycles;
  longint      beat_timeout;
  longint      quiet_cycles;
  longint      watch_from = 0;
  bit          watching = 0;
  longint      enable_cycle = 0;
  int unsigned reset_after_beats;
  int unsigned reset_after_clocks;
  int unsigned source_delay;
  int unsigned symbol_clocks;
  int unsigned first_cell_max;
  string       expect_events;
  string       forbid_events;
  bit          silent_ok;
  bit          allow_overrun;
  bit          relock;
  int          expect_count_flush;
  bit          count_preamble;
  bit          lock_lost_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("FAIL t=%0d cycle=%0d: %s", $time, cycle, message);
    errors++;
  endfunction

  function automatic string resolve(string path);
    string root;
    if (path.len() > 0 && path[0] == "/") return path;
    root = cpd_tb_getenv("CPD_ROOT");
    if (root.len() == 0) root = ".";
    return {root, "/", path};
  endfunction

  // ---------------------------------------------------------------------------
  // Case description
  // ---------------------------------------------------------------------------

  // meta.json is written one key per line, lists one value per line
  task automatic read_meta(string path);
    int     file;
    string  line;
    longint value;
    string  list_name = "";
    string  rest;
    bit     auto_case = 0;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      if (list_name.len() > 0) begin
        if ($sscanf(line, "%d", value) == 1) begin
          case (list_name)
            "cells_per_symbol": u_scoreboard.expected_cells.push_back(value);
            "release_seq":      u_scoreboard.release_seq.push_back(value);
            "release_run":      u_scoreboard.release_run.push_back(value);
            "signal_breaks":    if (relock) u_source.break_at.push_back(value);
            "agc_dropped":      u_scoreboard.model_dropped++;
            default:            u_scoreboard.release_cells.push_back(value);
          endcase
        end else begin
          list_name = "";
        end
      end else if ($sscanf(line, " \"window_start\": %d", value) == 1) begin
        u_scoreboard.window_start = value;
      end else if ($sscanf(line, " \"n_symbols\": %d", value) == 1) begin
        u_scoreboard.expected_symbols = value;
      end else if ($sscanf(line, " \"cells_per_symbol\": %s", rest) == 1) begin
        if (rest == "[") list_name = "cells_per_symbol";
      end else if ($sscanf(line, " \"release_seq\": %s", rest) == 1) begin
        if (rest == "[") list_name = "release_seq";
      end else if ($sscanf(line, " \"release_run\": %s", rest) == 1) begin
        if (rest == "[") list_name = "release_run";
      end else if ($sscanf(line, " \"release_cells\": %s", rest) == 1) begin
        if (rest == "[") list_name = "release_cells";
      end else if ($sscanf(line, " \"signal_breaks\": %s", rest) == 1) begin
        if (rest == "[") list_name = "signal_breaks";
      end else if ($sscanf(line, " \"agc_dropped\": %s", rest) == 1) begin
        if (rest == "[") list_name = "agc_dropped";
      end else if ($sscanf(line, " \"release_kinds\": %s", rest) == 1) begin
        u_scoreboard.release_kinds = rest.substr(1, rest.len() - 3);
      end else if ($sscanf(line, " \"est_2d\": %d", value) == 1) begin
        u_scoreboard.two_d = value != 0;
      end else if ($sscanf(line, " \"auto\": %s", line) == 1) begin
        auto_case = line.substr(0, 3) == "true";
      end
    end
    $fclose(file);
    if (u_scoreboard.window_start < 0) fail("meta.json has no window_start");
    if (u_scoreboard.release_run.size() != u_scoreboard.release_seq.size() ||
        u_scoreboard.release_cells.size() != u_scoreboard.release_seq.size() ||
        u_scoreboard.release_kinds.len() != u_scoreboard.release_seq.size()) begin
      fail("meta.json release lists differ in length");
    end
    // An automatic case without the bit-true receiver has no counts. Its cell
    // checker fails it, so the scoreboard only checks the tags.
    if (u_scoreboard.expected_cells.size() == 0 && !auto_case) begin
      fail("meta.json has no cells_per_symbol");
    end
    $display("case: window_start %0d, cells per symbol %p", u_scoreboard.window_start,
             u_scoreboard.expected_cells);
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  // Leaves at the edge that releases the reset, so the caller's next bus
  // operation lands in the first cycle after it. An input strobe is presented
  // in that cycle too, and the held datapath must ignore it.
  task automatic hard_reset(int unsigned clocks);
    rst_n <= 1'b0;
    repeat (clocks - 1) @(posedge clk);
    @(negedge clk);
    u_source.poke();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // The identification read is the first access after a reset
  task automatic configure();
    u_apb.read_check(u_apb.lookup(IdOffset), u_apb.lookup(IdReset), 32'hffff_ffff);
    u_apb.play_script({case_dir, "/regs.txt"});
    if (enable_cycle == 0) enable_cycle = cycle;
  endtask

  task automatic start_source();
    repeat (source_delay) @(posedge clk);
    u_source.start();
    watch_from = cycle;
    watching   = 1;
  endtask

  task automatic wait_beats(int unsigned count);
    while (u_sink.beats < count) @(posedge clk);
  endtask

  // Stream ends when the source is done and no beat came for a while
  task automatic run_to_end();
    longint last;
    forever begin
      @(posedge clk);
      last = (u_sink.last_beat_cycle > u_source.end_cycle) ? u_sink.last_beat_cycle :
          u_source.end_cycle;
      if (u_source.done() && cycle - last > quiet_cycles) break;
    end
  endtask

  // Holds TREADY low until a beat is presented, then returns its payload
  task automatic stall_beat(output logic [31:0] tdata, output logic [47:0] tuser,
                            output logic tlast);
    u_sink.ready_low();
    do @(posedge clk); while (!(m_axis_tvalid === 1'b1 && m_axis_tready === 1'b0));
    tdata = m_axis_tdata;
    tuser = m_axis_tuser;
    tlast = m_axis_tlast;
    $display("stalled beat %h %h %0d after %0d beats", tdata, tuser, tlast, u_sink.beats);
  endtask

  function automatic longint unsigned s0_address(int unsigned word);
    return u_apb.lookup(S0Base) + 4 * word;
  endfunction

  // Every write must be refused and leave the word as it was
  task automatic s0_refused(string when);
    int unsigned words[4] = '{0, 1, 426, S0_WORDS - 1};
    logic [31:0] value;
    foreach (words[w]) begin
      u_apb.read(s0_address(words[w]), value);
      u_apb.write(s0_address(words[w]), ~value, 1);
      u_apb.read_check(s0_address(words[w]), value, 32'hffff_ffff);
    end
    $display("S0 writes refused %s", when);
  endtask

  // No symbol dropped and no input sample refused during the whole test
  task automatic check_error_counts();
    longint unsigned sticky;

    sticky = u_apb.lookup("CPD_STATUS_OVERRUN_ERROR_MASK");
    sticky |= u_apb.lookup("CPD_STATUS_INPUT_RATE_ERROR_MASK");
    u_apb.read_check(u_apb.lookup("CPD_COUNT_OVERRUN_OFFSET"), 0, 32'hffff_ffff);
    u_apb.read_check(u_apb.lookup("CPD_COUNT_INPUT_RATE_OFFSET"), 0, 32'hffff_ffff);
    u_apb.read_check(u_apb.lookup("CPD_STATUS_OFFSET"), 0, sticky);
  endtask

  // Every overrun drops one whole symbol
  task automatic count_overruns();
    logic [31:0] count;
    u_apb.read(u_apb.lookup("CPD_COUNT_OVERRUN_OFFSET"), count);
    $display("overrun count %0d", count);
    u_scoreboard.dropped_symbols = count;
  endtask

  // COUNT_FLUSH against the model's flush count
  task automatic check_count_flush();
    logic [31:0] count;
    u_apb.read(u_apb.lookup("CPD_COUNT_FLUSH_OFFSET"), count);
    $display("FIGURE top_%s_count_flush %0d", label, count);
    if (count != expect_count_flush) begin
      fail($sformatf("COUNT_FLUSH %0d, model %0d", count, expect_count_flush));
    end
  endtask

  // COUNT_PREAMBLE against the model's drained preambles
  task automatic check_count_preamble();
    logic [31:0] count;
    int          drained = 0;

    if (u_scoreboard.release_kinds.len() == 0) begin
      fail("case has no model release list, so COUNT_PREAMBLE cannot be judged");
      return;
    end
    for (int index = 0; index < u_scoreboard.release_kinds.len(); index++) begin
      if (u_scoreboard.release_kinds[index] == "P") drained++;
    end
    u_apb.read(u_apb.lookup("CPD_COUNT_PREAMBLE_OFFSET"), count);
    $display("FIGURE top_%s_count_preamble %0d", label, count);
    if (count != 32'(drained)) begin
      fail($sformatf("COUNT_PREAMBLE %0d, model drains %0d preambles", count, drained));
    end
  endtask

  // Comma-separated event names from the register header, without the prefix
  function automatic longint unsigned event_mask(string names);
    longint unsigned mask = 0;
    string           name = "";
    for (int i = 0; i <= names.len(); i++) begin
      if (i == names.len() || names[i] == ",") begin
        if (name.len() > 0) begin
          if (!u_apb.known({"CPD_EVENT_", name})) fail($sformatf("unknown event %s", name));
          else mask |= 64'(1) << u_apb.lookup({"CPD_EVENT_", name});
        end
        name = "";
      end else begin
        name = {name, string'(names[i])};
      end
    end
    return mask;
  endfunction

  // IRQ_STATUS holds every event since the last hard reset
  task automatic check_events();
    logic            [31:0] status;
    longint unsigned        wanted;
    longint unsigned        banned;

    wanted = event_mask(expect_events);
    banned = event_mask(forbid_events);
    u_apb.read(u_apb.lookup("CPD_IRQ_STATUS_OFFSET"), status);
    $display("IRQ_STATUS %h", status);
    if ((status & wanted) != wanted) begin
      fail($sformatf("events %s expected, IRQ_STATUS %h", expect_events, status));
    end
    if ((status & banned) != 0) begin
      fail($sformatf("events %s forbidden, IRQ_STATUS %h", forbid_events, status));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_stream();
    configure();
    if (relock) fork
      watch_lock_lost();
    join_none
    start_source();
    run_to_end();
  endtask

  // On the first LOCK_LOST the LOCK and LOCK_LOST bits are cleared, so that
  // LOCK at the end of the test proves a second lock
  task automatic watch_lock_lost();
    longint unsigned lost;
    longint unsigned both;

    lost = 64'(1) << u_apb.lookup("CPD_EVENT_LOCK_LOST");
    both = lost | (64'(1) << u_apb.lookup("CPD_EVENT_LOCK"));
    u_apb.write(u_apb.lookup("CPD_IRQ_ENABLE_OFFSET"), lost);
    wait (irq === 1'b1);
    $display("LOCK_LOST at cycle %0d, LOCK and LOCK_LOST cleared", cycle);
    u_apb.write(u_apb.lookup("CPD_IRQ_STATUS_OFFSET"), both);
    u_apb.write(u_apb.lookup("CPD_IRQ_ENABLE_OFFSET"), 0);
    lock_lost_seen = 1;
  endtask

  // Datapath reset written during acquisition, at a clock count that falls in
  // mid-symbol. Sample 0 of the replay and an APB read both land in the first
  // cycle after the datapath reset ends.
  task automatic test_soft_reset_acquisition();
    logic [31:0] ctrl;

    configure();
    start_source();
    repeat (reset_after_clocks) @(posedge clk);
    if (u_sink.beats != 0) fail("cells left before the reset, so it did not hit acquisition");

    u_apb.read(u_apb.lookup(CtrlOffset), ctrl);
    u_apb.write(u_apb.lookup(CtrlOffset), ctrl | u_apb.lookup(SoftResetMask));
    u_source.stop();
    watching = 0;
    u_sink.mark("soft");
    u_scoreboard.note_reset();
    @(negedge clk);
    u_source.start_after(SoftResetHold);
    repeat (SoftResetHold) @(posedge clk);
    u_apb.read_check(u_apb.lookup(CtrlOffset), ctrl, u_apb.lookup(EnableMask));
    enable_cycle = cycle;
    watch_from = cycle;
    watching = 1;
    run_to_end();
  endtask

  // Hard reset during acquisition, with the APB setup phase and an ignored
  // input strobe in the first cycle after it
  task automatic test_hard_reset_acquisition();
    configure();
    start_source();
    repeat (reset_after_clocks) @(posedge clk);
    if (u_sink.beats != 0) fail("cells left before the reset, so it did not hit acquisition");

    u_source.stop();
    watching = 0;
    u_sink.mark("hard");
    u_scoreboard.note_reset();
    hard_reset(8);
    enable_cycle = 0;
    configure();
    start_source();
    run_to_end();
  endtask

  task automatic test_s0_write_enabled();
    longint unsigned        ctrl_address;
    logic            [31:0] ctrl;
    logic            [31:0] stopped;
    logic            [31:0] value;
    longint unsigned        last_word;

    configure();
    s0_refused("while running with RC enable set");
    start_source();
    run_to_end();

    // Datapath stopped with the RC enable still set
    ctrl_address = u_apb.lookup(CtrlOffset);
    u_apb.read(ctrl_address, ctrl);
    if ((ctrl & u_apb.lookup(RcEnableMask)) == 0) fail("case does not set the RC enable");
    stopped = ctrl & ~32'(u_apb.lookup(EnableMask));
    u_apb.write(ctrl_address, stopped);
    s0_refused("while stopped with RC enable set");

    // With both clear the same write is taken
    u_apb.write(ctrl_address, stopped & ~32'(u_apb.lookup(RcEnableMask)));
    last_word = s0_address(S0_WORDS - 1);
    u_apb.read(last_word, value);
    u_apb.write(last_word, ~value);
    u_apb.read_check(last_word, ~value, 32'hffff_ffff);
  endtask

  task automatic test_soft_reset();
    logic [31:0] ctrl;
    logic [31:0] tdata;
    logic [47:0] tuser;
    logic        tlast;

    configure();
    start_source();
    wait_beats(reset_after_beats);
    stall_beat(tdata, tuser, tlast);

    u_apb.read(u_apb.lookup(CtrlOffset), ctrl);
    u_apb.write(u_apb.lookup(CtrlOffset), ctrl | u_apb.lookup(SoftResetMask));
    u_source.stop();
    watching = 0;

    // The write completed at this edge. TREADY rises for the first cycle after
    // the datapath reset, together with an APB read.
    repeat (SoftResetHold) @(posedge clk);
    u_sink.ready_high();
    fork
      u_apb.read_check(u_apb.lookup(CtrlOffset), ctrl, u_apb.lookup(EnableMask));
    join_none
    @(posedge clk);
    if (!(m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1)) begin
      fail("held beat not transferred in the first cycle after the soft reset");
    end else if (m_axis_tdata !== tdata || m_axis_tuser !== tuser || m_axis_tlast !== tlast) begin
      fail("held beat changed across the soft reset");
    end
    u_sink.ready_random();
    wait fork;
    u_sink.mark("soft");
    u_scoreboard.note_reset();

    // A second run of the whole stimulus
    repeat (8) @(posedge clk);
    start_source();
    run_to_end();
  endtask

  task automatic test_hard_reset();
    logic [31:0] tdata;
    logic [47:0] tuser;
    logic        tlast;

    configure();
    start_source();
    wait_beats(reset_after_beats);
    stall_beat(tdata, tuser, tlast);

    u_source.stop();
    watching = 0;
    u_sink.mark("hard");
    u_scoreboard.note_reset();
    hard_reset(8);
    u_sink.ready_high();

    // First cycle after the reset: TVALID low, TREADY high, APB setup phase
    fork
      begin
        @(posedge clk);
        if (m_axis_tvalid !== 1'b0) fail("TVALID not low after the hard reset");
        u_sink.ready_random();
      end
    join_none
    configure();
    wait fork;
    start_source();
    run_to_end();
  endtask

  // Register reads that the case asks for once its stream has ended
  task automatic check_final_registers();
    string path;
    int    file;

    path = {case_dir, "/final_regs.txt"};
    file = $fopen(path, "r");
    if (file == 0) return;
    $fclose(file);
    u_apb.play_script(path);
  endtask

  task automatic check_first_valid(string name);
    real first_valid;

    if (first_cell_max == 0) return;
    if (u_sink.first_valid_cycle == 0) begin
      fail($sformatf("%s: no data cell with a nonzero weight", name));
      return;
    end
    first_valid = real'(u_sink.first_valid_cycle - enable_cycle) / symbol_clocks;
    $display("FIGURE top_%s_%s_first_valid_cell_symbols %0.2f", label, name, first_valid);
    if (first_valid > first_cell_max) begin
      fail($sformatf(
           "%s: first valid data cell after %0.2f symbols, limit %0d",
           name,
           first_valid,
           first_cell_max
           ));
    end
  endtask

  // Scoreboard lists of one case of a sweep
  task automatic load_case(string dir);
    u_scoreboard.expected_cells.delete();
    u_scoreboard.release_seq.delete();
    u_scoreboard.release_run.delete();
    u_scoreboard.release_cells.delete();
    u_scoreboard.release_kinds = "";
    u_scoreboard.expected_symbols = 0;
    u_scoreboard.model_dropped = 0;
    u_scoreboard.window_start = -1;
    u_source.load({dir, "/stimulus.hex"});
    read_meta({dir, "/meta.json"});
  endtask

  // Several cases in turn, each acquired from a hard reset. runs.txt in the case
  // folder names one case folder a line.
  task automatic test_sweep();
    string sweep_dir;
    string names[$];
    string name;
    int    file;

    sweep_dir = case_dir;
    file = $fopen({sweep_dir, "/runs.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/runs.txt", sweep_dir));
      return;
    end
    while ($fscanf(file, "%s", name) == 1) names.push_back(name);
    $fclose(file);

    foreach (names[index]) begin
      if (index > 0) begin
        u_sink.mark("hard");
        u_scoreboard.note_reset();
        hard_reset(8);
      end
      case_dir = {sweep_dir, "/", names[index]};
      load_case(case_dir);
      enable_cycle = 0;
      u_sink.first_valid_cycle = 0;
      configure();
      start_source();
      run_to_end();
      watching = 0;
      $display("sweep run %0d (%s) ended at cycle %0d", index, names[index], cycle);
      check_first_valid(names[index]);
      check_error_counts();
      check_events();
      check_final_registers();
    end
  endtask

  `include "dv/tb/meas_tests.svh"

  // ---------------------------------------------------------------------------
  // Stall at a clock
  // ---------------------------------------------------------------------------
  // The one long stall of the sink can also start a number of clocks after the
  // enable, which places it against the input timing instead of the output beats.
  initial begin
    longint stall_at;
    if ($value$plusargs("ready_low_at=%d", stall_at)) begin
      wait (enable_cycle != 0 && cycle >= enable_cycle + stall_at);
      u_sink.stall_done = 1;
      u_sink.stall_left = u_sink.stall_cycles;
      $display("axis sink: TREADY low for %0d clocks from cycle %0d", u_sink.stall_cycles,
               cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint last;
    last = (u_sink.last_beat_cycle > watch_from) ? u_sink.last_beat_cycle : watch_from;
    if (watching && cycle - last > beat_timeout) begin
      fail($sformatf("watchdog: no output beat for %0d clocks", beat_timeout));
      $fatal(1, "watchdog");
    end
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: run longer than %0d clocks", max_cycles));
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int unsigned value;
    real first_valid;

    if (!$value$plusargs("case=%s", path)) $fatal(1, "+case=<case folder> missing");
    case_dir = resolve(path);
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("label=%s", label)) label = test_name;
    if (!$value$plusargs("ready_pct=%d", value)) value = 100;
    u_sink.ready_pct = value;
    if ($value$plusargs("ready_low_after=%d", value)) u_sink.stall_after = value;
    if ($value$plusargs("ready_low_cycles=%d", value)) u_sink.stall_cycles = value;
    if (!$value$plusargs("reset_after_beats=%d", reset_after_beats)) reset_after_beats = 400;
    if (!$value$plusargs("reset_after_clocks=%d", reset_after_clocks)) reset_after_clocks = 70000;
    if (!$value$plusargs("symbol_clocks=%d", symbol_clocks)) symbol_clocks = SymbolClocks;
    if (!$value$plusargs("first_cell_max=%d", first_cell_max)) first_cell_max = 0;
    if (!$value$plusargs("expect_events=%s", expect_events)) expect_events = "";
    if (!$value$plusargs("forbid_events=%s", forbid_events)) forbid_events = "";
    if ($value$plusargs("stall_seq=%d", value)) u_sink.stall_seq = value;
    silent_ok = $test$plusargs("silent");
    allow_overrun = $test$plusargs("allow_overrun");
    relock = $test$plusargs("relock");
    if (!$value$plusargs("expect_count_flush=%d", expect_count_flush)) expect_count_flush = -1;
    count_preamble = $test$plusargs("check_count_preamble");
    if (!$value$plusargs("source_delay=%d", source_delay)) source_delay = 0;
    if (!$value$plusargs("beat_timeout=%d", beat_timeout)) beat_timeout = 4 * SymbolClocks;
    if (!$value$plusargs("quiet_cycles=%d", quiet_cycles)) quiet_cycles = SymbolClocks + 8000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 800_000;
    if (!$value$plusargs("inst_id=%d", value)) value = 5;
    inst_id = INST_ID_W'(value);
    $display("test %s on %s, ready %0d%%", test_name, case_dir, u_sink.ready_pct);

    u_apb.load_header(resolve("include/cpd_regs.h"));
    if (test_name != "sweep") begin
      u_source.load({case_dir, "/stimulus.hex"});
      read_meta({case_dir, "/meta.json"});
    end
    u_sink.open_log("out_cells.txt");

    repeat (ResetClocks) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "stream":           test_stream();
      "soft_reset_acq":   test_soft_reset_acquisition();
      "hard_reset_acq":   test_hard_reset_acquisition();
      "s0_write_enabled": test_s0_write_enabled();
      "soft_reset":       test_soft_reset();
      "hard_reset":       test_hard_reset();
      "sweep":            test_sweep();
      default:            meas_dispatch(test_name);
    endcase
    if (!allow_overrun) check_error_counts();
    else count_overruns();
    if (relock && !lock_lost_seen) fail("no LOCK_LOST, so no second lock to check");
    if (cpd_dv_pkg::phase_bound_exempt) fail("no restart after a gap or jump of the signal");
    if (expect_count_flush >= 0) check_count_flush();
    if (count_preamble) check_count_preamble();
    check_events();
    if (test_name != "sweep") check_final_registers();

    u_sink.close_log();
    u_scoreboard.report();
    if (u_sink.beats == 0) begin
      if (silent_ok) $display("no output beat, as the test expects");
      else fail("no output beat");
    end else if (test_name != "sweep") begin
      $display("FIGURE top_%s_first_cell_symbols %0.2f", label,
               real'(u_sink.first_beat_cycle - enable_cycle) / symbol_clocks);
    end
    if (first_cell_max != 0 && test_name != "sweep") begin
      if (u_sink.first_valid_cycle == 0) fail("no data cell with a nonzero weight");
      else begin
        first_valid = real'(u_sink.first_valid_cycle - enable_cycle) / symbol_clocks;
        $display("FIGURE top_%s_first_valid_cell_symbols %0.2f", label, first_valid);
        if (first_valid > first_cell_max) begin
          fail($sformatf(
               "first valid data cell after %0.2f symbols, limit %0d", first_valid, first_cell_max
               ));
        end
      end
    end
    errors += u_apb.errors + u_source.errors + u_scoreboard.errors;
    $display("%0d beats, %0d APB accesses, %0d clocks", u_sink.beats, u_apb.accesses, cycle);
    if (errors == 0) $display("TEST PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
