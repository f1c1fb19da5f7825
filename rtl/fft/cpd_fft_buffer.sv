// =============================================================================
// cpd_fft_buffer.sv : one FFT buffer of four single-port banks
// =============================================================================

module cpd_fft_buffer
  import cpd_fft_pkg::*;
(
    input logic clk,

    // Input sample write, one bank
    input logic             fill_write,
    input logic       [1:0] fill_bank,
    input bank_addr_t       fill_addr,
    input word_t            fill_data,

    // CIR grid write, one bank
    input logic             load_write,
    input logic       [1:0] load_bank,
    input bank_addr_t       load_addr,
    input word_t            load_data,

    // Butterfly read and write, all four banks
    input logic           xform_read,
    input bank_addr_vec_t xform_read_addr,
    input logic           xform_write,
    input bank_addr_vec_t xform_write_addr,
    input word_vec_t      xform_write_data,

    // Probe or drain read, one bank
    input logic             result_read,
    input logic       [1:0] result_bank,
    input bank_addr_t       result_addr,

    // Read data, two clocks after the read
    output word_vec_t read_data
);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic       enable;
    logic       write;
    bank_addr_t addr;
    word_t      data;
    logic       fill_hit;
    logic       load_hit;
    logic       result_hit;
    word_t      ram_data;

    assign fill_hit   = fill_write && fill_bank == 2'(b);
    assign load_hit   = load_write && load_bank == 2'(b);
    assign result_hit = result_read && result_bank == 2'(b);

    // At most one source hits a bank in any clock
    always_comb begin
      enable = 1'b1;
      write  = 1'b0;
      addr   = result_addr;
      data   = fill_data;
      if (xform_write) begin
        write = 1'b1;
        addr  = xform_write_addr[b];
        data  = xform_write_data[b];
      end else if (xform_read) begin
        addr = xform_read_addr[b];
      end else if (fill_hit) begin
        write = 1'b1;
        addr  = fill_addr;
      end else if (load_hit) begin
        write = 1'b1;
        addr  = load_addr;
        data  = load_data;
      end else if (!result_hit) begin
        enable = 1'b0;
      end
    end

    cpd_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (enable),
        .we   (write),
        .addr (addr),
        .wdata(data),
        .rdata(ram_data)
    );

    // The macro output is registered with no logic in between because its
    // clock-to-output takes most of the period. The wrapper holds the word
    // until the next read, so the register needs no enable.
    always_ff @(posedge clk) begin
      read_data[b] <= ram_data;
    end
  end

endmodule
