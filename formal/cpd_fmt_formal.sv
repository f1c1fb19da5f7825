// =============================================================================
// cpd_fmt_formal.sv : proof harness for the cell formatter
// =============================================================================

module cpd_fmt_formal
  import cpd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       dp_rst_n,
    input  logic                       cells_valid,
    input  out_sample_t                cells_i,
    input  out_sample_t                cells_q,
    input  logic        [WEIGHT_W-1:0] cells_weight,
    input  logic                       cells_erased,
    input  cell_class_e                cells_cls,
    input  span_t                      cells_span,
    input  logic                       cells_first,
    input  logic                       cells_last,
    input  sym_desc_t                  cells_desc,
    input  carrier_t                   window_start,
    input  logic                       m_axis_tready,
    output logic                       m_axis_tvalid,
    output logic        [        31:0] m_axis_tdata,
    output logic        [        47:0] m_axis_tuser,
    output logic                       m_axis_tlast
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned OCC_W = 14;
  localparam int unsigned OCC_MAX = 4096 + 4 + 1;
  localparam span_t WINDOW_FIRST = SPAN_W'(SPAN_MARGIN);
  localparam span_t WINDOW_LAST = SPAN_W'(SPAN_MARGIN + KL1 - 1);
  localparam span_t SPAN_END = SPAN_W'(SPAN_CELLS - 1);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_eqc_if cells ();

  always_comb begin
    cfg_bus.cfg              = '0;
    cfg_bus.cfg.window_start = window_start;
  end

  assign cells.valid  = cells_valid;
  assign cells.i      = cells_i;
  assign cells.q      = cells_q;
  assign cells.weight = cells_weight;
  assign cells.erased = cells_erased;
  assign cells.cls    = cells_cls;
  assign cells.span   = cells_span;
  assign cells.first  = cells_first;
  assign cells.last   = cells_last;
  assign cells.desc   = cells_desc;

  cpd_fmt u_fmt (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .cfg_bus      (cfg_bus),
      .cells        (cells),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // ---------------------------------------------------------------------------
  // Start and history
  // ---------------------------------------------------------------------------

  // The solver starts this flag at zero, which puts the first clock in reset.
  // It is the only initial value the proofs rely on.
  logic            started = 1'b0;
  logic            rst_q;
  logic            dp_rst_q;
  logic            stalled_q;
  logic     [31:0] tdata_q;
  logic     [47:0] tuser_q;
  logic            tlast_q;
  carrier_t        window_start_q;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    rst_q          <= rst_n;
    dp_rst_q       <= dp_rst_n;
    stalled_q      <= m_axis_tvalid && !m_axis_tready;
    tdata_q        <= m_axis_tdata;
    tuser_q        <= m_axis_tuser;
    tlast_q        <= m_axis_tlast;
    window_start_q <= window_start;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic live;
  logic in_fire;
  logic in_symbol;

  assign live    = rst_n && dp_rst_n;
  assign in_fire = cells_valid && cells.ready;

  always_ff @(posedge clk) begin
    if (!live) begin
      in_symbol <= 1'b0;
    end else if (in_fire) begin
      in_symbol <= !cells_last;
    end
  end

  m_start_in_reset :
  assume property (@(posedge clk) started || !rst_n);

  m_dp_reset_with_hard :
  assume property (@(posedge clk) rst_n || !dp_rst_n);

  m_span_flags :
  assume property (@(posedge clk)
    !cells_valid || (cells_span < SPAN_W'(SPAN_CELLS)
      && cells_first == (cells_span == '0) && cells_last == (cells_span == SPAN_END)));

  m_framed :
  assume property (@(posedge clk) !cells_valid || cells_first == !in_symbol);

  m_static_window :
  assume property (@(posedge clk)
    !(started && dp_rst_q && dp_rst_n) || window_start == window_start_q);

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  a_beat_held :
  assert property (@(posedge clk)
    !(started && rst_q && rst_n && stalled_q) || (m_axis_tvalid && m_axis_tdata == tdata_q
      && m_axis_tuser == tuser_q && m_axis_tlast == tlast_q));

  a_idle_in_reset :
  assert property (@(posedge clk)
    !(started && rst_q && rst_n && !dp_rst_q && !stalled_q) || !m_axis_tvalid);

  a_user_pad :
  assert property (@(posedge clk) !(rst_n && m_axis_tvalid) || m_axis_tuser[47:45] == '0);

`ifdef CPD_FMT_ORDER
  // ---------------------------------------------------------------------------
  // Reference selection of kept cells
  // ---------------------------------------------------------------------------
  logic     symbol_preamble;
  seq_t     symbol_seq;
  logic     cell_preamble;
  seq_t     cell_seq;
  logic     kept;
  carrier_t cell_carrier;

  assign cell_preamble = cells_first ? cells_desc.preamble : symbol_preamble;
  assign cell_seq = cells_first ? cells_desc.seq : symbol_seq;
  assign kept = in_fire && (cell_preamble ? (cells_span >= WINDOW_FIRST && cells_span <= WINDOW_LAST)
      : (cells_cls == CLS_DATA));
  assign cell_carrier = window_start - CARRIER_W'(SPAN_MARGIN) + CARRIER_W'(cells_span);

  always_ff @(posedge clk) begin
    if (!live) begin
      symbol_preamble <= 1'b0;
      symbol_seq      <= '0;
    end else if (in_fire) begin
      symbol_preamble <= cell_preamble;
      symbol_seq      <= cell_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  // A beat still presented when the datapath reset starts is stale. It leaves
  // when taken but belongs to no cell counted since the reset.
  logic             stale;
  logic             out_fire;
  logic             fresh_fire;
  logic [OCC_W-1:0] occupancy;

  assign out_fire   = m_axis_tvalid && m_axis_tready;
  assign fresh_fire = out_fire && !stale && dp_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || out_fire) begin
      stale <= 1'b0;
    end else if (!dp_rst_n && m_axis_tvalid) begin
      stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCC_W'(kept) - OCC_W'(fresh_fire);
    end
  end

  a_beat_has_cell :
  assert property (@(posedge clk) !(started && fresh_fire) || occupancy != '0);

  a_occupancy_bound :
  assert property (@(posedge clk) !started || occupancy <= OCC_W'(OCC_MAX));

  // ---------------------------------------------------------------------------
  // Tracked cell
  // ---------------------------------------------------------------------------

  // The tracked cell is the one whose TDATA equals tag. Its data is unique in
  // its reset epoch, and its first RAM write lands on the watched word of the
  // RAM model, so every cell position and RAM address is covered.
  logic     [        31:0] tag;
  logic                    tag_seen;
  logic                    tag_hit;
  logic                    tracked;
  logic                    written;
  logic     [   OCC_W-1:0] ahead;
  logic     [WEIGHT_W-1:0] tracked_weight;
  span_t                   tracked_span;
  carrier_t                tracked_carrier;
  logic                    tracked_preamble;
  seq_t                    tracked_seq;
  logic                    last_known;
  logic                    last_expected;
  logic     [        47:0] user_expected;
  logic                    tracked_out;

  always_ff @(posedge clk) begin
    tag <= tag;
  end

  assign tag_hit = in_fire && {cells_q, cells_i} == tag;
  assign tracked_out = started && tracked && fresh_fire && ahead == '0;

  m_tag_unique :
  assume property (@(posedge clk) !(tag_hit && tag_seen));

  always_ff @(posedge clk) begin
    if (!live) begin
      tag_seen <= 1'b0;
    end else if (tag_hit) begin
      tag_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      tracked       <= 1'b0;
      ahead         <= '0;
      last_known    <= 1'b0;
      last_expected <= 1'b0;
    end else if (tag_hit && kept) begin
      tracked          <= 1'b1;
      ahead            <= occupancy - OCC_W'(fresh_fire);
      last_known       <= cells_last;
      last_expected    <= cells_last;
      tracked_weight   <= cells_weight;
      tracked_carrier  <= cell_carrier;
      tracked_preamble <= cell_preamble;
      tracked_seq      <= cell_seq;
      tracked_span     <= cells_span;
    end else begin
      if (tracked && fresh_fire) begin
        if (ahead == '0) begin
          tracked <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
      if (tracked && !last_known && kept) begin
        last_known    <= 1'b1;
        last_expected <= 1'b0;
      end else if (tracked && !last_known && in_fire && cells_last) begin
        last_known    <= 1'b1;
        last_expected <= 1'b1;
      end
    end
  end

  assign user_expected = {3'b000, tracked_preamble, tracked_seq, tracked_carrier, tracked_weight};

  a_tracked_data :
  assert property (@(posedge clk) !tracked_out || m_axis_tdata == tag);

  a_tracked_last :
  assert property (@(posedge clk) !tracked_out || (last_known && m_axis_tlast == last_expected));

  a_tracked_carrier :
  assert property (@(posedge clk)
    !tracked_out || m_axis_tuser[WEIGHT_W+:CARRIER_W] == user_expected[WEIGHT_W+:CARRIER_W]);

  a_tracked_weight :
  assert property (@(posedge clk)
    !tracked_out || m_axis_tuser[WEIGHT_W-1:0] == user_expected[WEIGHT_W-1:0]);

`ifdef CPD_FORMAL_RAM_MODEL
  // ---------------------------------------------------------------------------
  // RAM model coupling
  // ---------------------------------------------------------------------------
  logic       tracked_write;
  logic [1:0] bank_hit;

  assign bank_hit[0] = u_fmt.g_bank[0].u_ram.en && u_fmt.g_bank[0].u_ram.we
      && u_fmt.g_bank[0].u_ram.wdata[31:0] == tag;
  assign bank_hit[1] = u_fmt.g_bank[1].u_ram.en && u_fmt.g_bank[1].u_ram.we
      && u_fmt.g_bank[1].u_ram.wdata[31:0] == tag;
  assign tracked_write = tracked && !written && (bank_hit != '0);

  always_ff @(posedge clk) begin
    if (!live || tracked_out) begin
      written <= 1'b0;
    end else if (tracked_write) begin
      written <= 1'b1;
    end
  end

  m_watch_bank0 :
  assume property (@(posedge clk)
    !(tracked_write && bank_hit[0]) || u_fmt.g_bank[0].u_ram.addr == u_fmt.g_bank[0].u_ram.watch_addr);

  m_watch_bank1 :
  assume property (@(posedge clk)
    !(tracked_write && bank_hit[1]) || u_fmt.g_bank[1].u_ram.addr == u_fmt.g_bank[1].u_ram.watch_addr);

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------

  // Beats ahead of the tracked cell are counted from the output register
  // through the read-out FIFO, the read in flight and the RAM to the hand.
  localparam int unsigned ENTRY_W = 1 + SPAN_W + WEIGHT_W + 32;

  logic               fresh_valid;
  logic [  OCC_W-1:0] after_axis;
  logic [  OCC_W-1:0] after_pf;
  logic [  OCC_W-1:0] after_read;
  logic [       11:0] ram_index;
  logic [        1:0] pf_index;
  logic               in_axis;
  logic               in_pf;
  logic               in_read;
  logic               in_ram;
  logic               in_hand;
  logic [ENTRY_W-1:0] entry_expected;
  logic [ENTRY_W-1:0] hand_expected;
  logic [ENTRY_W-1:0] read_word;
  logic [ENTRY_W-1:0] watch_word;
  logic [       10:0] watch_addr;
  logic [       80:0] pf_word;
  logic [       11:0] ptr_gap;

  assign fresh_valid = m_axis_tvalid && !stale;
  assign after_axis = ahead - OCC_W'(fresh_valid);
  assign after_pf = after_axis - OCC_W'(u_fmt.pf_count);
  assign after_read = after_pf - OCC_W'(u_fmt.read_pending);
  assign pf_index = u_fmt.pf_rd + after_axis[1:0];
  assign ram_index = u_fmt.read_ptr + after_read[11:0];
  assign ptr_gap = u_fmt.write_ptr - u_fmt.read_ptr;

  assign in_axis = tracked && fresh_valid && ahead == '0;
  assign in_pf = tracked && !in_axis && after_axis < OCC_W'(u_fmt.pf_count);
  assign in_read = tracked && !in_axis && !in_pf && u_fmt.read_pending && after_pf == '0;
  assign in_ram = tracked && !in_axis && !in_pf && !in_read && after_read < OCC_W'(u_fmt.level);
  assign in_hand = tracked && !in_axis && !in_pf && !in_read && !in_ram;

  assign entry_expected = {last_expected, tracked_span, tracked_weight, tag};
  assign hand_expected = {last_known, tracked_span, tracked_weight, tag};
  assign read_word = u_fmt.read_bank ? u_fmt.g_bank[1].u_ram.rdata[ENTRY_W-1:0]
      : u_fmt.g_bank[0].u_ram.rdata[ENTRY_W-1:0];
  assign watch_word = ram_index[0] ? u_fmt.g_bank[1].u_ram.watch_word[ENTRY_W-1:0]
      : u_fmt.g_bank[0].u_ram.watch_word[ENTRY_W-1:0];
  assign watch_addr = ram_index[0] ? u_fmt.g_bank[1].u_ram.watch_addr
      : u_fmt.g_bank[0].u_ram.watch_addr;
  assign pf_word = u_fmt.pf_fifo[pf_index];

  l_occupancy :
  assert property (@(posedge clk)
    !started || occupancy == OCC_W'(u_fmt.level) + OCC_W'(u_fmt.hand_valid)
      + OCC_W'(u_fmt.read_pending) + OCC_W'(u_fmt.pf_count) + OCC_W'(fresh_valid));

  l_pointers :
  assert property (@(posedge clk)
    !started || (u_fmt.level <= 13'd4096 && u_fmt.level[11:0] == ptr_gap
      && 32'(u_fmt.level) + 32'(u_fmt.hand_valid) <= 32'd4096));

  l_read_fifo :
  assert property (@(posedge clk)
    !started || (32'(u_fmt.pf_count) + 32'(u_fmt.read_pending) <= 32'd4
      && u_fmt.pf_count[1:0] == 2'(u_fmt.pf_wr - u_fmt.pf_rd)));

  l_hand :
  assert property (@(posedge clk)
    !started || ((!u_fmt.hand_closed || u_fmt.hand_valid)
      && (!u_fmt.hand_valid || u_fmt.hand_closed || in_symbol)
      && (!u_fmt.hand_valid || u_fmt.hand.last == u_fmt.hand_closed)));

  l_symbol :
  assert property (@(posedge clk)
    !started || (u_fmt.symbol_preamble == symbol_preamble && u_fmt.symbol_seq == symbol_seq));

  l_stale :
  assert property (@(posedge clk) !(started && stale) || m_axis_tvalid);

  l_carrier :
  assert property (@(posedge clk)
    !(started && live && tracked)
      || tracked_carrier == window_start - CARRIER_W'(SPAN_MARGIN) + CARRIER_W'(tracked_span));

  for (genvar k = 0; k < 4; k++) begin : g_pad
    logic [ 1:0] index;
    logic [80:0] word;

    assign index = u_fmt.pf_rd + 2'(k);
    assign word  = u_fmt.pf_fifo[index];

    l_pad :
    assert property (@(posedge clk) !(started && 3'(k) < u_fmt.pf_count) || word[48:46] == '0);
  end

  l_written :
  assert property (@(posedge clk) !(started && written) || tracked);

  l_tracked :
  assert property (@(posedge clk)
    !(started && tracked) || (tag_seen && ahead < occupancy && (last_known || !last_expected)));

  l_in_axis :
  assert property (@(posedge clk)
    !(started && in_axis) || (last_known && m_axis_tdata == tag && m_axis_tlast == last_expected
      && m_axis_tuser[CARRIER_W+WEIGHT_W-1:0] == user_expected[CARRIER_W+WEIGHT_W-1:0]));

  l_in_pf :
  assert property (@(posedge clk)
    !(started && in_pf) || (last_known && pf_word[80:49] == tag && pf_word[0] == last_expected
      && pf_word[CARRIER_W+WEIGHT_W:1] == user_expected[CARRIER_W+WEIGHT_W-1:0]));

  l_in_read :
  assert property (@(posedge clk)
    !(started && in_read) || (last_known && read_word == entry_expected));

  l_in_ram :
  assert property (@(posedge clk)
    !(started && in_ram) || (written && last_known && watch_word == entry_expected
      && watch_addr == ram_index[11:1]));

  l_in_hand :
  assert property (@(posedge clk)
    !(started && in_hand) || (!written && u_fmt.hand_valid && ahead + 1'b1 == occupancy
      && u_fmt.hand == hand_expected && u_fmt.hand_closed == last_known));
`else
  // ---------------------------------------------------------------------------
  // Symbol tags, checked with the full RAM
  // ---------------------------------------------------------------------------
  assign written = 1'b0;

  // Narrow the payload so that the unrolled RAM stays small. The data only
  // needs to single out the tracked cell, and four bits of sequence number
  // tell apart more symbols than the tag FIFO holds.
  m_narrow :
  assume property (@(posedge clk)
    cells_q == '0 && cells_i[15:1] == '0 && cells_weight == '0 && cells_desc.seq[15:4] == '0);

  a_tracked_tag :
  assert property (@(posedge clk)
    !tracked_out || m_axis_tuser[47:CARRIER_W+WEIGHT_W] == user_expected[47:CARRIER_W+WEIGHT_W]);
`endif
`endif

endmodule
