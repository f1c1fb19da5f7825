// =============================================================================
// cpd_gate_trace.sv : port trace of cpd_top for netlist replay
// =============================================================================

module cpd_gate_trace
  import cpd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  in_valid,
    input logic [      IN_W-1:0] in_i,
    input logic [      IN_W-1:0] in_q,
    input logic [ INST_ID_W-1:0] inst_id,
    input logic                  irq,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [          31:0] m_axis_tdata,
    input logic [          47:0] m_axis_tuser,
    input logic                  m_axis_tlast
);

  int file = 0;

  initial begin
    string path;
    if ($value$plusargs("trace=%s", path)) begin
      file = $fopen(path, "w");
    end
  end

  // Each line is written at a rising edge before its updates, so it holds the
  // inputs the design samples there and the outputs of the clock before.
  always @(posedge clk) begin
    if (file != 0) begin
      $fdisplay(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h  %h %h %h %h %h %h %h %h", rst_n,
                psel, penable, pwrite, paddr, pwdata, pstrb, pprot, in_valid, in_i, in_q, inst_id,
                m_axis_tready, pready, pslverr, prdata, irq, m_axis_tvalid, m_axis_tdata,
                m_axis_tuser, m_axis_tlast);
    end
  end

  final begin
    if (file != 0) begin
      $fclose(file);
    end
  end

endmodule
