// =============================================================================
// cpd_est_export.sv : pilot grid of each data symbol to the CIR slot
// =============================================================================

module cpd_est_export
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     symbol_start,
    input  logic                     start_skip,
    input  logic                     write,
    input  logic [EXPORT_ADDR_W-1:0] write_index,
    input  fft_sample_t              write_i,
    input  fft_sample_t              write_q,
    input  logic                     done,
    output logic [       DROP_W-1:0] drops,
           cpd_cir_if.est            cir
);

  localparam int unsigned WORD_W = 2 * FFT_W;
  localparam int unsigned COUNT_W = EXPORT_INDEX_W + 1;

  // ---------------------------------------------------------------------------
  // Symbol bookkeeping
  // ---------------------------------------------------------------------------
  logic                    recording;
  logic                    streaming;
  logic [EXPORT_DEPTH-1:0] present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recording <= 1'b0;
      drops     <= '0;
    end else if (symbol_start) begin
      recording <= !start_skip && !streaming;
      if (!start_skip && streaming) begin
        drops <= drops + 1'b1;
      end
    end else if (done) begin
      recording <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present <= '0;
    end else if (symbol_start && !start_skip && !streaming) begin
      present <= '0;
    end else if (recording && write && write_index < EXPORT_ADDR_W'(EXPORT_DEPTH)) begin
      present[write_index] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Grid buffer
  // ---------------------------------------------------------------------------
  logic                     ram_enable;
  logic                     ram_write;
  logic [EXPORT_ADDR_W-1:0] ram_address;
  logic [       WORD_W-1:0] ram_read_data;
  logic                     fetch;
  logic [      COUNT_W-1:0] fetch_index;
  logic                     fetch_stored;

  assign ram_write = recording && write && write_index < EXPORT_ADDR_W'(EXPORT_DEPTH);
  assign fetch_stored = fetch_index < COUNT_W'(EXPORT_DEPTH) &&
                        present[fetch_index[EXPORT_ADDR_W-1:0]];
  assign ram_enable = ram_write || (fetch && fetch_stored);
  assign ram_address = ram_write ? write_index : fetch_index[EXPORT_ADDR_W-1:0];

  cpd_ram_sp #(
      .DEPTH(EXPORT_DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata({write_i, write_q}),
      .rdata(ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // Stream, one value a clock while the slot is ready
  // ---------------------------------------------------------------------------
  // The RAM holds its read data, so a fetched value may wait in it for as long
  // as the output register stays full.
  logic                       held;
  logic                       held_stored;
  logic                       held_last;
  logic                       can_load;

  assign can_load = !cir.grid_valid || cir.grid_ready;
  assign fetch = streaming && fetch_index < COUNT_W'(EXPORT_VALUES) && (!held || can_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming   <= 1'b0;
      fetch_index <= '0;
      held        <= 1'b0;
      held_stored <= 1'b0;
      held_last   <= 1'b0;
    end else begin
      if (done && recording) begin
        streaming   <= 1'b1;
        fetch_index <= '0;
      end else if (cir.grid_valid && cir.grid_ready && cir.grid_last) begin
        streaming <= 1'b0;
      end
      if (fetch) begin
        fetch_index <= fetch_index + 1'b1;
        held        <= 1'b1;
        held_stored <= fetch_stored;
        held_last   <= fetch_index == COUNT_W'(EXPORT_VALUES - 1);
      end else if (held && can_load) begin
        held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cir.grid_valid <= 1'b0;
      cir.grid_i     <= '0;
      cir.grid_q     <= '0;
      cir.grid_last  <= 1'b0;
    end else if (held && can_load) begin
      cir.grid_valid <= 1'b1;
      cir.grid_i     <= held_stored ? ram_read_data[WORD_W-1-:FFT_W] : '0;
      cir.grid_q     <= held_stored ? ram_read_data[FFT_W-1:0] : '0;
      cir.grid_last  <= held_last;
    end else if (cir.grid_ready) begin
      cir.grid_valid <= 1'b0;
    end
  end

endmodule
