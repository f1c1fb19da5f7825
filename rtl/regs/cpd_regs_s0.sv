// =============================================================================
// cpd_regs_s0.sv : S0 bitmap RAM with reader arbitration
// =============================================================================

module cpd_regs_s0
  import cpd_pkg::*;
  import cpd_regs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           cpd_s0_if.regs                  s0_arrive,
           cpd_s0_if.regs                  s0_emit,
    input  logic                           apb_req,
    input  logic                           apb_write,
    input  logic          [S0_INDEX_W-1:0] apb_word,
    input  logic          [    WORD_W-1:0] apb_wdata,
    input  logic          [           3:0] apb_strb,
    output logic                           apb_done,
    output logic          [    WORD_W-1:0] apb_rdata
);

  typedef enum logic [1:0] {
    S0_IDLE  = 2'd0,
    S0_DATA  = 2'd1,
    S0_WRITE = 2'd2
  } s0_state_e;

  s0_state_e                  state_q;
  s0_state_e                  state_d;
  logic                       grant_arrive;
  logic                       grant_emit;
  logic                       apb_slot;
  logic                       apb_wants;
  logic                       apb_first;
  logic                       apb_refused_q;
  logic                       apb_full_write;
  logic                       apb_ram_read;
  logic                       apb_ram_write;
  logic      [    WORD_W-1:0] byte_mask;
  logic      [    WORD_W-1:0] merged_word;
  logic      [    WORD_W-1:0] merged_q;
  logic                       ram_en;
  logic                       ram_we;
  logic      [S0_INDEX_W-1:0] ram_addr;
  logic      [    WORD_W-1:0] ram_wdata;
  logic      [    WORD_W-1:0] ram_rdata;
  logic                       read_arrive_q;
  logic                       read_emit_q;
  logic                       rsp_arrive_q;
  logic                       rsp_emit_q;
  logic      [    WORD_W-1:0] rsp_data_q;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  // The arriving class stream goes first, then the emitted one, then APB. An
  // APB access that has been refused once goes first in the next clock, which
  // bounds its wait when the readers prefetch several words back to back.
  // Nothing is granted in reset, when the response pipeline is cleared.
  assign apb_wants    = (state_q == S0_IDLE && apb_req) || (state_q == S0_WRITE);
  assign apb_first    = apb_wants && apb_refused_q;
  assign grant_arrive = rst_n && s0_arrive.req && !apb_first;
  assign grant_emit   = rst_n && s0_emit.req && !s0_arrive.req && !apb_first;
  assign apb_slot     = apb_first || (!s0_arrive.req && !s0_emit.req);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_refused_q <= 1'b0;
    end else begin
      apb_refused_q <= apb_wants && !apb_slot;
    end
  end

  assign s0_arrive.gnt  = grant_arrive;
  assign s0_emit.gnt    = grant_emit;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  // A write with a partial strobe reads the word first and writes the merge.
  // Only APB writes the table, so nothing can change the word in between.
  assign apb_full_write = apb_write && (apb_strb == 4'hF);

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_strb[b]}};
  end

  assign merged_word = (ram_rdata & ~byte_mask) | (apb_wdata & byte_mask);

  always_comb begin
    state_d       = state_q;
    apb_ram_read  = 1'b0;
    apb_ram_write = 1'b0;
    apb_done      = 1'b0;
    apb_rdata     = ram_rdata;
    unique case (state_q)
      S0_IDLE: begin
        if (apb_req && apb_slot) begin
          if (apb_full_write) begin
            apb_ram_write = 1'b1;
            apb_done      = 1'b1;
          end else begin
            apb_ram_read = 1'b1;
            state_d      = S0_DATA;
          end
        end
      end
      S0_DATA: begin
        if (apb_write) begin
          state_d = S0_WRITE;
        end else begin
          apb_done = 1'b1;
          state_d  = S0_IDLE;
        end
      end
      S0_WRITE: begin
        if (apb_slot) begin
          apb_ram_write = 1'b1;
          apb_done      = 1'b1;
          state_d       = S0_IDLE;
        end
      end
      default: begin
        state_d = S0_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S0_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S0_DATA) begin
      merged_q <= merged_word;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  assign ram_en    = grant_arrive || grant_emit || apb_ram_read || apb_ram_write;
  assign ram_we    = apb_ram_write;
  assign ram_wdata = apb_full_write ? apb_wdata : merged_q;

  always_comb begin
    if (grant_arrive) begin
      ram_addr = s0_arrive.addr;
    end else if (grant_emit) begin
      ram_addr = s0_emit.addr;
    end else begin
      ram_addr = apb_word;
    end
  end

  cpd_ram_sp #(
      .DEPTH(S0_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Reader responses
  // ---------------------------------------------------------------------------

  // Read data is registered once more, two clocks after the grant. Both readers
  // share the data register, which is valid only with its own rsp_valid.
  if (s0_arrive.S0_LATENCY != 2 || s0_emit.S0_LATENCY != 2) begin : g_latency_check
    $error("cpd_regs_s0: the response pipeline is two clocks deep");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_arrive_q <= 1'b0;
      read_emit_q   <= 1'b0;
      rsp_arrive_q  <= 1'b0;
      rsp_emit_q    <= 1'b0;
    end else begin
      read_arrive_q <= grant_arrive;
      read_emit_q   <= grant_emit;
      rsp_arrive_q  <= read_arrive_q;
      rsp_emit_q    <= read_emit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_arrive_q || read_emit_q) begin
      rsp_data_q <= ram_rdata;
    end
  end

  assign s0_arrive.rsp_valid = rsp_arrive_q;
  assign s0_arrive.rsp_data  = rsp_data_q;
  assign s0_emit.rsp_valid   = rsp_emit_q;
  assign s0_emit.rsp_data    = rsp_data_q;

endmodule
