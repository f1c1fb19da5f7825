// =============================================================================
// meas_tests.svh : measurement window tests of tb_cpd_top
// =============================================================================

// -----------------------------------------------------------------------------
// Window map
// -----------------------------------------------------------------------------
localparam int unsigned MeasSpaces = 3;
localparam int unsigned MeasRefusedClocks = 2;  // setup and one access cycle
localparam int unsigned MeasMaxClocks = 2 + 9;  // at most 9 wait states
localparam string MeasBaseNames[MeasSpaces] = '{
    "CPD_MER_WINDOW_BASE", "CPD_ECHO_WINDOW_BASE", "CPD_INGRESS_WINDOW_BASE"
};
localparam string MeasSizeNames[MeasSpaces] = '{
    "CPD_MER_WINDOW_WORDS", "CPD_ECHO_WINDOW_WORDS", "CPD_INGRESS_WINDOW_WORDS"
};
localparam string MeasStatusNames[10] = '{
    "MEAS_STAT", "MER_STAT", "ECHO_MAIN", "ECHO_0", "ECHO_1", "ECHO_2", "FFT_STAT", "IRQ_STATUS",
    "EST_STAT", "NOTCH_STAT"
};

int          meas_log = 0;
longint      meas_events = 0;
logic        meas_irq_seen = 1'b0;
bit          meas_reading = 0;
int unsigned meas_live_reads = 0;

// MER events counted on irq, with only the MER event enabled
always @(posedge clk) begin
  if (irq === 1'b1 && meas_irq_seen !== 1'b1) begin
    meas_events++;
    meas_note($sformatf("V %0d %0d", cycle, meas_events));
  end
  meas_irq_seen <= irq;
end

// -----------------------------------------------------------------------------
// Accesses
// -----------------------------------------------------------------------------
function automatic longint unsigned meas_address(int unsigned space, int unsigned index);
  return u_apb.lookup(MeasBaseNames[space]) + 4 * index;
endfunction

function automatic int unsigned meas_words(int unsigned space);
  return int'(u_apb.lookup(MeasSizeNames[space]));
endfunction

// Clock edges from the call to the PREADY edge, so a read without wait states
// counts 2. The transfer starts and ends one step after an edge, and the count
// is taken from the time to stay clear of the testbench's cycle counter.
function automatic longint meas_edge_index(longint now);
  return (now - HalfPeriod) / (2 * HalfPeriod);
endfunction

task automatic meas_read(input int unsigned space, input int unsigned index,
                         output logic [31:0] data, output logic error,
                         output int unsigned clocks);
  longint start;
  start = meas_edge_index($time);
  u_apb.transfer(1'b0, APB_ADDR_W'(meas_address(space, index)), '0, '0, data, error);
  clocks = int'(meas_edge_index($time) - start);
endtask

task automatic meas_note(string line);
  if (meas_log != 0) $fdisplay(meas_log, "%s", line);
endtask

// Every word of every window, then the status words
task automatic meas_dump(string tag);
  logic        [31:0] data;
  logic               error;
  int unsigned        clocks;

  meas_note($sformatf("B %s %0d %0d", tag, cycle, meas_events));
  for (int unsigned space = 0; space < MeasSpaces; space++) begin
    for (int unsigned index = 0; index < meas_words(space); index++) begin
      meas_read(space, index, data, error, clocks);
      meas_note($sformatf("D %0d %0d %08h %0d %0d", space, index, data, error, clocks));
      if (clocks > MeasMaxClocks) begin
        fail($sformatf("window %0d word %0d took %0d clocks", space, index, clocks));
      end
    end
  end
  foreach (MeasStatusNames[n]) begin
    u_apb.read(u_apb.lookup({"CPD_", MeasStatusNames[n], "_OFFSET"}), data);
    meas_note($sformatf("S %s %08h", MeasStatusNames[n], data));
  end
  meas_note($sformatf("E %s %0d %0d", tag, cycle, meas_events));
endtask

