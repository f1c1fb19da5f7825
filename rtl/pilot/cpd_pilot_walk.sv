// =============================================================================
// cpd_pilot_walk.sv : cell class stream of one symbol
// =============================================================================

module cpd_pilot_walk
  import cpd_pkg::*;
#(
    localparam int unsigned S0_POS_W = 15,
    localparam int unsigned KL1_POS_W = 12,
    localparam int unsigned SP_POS_W = 7,
    localparam int unsigned STEP_POS_W = 3,
    localparam int unsigned RK_BITS = SPAN_CELLS / PILOT_STEP + 1,
    localparam int unsigned RK_IDX_W = $clog2(RK_BITS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input carrier_t                         kmin,
    input carrier_t                         kmax,
    input notch_cfg_t      [ NUM_NOTCH-1:0] notch,
    // reference table
    input logic                             table_ready,
    input logic            [   RK_BITS-1:0] rk,
    input carrier_t                         span_origin,
    input logic            [  S0_POS_W-1:0] origin_mod_s0,
    input logic            [ KL1_POS_W-1:0] origin_mod_kl1,
    input logic            [  SP_POS_W-1:0] origin_mod_96,
    input logic            [STEP_POS_W-1:0] origin_mod_6,
    // streams
          cpd_class_if.gen                  cls_bus,
          cpd_s0_if.reader                  s0
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned CLS_DEPTH = 4;
  localparam int unsigned CLS_PTR_W = $clog2(CLS_DEPTH);
  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned WORD_PTR_W = $clog2(WORD_DEPTH);
  localparam int unsigned COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned WORD_LEFT_W = 7;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BIT_POS_W = $clog2(WORD_W);
  localparam int unsigned S0_ADDR_W = 10;

  localparam span_t SPAN_LAST = SPAN_W'(SPAN_CELLS - 1);
  localparam span_t WINDOW_FIRST = SPAN_W'(SPAN_MARGIN);
  localparam span_t WINDOW_LAST = SPAN_W'(SPAN_MARGIN + KL1 - 1);
  localparam logic [KL1_POS_W-1:0] KL1_LAST = KL1_POS_W'(KL1 - 1);
  localparam logic [SP_POS_W-1:0] SP_PERIOD = SP_POS_W'(DX_1_128 * DY);
  localparam logic [SP_POS_W-1:0] SP_HALF = SP_POS_W'(DX_1_64 * DY);
  localparam logic [S0_ADDR_W-1:0] S0_WORD_LAST = S0_ADDR_W'(S0_WORDS - 1);
  localparam logic [S0_POS_W-1:0] S0_LAST = S0_POS_W'(S0_BITS - 1);

  typedef struct packed {
    cell_class_e cls;
    logic        sign;
    span_t       span;
    logic        last;
  } class_entry_t;

  // ---------------------------------------------------------------------------
  // Symbol request
  // ---------------------------------------------------------------------------
  logic                busy;
  logic                accept;
  logic [         1:0] lmod;
  logic                gi128;
  logic                rc_enable;
  logic [SP_POS_W-1:0] req_shift;
  logic [  S0_POS_W:0] s0_first_raw;
  logic [S0_POS_W-1:0] s0_first;

  assign cls_bus.req_ready = table_ready && !busy;
  assign accept = cls_bus.req_valid && cls_bus.req_ready;

  // S0 bit read for the first span carrier. The walk wraps to the top of S0
  // only to keep the word stream continuous, and those bits are masked below.
  assign req_shift    = cls_bus.req_gi128 ? SP_POS_W'(cls_bus.req_lmod) * SP_POS_W'(DX_1_128) :
      SP_POS_W'(cls_bus.req_lmod) * SP_POS_W'(DX_1_64);
  assign s0_first_raw = {1'b0, origin_mod_s0} - (S0_POS_W + 1)'(req_shift);
  assign s0_first     = s0_first_raw[S0_POS_W] ? S0_POS_W'(s0_first_raw + (S0_POS_W + 1)'(S0_BITS)) :
      s0_first_raw[S0_POS_W-1:0];

  // ---------------------------------------------------------------------------
  // Carrier walk
  // ---------------------------------------------------------------------------
  span_t                     span;
  carrier_t                  carrier;
  logic     [ KL1_POS_W-1:0] kl1_position;
  logic     [  S0_POS_W-1:0] s0_position;
  logic     [  SP_POS_W-1:0] mod_96;
  logic     [STEP_POS_W-1:0] phase_6;
  logic     [  RK_IDX_W-1:0] rk_index;
  logic     [ BIT_POS_W-1:0] bit_ptr;
  logic                      advance;
  logic                      span_last;
  logic                      word_ready;
  logic     [   COUNT_W-1:0] class_count;
  logic     [   COUNT_W-1:0] word_count;

  assign span_last  = (span == SPAN_LAST);
  assign word_ready = !rc_enable || (word_count != '0);
  assign advance    = busy && (class_count < COUNT_W'(CLS_DEPTH)) && word_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      lmod         <= '0;
      gi128        <= 1'b0;
      rc_enable    <= 1'b0;
      span         <= '0;
      carrier      <= '0;
      kl1_position <= '0;
      s0_position  <= '0;
      mod_96       <= '0;
      phase_6      <= '0;
      rk_index     <= '0;
      bit_ptr      <= '0;
    end else if (accept) begin
      busy         <= 1'b1;
      lmod         <= cls_bus.req_lmod;
      gi128        <= cls_bus.req_gi128;
      rc_enable    <= cls_bus.req_rc_enable;
      span         <= '0;
      carrier      <= span_origin;
      kl1_position <= origin_mod_kl1;
      s0_position  <= origin_mod_s0;
      mod_96       <= origin_mod_96;
      phase_6      <= origin_mod_6;
      rk_index     <= '0;
      bit_ptr      <= s0_first[BIT_POS_W-1:0];
    end else if (advance) begin
      busy         <= !span_last;
      span         <= span + 1'b1;
      carrier      <= carrier + 1'b1;
      kl1_position <= (kl1_position == KL1_LAST) ? '0 : kl1_position + 1'b1;
      s0_position  <= (s0_position == S0_LAST) ? '0 : s0_position + 1'b1;
      mod_96       <= (mod_96 == SP_PERIOD - 1'b1) ? '0 : mod_96 + 1'b1;
      bit_ptr      <= bit_ptr + 1'b1;
      if (phase_6 == STEP_POS_W'(PILOT_STEP - 1)) begin
        phase_6  <= '0;
        rk_index <= rk_index + 1'b1;
      end else begin
        phase_6 <= phase_6 + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S0 prefetch
  // ---------------------------------------------------------------------------
  logic [  S0_ADDR_W-1:0] word_addr;
  logic [WORD_LEFT_W-1:0] words_left;
  logic [    COUNT_W-1:0] in_flight;
  logic [     WORD_W-1:0] word_fifo    [WORD_DEPTH];
  logic [ WORD_PTR_W-1:0] word_wr;
  logic [ WORD_PTR_W-1:0] word_rd;
  logic                   word_pop;
  logic                   granted;
  logic [WORD_LEFT_W-1:0] words_needed;

  // Words holding the span's SPAN_CELLS entries from the first bit on
  assign words_needed = WORD_LEFT_W'(((SPAN_W + 1)'(s0_first[BIT_POS_W-1:0]) + (SPAN_W + 1)'(SPAN_CELLS - 1)) >> BIT_POS_W) + 1'b1;

  // The request condition only grows while it waits, so req holds until gnt.
  assign s0.req = (words_left != '0) && (word_count + in_flight < COUNT_W'(WORD_DEPTH));
  assign s0.addr = word_addr;
  assign granted = s0.req && s0.gnt;
  assign word_pop = advance && rc_enable && ((bit_ptr == '1) || span_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_addr  <= '0;
      words_left <= '0;
      in_flight  <= '0;
      word_count <= '0;
      word_wr    <= '0;
      word_rd    <= '0;
    end else begin
      if (accept) begin
        word_addr  <= s0_first[S0_POS_W-1:BIT_POS_W];
        words_left <= cls_bus.req_rc_enable ? words_needed : '0;
      end else if (granted) begin
        word_addr  <= (word_addr == S0_WORD_LAST) ? '0 : word_addr + 1'b1;
        words_left <= words_left - 1'b1;
      end
      in_flight  <= in_flight + COUNT_W'(granted) - COUNT_W'(s0.rsp_valid);
      word_count <= word_count + COUNT_W'(s0.rsp_valid) - COUNT_W'(word_pop);
      if (s0.rsp_valid) begin
        word_wr <= word_wr + 1'b1;
      end
      if (word_pop) begin
        word_rd <= word_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s0.rsp_valid) begin
      word_fifo[word_wr] <= s0.rsp_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------
  logic                        is_margin;
  logic                        is_null;
  logic                        is_edge;
  logic                        is_cp;
  logic                        is_sp;
  logic                        is_reserved;
  logic                        s0_below;
  logic         [SP_POS_W-1:0] sp_position;
  logic         [SP_POS_W-1:0] sp_target;
  class_entry_t                entry;

  cpd_pilot_span u_span (
      .carrier     (carrier),
      .kl1_position(kl1_position),
      .kmin        (kmin),
      .kmax        (kmax),
      .notch       (notch),
      .is_null     (is_null),
      .is_edge     (is_edge),
      .is_cp       (is_cp)
  );

  assign is_margin = (span < WINDOW_FIRST) || (span > WINDOW_LAST);
  assign sp_position = (gi128 || mod_96 < SP_HALF) ? mod_96 : mod_96 - SP_HALF;
  assign sp_target   = gi128 ? SP_POS_W'(lmod) * SP_POS_W'(DX_1_128) : SP_POS_W'(lmod) * SP_POS_W'(DX_1_64);
  assign is_sp = (sp_position == sp_target);

  // (21.49) has no S0 entry below 0, so k mod 27264 < Dx*lmod is never reserved
  assign s0_below = (s0_position < S0_POS_W'(sp_target));
  assign is_reserved = rc_enable && !s0_below && word_fifo[word_rd][bit_ptr];

  always_comb begin
    entry.span = span;
    entry.last = span_last;
    entry.sign = 1'b0;
    // A margin cell stays CLS_MARGIN for the formatter but carries r_k at pilot
    // positions, where the estimator still uses it
    if (is_margin) begin
      entry.cls  = CLS_MARGIN;
      entry.sign = !is_null && (is_edge || is_cp || is_sp) && rk[rk_index];
    end else if (is_null) begin
      entry.cls = CLS_NULL;
    end else if (is_edge) begin
      entry.cls  = CLS_EDGE;
      entry.sign = rk[rk_index];
    end else if (is_cp) begin
      entry.cls  = CLS_CP;
      entry.sign = rk[rk_index];
    end else if (is_sp) begin
      entry.cls  = CLS_SP;
      entry.sign = rk[rk_index];
    end else if (is_reserved) begin
      entry.cls = CLS_RESERVED;
    end else begin
      entry.cls = CLS_DATA;
    end
  end

  // ---------------------------------------------------------------------------
  // Class FIFO
  // ---------------------------------------------------------------------------
  class_entry_t                 class_fifo[CLS_DEPTH];
  class_entry_t                 head;
  logic         [CLS_PTR_W-1:0] class_wr;
  logic         [CLS_PTR_W-1:0] class_rd;
  logic                         class_pop;

  assign class_pop = cls_bus.valid && cls_bus.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_count <= '0;
      class_wr    <= '0;
      class_rd    <= '0;
    end else begin
      class_count <= class_count + COUNT_W'(advance) - COUNT_W'(class_pop);
      if (advance) begin
        class_wr <= class_wr + 1'b1;
      end
      if (class_pop) begin
        class_rd <= class_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      class_fifo[class_wr] <= entry;
    end
  end

  assign head          = class_fifo[class_rd];
  assign cls_bus.valid = (class_count != '0);
  assign cls_bus.cls   = head.cls;
  assign cls_bus.sign  = head.sign;
  assign cls_bus.span  = head.span;
  assign cls_bus.last  = head.last;

endmodule
