// =============================================================================
// cpd_ram_ihp.sv : tiling of IHP SG13G2 single-port SRAM macros
// =============================================================================

module cpd_ram_ihp #(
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

  // ---------------------------------------------------------------------------
  // Macro geometry
  // ---------------------------------------------------------------------------
  // A word of 33 to 40 bits and up to 1024 words is placed in a 1024 x 32
  // macro and a 1024 x 8 macro, which is about half the area of a 1024 x 64.
  localparam int unsigned TAIL_W = 8;
  localparam bit HasTail = WIDTH > 32 && WIDTH <= 32 + TAIL_W && DEPTH <= 1024;
  localparam int unsigned MACRO_W = HasTail ? 32 : (WIDTH > 32) ? 64 : (WIDTH > 16) ? 32 : 16;
  localparam int unsigned MACRO_D = (MACRO_W == 64) ? ((DEPTH >= 2048) ? 2048 : 1024) :
                                    (MACRO_W == 16 && DEPTH >= 4096) ? 4096 : 1024;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = HasTail ? 1 : (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TOTAL_W = COLS * MACRO_W + (HasTail ? TAIL_W : 0);

  logic [TOTAL_W-1:0] wdata_wide;
  logic [TOTAL_W-1:0] rdata_row  [ROWS];
  logic [  ROW_W-1:0] row;
  logic [  ROW_W-1:0] row_q;
  logic [MACRO_A-1:0] macro_addr;

  assign wdata_wide = {{(TOTAL_W - WIDTH) {1'b0}}, wdata};
  assign macro_addr = MACRO_A'(addr);

  if (ROWS > 1) begin : g_row
    assign row = ROW_W'(addr >> MACRO_A);
  end else begin : g_one_row
    assign row = '0;
  end

  // Row select of the read data follows the macro latency
  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_q <= row;
    end
  end

  assign rdata = WIDTH'(rdata_row[row_q]);

  for (genvar r = 0; r < ROWS; r++) begin : g_rows
    logic sel;
    assign sel = en && (row == ROW_W'(r));

    if (HasTail) begin : g_tail
      logic [TAIL_W-1:0] din;
      logic [TAIL_W-1:0] dout;
      assign din = wdata_wide[COLS*MACRO_W+:TAIL_W];
      assign rdata_row[r][COLS*MACRO_W+:TAIL_W] = dout;

      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (sel),
          .A_WEN      (sel && we),
          .A_REN      (sel && !we),
          .A_ADDR     (macro_addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({TAIL_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end

    for (genvar c = 0; c < COLS; c++) begin : g_cols
      logic [MACRO_W-1:0] din;
      logic [MACRO_W-1:0] dout;
      assign din = wdata_wide[c*MACRO_W+:MACRO_W];
      assign rdata_row[r][c*MACRO_W+:MACRO_W] = dout;

      if (MACRO_W == 64 && MACRO_D == 2048) begin : g_2048x64
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sel),
            .A_WEN      (sel && we),
            .A_REN      (sel && !we),
            .A_ADDR     (macro_addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_W == 64) begin : g_1024x64
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sel),
            .A_WEN      (sel && we),
            .A_REN      (sel && !we),
            .A_ADDR     (macro_addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_W == 32) begin : g_1024x32
        RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sel),
            .A_WEN      (sel && we),
            .A_REN      (sel && !we),
            .A_ADDR     (macro_addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_D == 4096) begin : g_4096x16
        RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sel),
            .A_WEN      (sel && we),
            .A_REN      (sel && !we),
            .A_ADDR     (macro_addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else begin : g_1024x16
        RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sel),
            .A_WEN      (sel && we),
            .A_REN      (sel && !we),
            .A_ADDR     (macro_addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end
  end

endmodule
