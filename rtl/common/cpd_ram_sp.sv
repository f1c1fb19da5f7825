// =============================================================================
// cpd_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module cpd_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 36,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays over 4096 bits map to SRAM macros in synthesis
`ifdef CPD_IHP_SRAM
  localparam bit UseMacro = DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef CPD_IHP_SRAM
    cpd_ram_ihp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ihp (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
`endif
  end else begin : g_flops

    // Read data holds until the next read, as the macros do
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
