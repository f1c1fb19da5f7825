// =============================================================================
// cpd_rdwin_if.sv : APB read windows into measurement memories
// =============================================================================

interface cpd_rdwin_if;

  // One read outstanding, answered within RDWIN_MAX_WAIT clocks
  localparam int unsigned RDWIN_MAX_WAIT = 8;

  logic        req;
  logic [ 1:0] space;  // 0 MER, 1 echo profile, 2 ingress flags
  logic [11:0] addr;  // word index within the window
  logic        rsp_valid;
  logic [31:0] rsp_data;

  modport regs(output req, output space, output addr, input rsp_valid, input rsp_data);
  modport meas(input req, input space, input addr, output rsp_valid, output rsp_data);

endinterface
