// =============================================================================
// cpd_fmt_axis.sv : AXI4-Stream output register on the hard reset
// =============================================================================

module cpd_fmt_axis #(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned USER_W = 48
) (
    input  logic              clk,
    input  logic              rst_n,
    // beat source
    input  logic              load_valid,
    output logic              load_ready,
    input  logic [DATA_W-1:0] load_data,
    input  logic [USER_W-1:0] load_user,
    input  logic              load_last,
    // stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [DATA_W-1:0] m_axis_tdata,
    output logic [USER_W-1:0] m_axis_tuser,
    output logic              m_axis_tlast
);

  assign load_ready = !m_axis_tvalid || m_axis_tready;

  // Only the hard reset clears the register, so a presented beat survives the
  // datapath reset and leaves when it is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tuser  <= '0;
      m_axis_tlast  <= 1'b0;
    end else if (load_ready) begin
      m_axis_tvalid <= load_valid;
      m_axis_tlast  <= load_valid && load_last;
      if (load_valid) begin
        m_axis_tdata <= load_data;
        m_axis_tuser <= load_user;
      end
    end
  end

endmodule
