// =============================================================================
// tb_gate_replay.sv : cpd_top netlist from X against a port trace
// =============================================================================

module tb_gate_replay;

  // Widths are given here because Icarus cannot compile cpd_pkg
  localparam int ADDR_W = 16;
  localparam int IN_W = 12;
  localparam int INST_ID_W = 4;
  localparam int SHOWN_ERRORS = 10;

  // ---------------------------------------------------------------------------
  // Clock and device
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;

  always #5 clk = ~clk;

  reg                  rst_n;
  reg  [   ADDR_W-1:0] paddr;
  reg                  psel;
  reg                  penable;
  reg                  pwrite;
  reg  [         31:0] pwdata;
  reg  [          3:0] pstrb;
  reg  [          2:0] pprot;
  wire [         31:0] prdata;
  wire                 pready;
  wire                 pslverr;
  reg                  in_valid;
  reg  [     IN_W-1:0] in_i;
  reg  [     IN_W-1:0] in_q;
  reg  [INST_ID_W-1:0] inst_id;
  wire                 irq;
  wire                 m_axis_tvalid;
  reg                  m_axis_tready;
  wire [         31:0] m_axis_tdata;
  wire [         47:0] m_axis_tuser;
  wire                 m_axis_tlast;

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

  // ---------------------------------------------------------------------------
  // Trace record
  // ---------------------------------------------------------------------------
  reg                     t_rst_n;
  reg                     t_psel;
  reg                     t_penable;
  reg                     t_pwrite;
  reg     [   ADDR_W-1:0] t_paddr;
  reg     [         31:0] t_pwdata;
  reg     [          3:0] t_pstrb;
  reg     [          2:0] t_pprot;
  reg                     t_in_valid;
  reg     [     IN_W-1:0] t_in_i;
  reg     [     IN_W-1:0] t_in_q;
  reg     [INST_ID_W-1:0] t_inst_id;
  reg                     t_tready;
  reg                     t_pready;
  reg                     t_pslverr;
  reg     [         31:0] t_prdata;
  reg                     t_irq;
  reg                     t_tvalid;
  reg     [         31:0] t_tdata;
  reg     [         47:0] t_tuser;
  reg                     t_tlast;

  integer                 file;
  integer                 fields;
  integer                 limit;
  integer                 line = 0;
  integer                 errors = 0;
  integer                 beats = 0;
  integer                 reads = 0;
  integer                 checked = 0;
  reg                     in_reset = 1'b0;
  reg                     released = 1'b0;
  reg                     stopped = 1'b0;

  task read_record;
    begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          t_rst_n,
          t_psel,
          t_penable,
          t_pwrite,
          t_paddr,
          t_pwdata,
          t_pstrb,
          t_pprot,
          t_in_valid,
          t_in_i,
          t_in_q,
          t_inst_id,
          t_tready,
          t_pready,
          t_pslverr,
          t_prdata,
          t_irq,
          t_tvalid,
          t_tdata,
          t_tuser,
          t_tlast
      );
    end
  endtask

  task apply_inputs;
    begin
      rst_n         <= t_rst_n;
      psel          <= t_psel;
      penable       <= t_penable;
      pwrite        <= t_pwrite;
      paddr         <= t_paddr;
      pwdata        <= t_pwdata;
      pstrb         <= t_pstrb;
      pprot         <= t_pprot;
      in_valid      <= t_in_valid;
      in_i          <= t_in_i;
      in_q          <= t_in_q;
      inst_id       <= t_inst_id;
      m_axis_tready <= t_tready;
    end
  endtask

  task report(input [8*12-1:0] what, input [63:0] seen, input [63:0] expected);
    begin
      errors = errors + 1;
      if (errors <= SHOWN_ERRORS) begin
        $display("line %0d: %0s netlist %h, RTL %h", line, what, seen, expected);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay and compare
  // ---------------------------------------------------------------------------
  // Control outputs must be known and equal from the reset release on. Data
  // outputs are compared on every beat and every APB read.
  task compare;
    begin
      if (released) begin
        checked = checked + 1;
        if (pready !== t_pready) report("pready", pready, t_pready);
        if (pslverr !== t_pslverr) report("pslverr", pslverr, t_pslverr);
        if (irq !== t_irq) report("irq", irq, t_irq);
        if (m_axis_tvalid !== t_tvalid) report("tvalid", m_axis_tvalid, t_tvalid);
        if (t_tvalid === 1'b1) begin
          beats = beats + 1;
          if (m_axis_tdata !== t_tdata) report("tdata", m_axis_tdata, t_tdata);
          if (m_axis_tuser !== t_tuser) report("tuser", m_axis_tuser, t_tuser);
          if (m_axis_tlast !== t_tlast) report("tlast", m_axis_tlast, t_tlast);
        end
        if (t_psel && t_penable && t_pready && !t_pwrite) begin
          reads = reads + 1;
          if (prdata !== t_prdata) report("prdata", prdata, t_prdata);
        end
      end
      if (t_rst_n === 1'b0) in_reset = 1'b1;
      if (in_reset && t_rst_n === 1'b1) released = 1'b1;
    end
  endtask

  initial begin : replay
    reg [8*256-1:0] path;
    if (!$value$plusargs("trace=%s", path)) begin
      $display("FAIL +trace=<file> missing");
      $finish;
    end
    if (!$value$plusargs("clocks=%d", limit)) limit = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL cannot open %0s", path);
      $finish;
    end

    // Inputs of the first edge go in before it
    read_record;
    apply_inputs;

    while (fields == 21 && !stopped) begin
      @(posedge clk);
      compare;
      line = line + 1;
      read_record;
      if (fields == 21) apply_inputs;
      stopped = (limit != 0 && line >= limit);
    end

    $display("FIGURE gate_replay_clocks %0d", line);
    $display("FIGURE gate_replay_checked %0d", checked);
    $display("FIGURE gate_replay_beats %0d", beats);
    $display("FIGURE gate_replay_reads %0d", reads);
    $display("FIGURE gate_replay_errors %0d", errors);

    // A replay cut short by +clocks may end before the first beat
    if (errors == 0 && checked > 0 && (beats > 0 || stopped)) begin
      $display("TEST PASS gate_replay: %0d clocks after reset, %0d beats, %0d reads equal",
               checked, beats, reads);
    end else begin
      $display("FAIL gate_replay: %0d errors in %0d clocks after reset, %0d beats", errors,
               checked, beats);
    end
    $finish;
  end

endmodule
