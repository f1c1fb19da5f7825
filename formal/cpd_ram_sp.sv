// =============================================================================
// cpd_ram_sp.sv : one-word RAM model for proofs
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

  // Only the word at watch_addr is stored. The address is an unconstrained
  // constant, and every other read returns an unconstrained word, so a proof
  // over this model covers the real RAM at any address.
  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] watch_word;
  logic [ WIDTH-1:0] free_word;
  logic [ WIDTH-1:0] rdata_q;

`ifdef CPD_FORMAL_RAM_FREE
  // Control proofs drop the watched word as well, which cuts the datapath off
  assign rdata = free_word;
`else
  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  always_ff @(posedge clk) begin
    if (en && we && addr == watch_addr) begin
      watch_word <= wdata;
    end
    if (en && !we) begin
      rdata_q <= (addr == watch_addr) ? watch_word : free_word;
    end
  end

  assign rdata = rdata_q;
`endif

endmodule
