// =============================================================================
// cpd_fmt.sv : cell formatter with elastic buffer
// =============================================================================

module cpd_fmt
  import cpd_pkg::*;
#(
    localparam int unsigned DATA_W     = 2 * OUT_W,
    localparam int unsigned USER_PAD_W = 3,
    localparam int unsigned USER_W     = WEIGHT_W + CARRIER_W + SEQ_W + 1 + USER_PAD_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       dp_rst_n,
           cpd_cfg_if.fmt              cfg_bus,
           cpd_eqc_if.snk              cells,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic          [DATA_W-1:0] m_axis_tdata,
    output logic          [USER_W-1:0] m_axis_tuser,
    output logic                       m_axis_tlast
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DEPTH = 4096;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_W = $clog2(BANK_DEPTH);
  localparam int unsigned RAM_W = 64;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_CNT_W = TAG_PTR_W + 1;
  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_PTR_W = $clog2(PF_DEPTH);
  localparam int unsigned PF_CNT_W = PF_PTR_W + 1;

  localparam span_t WINDOW_FIRST = SPAN_W'(SPAN_MARGIN);
  localparam span_t WINDOW_LAST = SPAN_W'(SPAN_MARGIN + KL1 - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);
  localparam logic [LEVEL_W-1:0] LEVEL_HALF = LEVEL_W'(DEPTH / 2);

  typedef struct packed {
    logic                last;
    span_t               span;
    logic [WEIGHT_W-1:0] weight;
    out_sample_t         q;
    out_sample_t         i;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned USER_PREAMBLE_BIT = WEIGHT_W + CARRIER_W + SEQ_W;

  typedef struct packed {
    logic preamble;
    seq_t seq;
  } tag_t;

  typedef struct packed {
    logic [USER_PAD_W-1:0] pad;
    logic                  preamble;
    seq_t                  seq;
    carrier_t              carrier;
    logic [WEIGHT_W-1:0]   weight;
  } user_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    logic              last;
  } beat_t;

  logic live;

  assign live = rst_n && dp_rst_n;

  // ---------------------------------------------------------------------------
  // Input selection
  // ---------------------------------------------------------------------------
  logic                   in_fire;
  logic                   keep;
  logic                   first_kept;
  logic                   symbol_preamble;
  seq_t                   symbol_seq;
  logic                   symbol_kept;
  logic                   cell_preamble;
  seq_t                   cell_seq;
  logic                   in_window;
  entry_t                 cell_entry;

  // Hand and occupancy
  logic                   hand_valid;
  logic                   hand_closed;
  entry_t                 hand;
  logic                   write_en;
  logic   [  LEVEL_W-1:0] level;
  logic   [TAG_CNT_W-1:0] tag_count;

  assign cells.ready = live && (level + LEVEL_W'(hand_valid) < LEVEL_FULL) &&
      (tag_count < TAG_CNT_W'(TAG_DEPTH));
  assign in_fire = cells.valid && cells.ready;

  // The descriptor is valid with the first cell only
  assign cell_preamble = cells.first ? cells.desc.preamble : symbol_preamble;
  assign cell_seq = cells.first ? cells.desc.seq : symbol_seq;
  assign in_window = (cells.span >= WINDOW_FIRST) && (cells.span <= WINDOW_LAST);
  assign keep = in_fire && (cell_preamble ? in_window : (cells.cls == CLS_DATA));
  assign first_kept = keep && (cells.first || !symbol_kept);

  assign cell_entry.last = cells.last;
  assign cell_entry.span = cells.span;
  assign cell_entry.weight = cells.weight;
  assign cell_entry.q = cells.q;
  assign cell_entry.i = cells.i;

  always_ff @(posedge clk) begin
    if (!live) begin
      symbol_preamble <= 1'b0;
      symbol_seq      <= '0;
      symbol_kept     <= 1'b0;
    end else if (in_fire) begin
      symbol_preamble <= cell_preamble;
      symbol_seq      <= cell_seq;
      symbol_kept     <= !cells.last && (keep || (symbol_kept && !cells.first));
    end
  end

  // ---------------------------------------------------------------------------
  // Hand
  // ---------------------------------------------------------------------------

  // The youngest kept cell waits here until the next kept cell or the end of
  // its symbol shows whether it carries TLAST. A closed hand is written on the
  // following clock, so there is never more than one write per clock.
  assign write_en = hand_valid && (hand_closed || keep);

  always_ff @(posedge clk) begin
    if (!live) begin
      hand_valid  <= 1'b0;
      hand_closed <= 1'b0;
      hand        <= '0;
    end else if (keep) begin
      hand_valid  <= 1'b1;
      hand_closed <= cells.last;
      hand        <= cell_entry;
    end else if (write_en) begin
      hand_valid  <= 1'b0;
      hand_closed <= 1'b0;
    end else if (in_fire && cells.last && hand_valid) begin
      hand_closed <= 1'b1;
      hand.last   <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol tags
  // ---------------------------------------------------------------------------
  tag_t                 tag_fifo [TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_wr;
  logic [TAG_PTR_W-1:0] tag_rd;
  logic                 tag_pop;
  tag_t                 tag_head;

  always_ff @(posedge clk) begin
    if (!live) begin
      tag_count <= '0;
      tag_wr    <= '0;
      tag_rd    <= '0;
    end else begin
      tag_count <= tag_count + TAG_CNT_W'(first_kept) - TAG_CNT_W'(tag_pop);
      if (first_kept) begin
        tag_wr <= tag_wr + 1'b1;
      end
      if (tag_pop) begin
        tag_rd <= tag_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_kept) begin
      tag_fifo[tag_wr] <= '{preamble: cell_preamble, seq: cell_seq};
    end
  end

  assign tag_head = tag_fifo[tag_rd];

  // ---------------------------------------------------------------------------
  // Elastic buffer
  // ---------------------------------------------------------------------------
  logic   [   PTR_W-1:0] write_ptr;
  logic   [   PTR_W-1:0] read_ptr;
  logic                  read_issue;
  logic                  read_pending;
  logic                  read_bank;
  logic   [PF_CNT_W-1:0] pf_count;
  logic   [         1:0] bank_en;
  logic   [         1:0] bank_we;
  logic   [  BANK_W-1:0] bank_addr    [2];
  logic   [   RAM_W-1:0] bank_rdata   [2];
  logic   [   RAM_W-1:0] write_word;
  entry_t                read_entry;

  // Writes win a bank conflict, which leaves the two pointers on opposite
  // banks from then on while both keep moving.
  assign read_issue = (level != '0) && !(write_en && (write_ptr[0] == read_ptr[0])) &&
      (pf_count + PF_CNT_W'(read_pending) < PF_CNT_W'(PF_DEPTH));

  assign write_word = RAM_W'(hand);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_we[b]   = write_en && (write_ptr[0] == 1'(b));
      bank_en[b]   = bank_we[b] || (read_issue && (read_ptr[0] == 1'(b)));
      bank_addr[b] = bank_we[b] ? write_ptr[PTR_W-1:1] : read_ptr[PTR_W-1:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    cpd_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(write_word),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      level        <= '0;
      read_pending <= 1'b0;
      read_bank    <= 1'b0;
    end else begin
      level        <= level + LEVEL_W'(write_en) - LEVEL_W'(read_issue);
      read_pending <= read_issue;
      read_bank    <= read_ptr[0];
      if (write_en) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  assign read_entry = entry_t'(bank_rdata[read_bank][ENTRY_W-1:0]);
  assign tag_pop    = read_pending && read_entry.last;

  always_comb begin
    cfg_bus.fmt_status.level   = level;
    cfg_bus.fmt_status.fill_lo = (level < LEVEL_HALF);
  end

  // ---------------------------------------------------------------------------
  // Read-out FIFO
  // ---------------------------------------------------------------------------
  beat_t                   pf_fifo     [PF_DEPTH];
  logic     [PF_PTR_W-1:0] pf_wr;
  logic     [PF_PTR_W-1:0] pf_rd;
  beat_t                   pf_in;
  logic                    pf_pop;
  logic                    load_valid;
  logic                    load_ready;
  carrier_t                span_origin;

  assign span_origin = cfg_bus.cfg.window_start - CARRIER_W'(SPAN_MARGIN);

  assign pf_in.data = {read_entry.q, read_entry.i};
  assign pf_in.user = user_t'{
          pad: '0,
          preamble: tag_head.preamble,
          seq: tag_head.seq,
          carrier: span_origin + CARRIER_W'(read_entry.span),
          weight: read_entry.weight
      };
  assign pf_in.last = read_entry.last;

  assign load_valid = dp_rst_n && (pf_count != '0);
  assign pf_pop = load_valid && load_ready;

  always_ff @(posedge clk) begin
    if (!live) begin
      pf_count <= '0;
      pf_wr    <= '0;
      pf_rd    <= '0;
    end else begin
      pf_count <= pf_count + PF_CNT_W'(read_pending) - PF_CNT_W'(pf_pop);
      if (read_pending) begin
        pf_wr <= pf_wr + 1'b1;
      end
      if (pf_pop) begin
        pf_rd <= pf_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      pf_fifo[pf_wr] <= pf_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  cpd_fmt_axis #(
      .DATA_W(DATA_W),
      .USER_W(USER_W)
  ) u_axis (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_valid   (load_valid),
      .load_ready   (load_ready),
      .load_data    (pf_fifo[pf_rd].data),
      .load_user    (pf_fifo[pf_rd].user),
      .load_last    (pf_fifo[pf_rd].last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // ---------------------------------------------------------------------------
  // Symbol event
  // ---------------------------------------------------------------------------
  logic symbol_out;

  assign symbol_out = m_axis_tvalid && m_axis_tready && m_axis_tlast
      && !m_axis_tuser[USER_PREAMBLE_BIT];

  // Kept on the hard reset like the output register, so a held data symbol
  // end that is taken during the datapath reset is still counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus.fmt_events <= '0;
    end else begin
      cfg_bus.fmt_events            <= '0;
      cfg_bus.fmt_events[EV_SYMBOL] <= symbol_out;
    end
  end

endmodule