// A window read refused at once must end in its first access cycle
task automatic meas_expect_refused(string when, int unsigned space);
  logic        [31:0] data;
  logic               error;
  int unsigned        clocks;

  meas_read(space, 0, data, error, clocks);
  meas_note($sformatf("X %s %0d %08h %0d %0d", when, space, data, error, clocks));
  if (error !== 1'b1 || data !== '0 || clocks != MeasRefusedClocks) begin
    fail($sformatf("window read %s: PSLVERR %b, PRDATA %h, %0d clocks, expected refusal at once",
                   when, error, data, clocks));
  end
endtask

task automatic meas_expect_served(string when, int unsigned space);
  logic        [31:0] data;
  logic               error;
  int unsigned        clocks;

  meas_read(space, 0, data, error, clocks);
  meas_note($sformatf("Y %s %0d %08h %0d %0d", when, space, data, error, clocks));
  if (error !== 1'b0 || clocks > MeasMaxClocks) begin
    fail($sformatf("window read %s: PSLVERR %b after %0d clocks, expected an answer", when,
                   error, clocks));
  end
endtask

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------

task automatic meas_open();
  meas_log = $fopen("out_meas.txt", "w");
  if (meas_log == 0) fail("cannot open out_meas.txt");
endtask

// Settings come from plusargs, reset values where absent. They are static, so
// they go in while the datapath is held.
task automatic meas_field(input string name, input string register_name,
                          input string field_name, input int unsigned reset_value,
                          inout logic [31:0] word, output int unsigned value);
  if (!$value$plusargs({name, "=%d"}, value)) value = reset_value;
  word |= 32'(value) << u_apb.lookup({"CPD_", register_name, "_", field_name, "_SHIFT"});
endtask

task automatic meas_configure();
  logic        [31:0] mer_ctrl = '0;
  logic        [31:0] meas_ctrl = '0;
  logic        [31:0] echo_ctrl = '0;
  int unsigned        group;
  int unsigned        qam_log2;
  int unsigned        mer_avg;
  int unsigned        echo_avg;
  int unsigned        ing_thresh;
  int unsigned        echo_thresh;
  int unsigned        bin_width;

  meas_field("mer_group", "MER_CTRL", "GROUP", 48, mer_ctrl, group);
  meas_field("qam_log2", "MER_CTRL", "QAM_LOG2", 12, mer_ctrl, qam_log2);
  meas_field("mer_avg", "MEAS_CTRL", "MER_AVG", 4, meas_ctrl, mer_avg);
  meas_field("echo_avg", "MEAS_CTRL", "ECHO_AVG", 2, meas_ctrl, echo_avg);
  meas_field("ing_thresh", "MEAS_CTRL", "ING_THRESH", 40, meas_ctrl, ing_thresh);
  meas_field("echo_thresh", "MEAS_CTRL", "ECHO_THRESH", 80, meas_ctrl, echo_thresh);
  meas_field("bin_width", "ECHO_CTRL", "BIN_WIDTH", 85, echo_ctrl, bin_width);

  u_apb.write(u_apb.lookup("CPD_MER_CTRL_OFFSET"), mer_ctrl);
  u_apb.write(u_apb.lookup("CPD_MEAS_CTRL_OFFSET"), meas_ctrl);
  u_apb.write(u_apb.lookup("CPD_ECHO_CTRL_OFFSET"), echo_ctrl);
  u_apb.read_check(u_apb.lookup("CPD_MER_CTRL_OFFSET"), mer_ctrl, 32'hffff_ffff);
  u_apb.read_check(u_apb.lookup("CPD_MEAS_CTRL_OFFSET"), meas_ctrl, 32'hffff_ffff);
  u_apb.read_check(u_apb.lookup("CPD_ECHO_CTRL_OFFSET"), echo_ctrl, 32'hffff_ffff);
  u_apb.write(u_apb.lookup("CPD_IRQ_ENABLE_OFFSET"), 32'(1) << u_apb.lookup("CPD_EVENT_MER"));
  meas_note($sformatf("C %0d %0d %0d %0d %0d %0d %0d", group, qam_log2, mer_avg, echo_avg,
                      ing_thresh, echo_thresh, bin_width));
endtask

task automatic meas_finish();
  if (meas_log != 0) $fclose(meas_log);
  meas_log = 0;
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
task automatic test_meas_dump();
  meas_open();
  meas_configure();
  configure();
  start_source();
  run_to_end();
  meas_dump("final");
  meas_finish();
endtask

// Sweeps every window while symbols stream. Each read is logged with the MER
// events seen before its setup and after its PREADY, so the check can tell
// which update a word may belong to.
task automatic meas_sweep();
  logic        [31:0] data;
  logic               error;
  int unsigned        clocks;
  longint             events_before;
  longint             start;

  while (meas_reading) begin
    for (int unsigned space = 0; space < MeasSpaces && meas_reading; space++) begin
      for (int unsigned index = 0; index < meas_words(space) && meas_reading; index++) begin
        events_before = meas_events;
        start = cycle;
        meas_read(space, index, data, error, clocks);
        meas_note($sformatf("L %0d %0d %0d %0d %0d %08h %0d %0d", start, events_before,
                            meas_events, space, index, data, error, clocks));
        meas_live_reads++;
        if (error !== 1'b0) fail($sformatf("live read of window %0d word %0d refused", space,
                                           index));
        if (clocks > MeasMaxClocks) begin
          fail($sformatf("live read of window %0d word %0d took %0d clocks", space, index,
                         clocks));
        end
        if (irq === 1'b1) begin
          u_apb.write(u_apb.lookup("CPD_IRQ_STATUS_OFFSET"),
                      32'(1) << u_apb.lookup("CPD_EVENT_MER"));
        end
      end
    end
  end
endtask

task automatic test_meas_live();
  meas_open();
  meas_configure();
  configure();
  meas_reading = 1;

  // The reads at the reset edges are test_meas_reset's, so the sweep starts later
  fork
    begin
      repeat (4) @(posedge clk);
      meas_sweep();
    end
  join_none
  start_source();
  run_to_end();
  meas_reading = 0;
  wait fork;
  $display("meas: %0d window reads while streaming, %0d MER events", meas_live_reads,
           meas_events);
  meas_dump("final");
  meas_finish();
endtask

// Window reads at the edges of every reset. A write returns at the edge that
// ends its access cycle c, so a transfer started at once has its setup in
// c + 1 and its access cycle, where the request is made, in c + 2.
task automatic meas_soft_reset(input logic [31:0] ctrl, input int unsigned delay);
  u_apb.write(u_apb.lookup(CtrlOffset), ctrl | u_apb.lookup(SoftResetMask));
  repeat (delay) @(posedge clk);
endtask

task automatic test_meas_reset();
  logic [31:0] ctrl;

  // Setup in the first cycle after the hard reset
  meas_open();
  meas_expect_refused("in the first cycle after the hard reset", 0);
  meas_configure();
  configure();
  fork
    meas_expect_served("in the first cycle after the enable", 1);
  join_none
  start_source();
  wait fork;
  run_to_end();
  meas_dump("first_run");

  // Datapath reset in c + 1 to c + 4, running from c + 5
  u_apb.read(u_apb.lookup(CtrlOffset), ctrl);
  u_source.stop();
  watching = 0;
  u_sink.mark("soft");
  u_scoreboard.note_reset();
  meas_soft_reset(ctrl, 1);
  meas_expect_refused("in the third cycle of a soft reset", 2);
  meas_expect_served("in the first cycle after a soft reset", 0);
  meas_soft_reset(ctrl, 2);
  meas_expect_refused("in the last cycle of a soft reset", 1);
  meas_expect_served("in the second cycle after a soft reset", 2);
  meas_dump("after_soft_reset");

  repeat (8) @(posedge clk);
  start_source();
  run_to_end();
  meas_dump("final");

  // Disabled from c + 1, running again from c + 2 of the enable
  u_apb.write(u_apb.lookup(CtrlOffset), ctrl & ~32'(u_apb.lookup(EnableMask)));
  meas_expect_refused("in the second cycle of a disable", 0);
  u_apb.write(u_apb.lookup(CtrlOffset), ctrl);
  meas_expect_served("in the first cycle after a re-enable", 2);
  meas_finish();
endtask

task automatic meas_dispatch(input string name);
  case (name)
    "meas_dump":  test_meas_dump();
    "meas_live":  test_meas_live();
    "meas_reset": test_meas_reset();
    default:      fail($sformatf("unknown test %s", name));
  endcase
endtask
