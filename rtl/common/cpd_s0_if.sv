// =============================================================================
// cpd_s0_if.sv : read port of the S0 bitmap
// =============================================================================

interface cpd_s0_if;
  import cpd_pkg::*;

  // One word per request, data S0_LATENCY clocks after the request is granted
  localparam int unsigned S0_LATENCY = 2;

  logic                      req;
  logic                      gnt;
  logic [S0_WORD_ADDR_W-1:0] addr;  // word index 0 to S0_WORDS-1
  logic                      rsp_valid;
  logic [     S0_WORD_W-1:0] rsp_data;  // bit b is S0 entry 32*addr+b

  modport reader(output req, input gnt, output addr, input rsp_valid, input rsp_data);
  modport regs(input req, output gnt, input addr, output rsp_valid, output rsp_data);

endinterface
