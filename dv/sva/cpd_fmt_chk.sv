// =============================================================================
// cpd_fmt_chk.sv : cell formatter invariants
// =============================================================================

module cpd_fmt_chk
  import cpd_pkg::*;
#(
    parameter int unsigned DEPTH     = 4096,
    parameter int unsigned TAG_DEPTH = 8,
    parameter int unsigned PF_DEPTH  = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         dp_rst_n,
    // input
    input logic         cells_valid,
    input logic         cells_ready,
    input logic         cells_first,
    input logic         cells_last,
    input span_t        cells_span,
    input logic  [31:0] cells_data,
    input logic  [ 7:0] cells_weight,
    input logic  [ 2:0] cells_cls,
    input logic         desc_preamble,
    input seq_t         desc_seq,
    input logic  [19:0] window_start,
    // buffer
    input logic  [12:0] level,
    input logic         hand_valid,
    input logic         hand_closed,
    input logic         write_en,
    input logic  [11:0] write_ptr,
    input logic         read_issue,
    input logic  [11:0] read_ptr,
    input logic         read_pending,
    input logic  [ 3:0] tag_count,
    input logic         first_kept,
    input logic         tag_pop,
    input logic  [ 2:0] pf_count,
    input logic         pf_pop,
    // stream
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic  [31:0] m_axis_tdata,
    input logic  [47:0] m_axis_tuser,
    input logic         m_axis_tlast,
    // events
    input logic         symbol_event
);

  logic live;
  logic stalled;
  logic room;

  assign live    = rst_n && dp_rst_n;
  assign stalled = m_axis_tvalid && !m_axis_tready;
  assign room    = (32'(level) + 32'(hand_valid) < DEPTH) && (32'(tag_count) < TAG_DEPTH);

  // ---------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk) !dp_rst_n |-> !cells_ready)
  else $error("cpd_fmt_chk: cell accepted during the datapath reset");

  a_stall_only_full :
  assert property (@(posedge clk) disable iff (!live) cells_valid && !cells_ready |-> !room)
  else $error("cpd_fmt_chk: input stalled with room in the buffer");

  a_first_at_zero :
  assert property (@(posedge clk) disable iff (!live)
    cells_valid |-> (cells_first == (cells_span == '0)) &&
                    (cells_last == (cells_span == span_t'(SPAN_CELLS - 1))))
  else $error("cpd_fmt_chk: first or last flag off the span ends");

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  a_level_bound :
  assert property (@(posedge clk) disable iff (!live) 32'(level) + 32'(hand_valid) <= DEPTH)
  else $error("cpd_fmt_chk: buffer and hand above capacity");

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!live) read_issue |-> level != '0)
  else $error("cpd_fmt_chk: read from an empty buffer");

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!live) write_en |-> 32'(level) < DEPTH)
  else $error("cpd_fmt_chk: write to a full buffer");

  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!live)
    !(write_en && read_issue && (write_ptr[0] == read_ptr[0])))
  else $error("cpd_fmt_chk: read and write on one bank");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!live) level == {1'b0, 12'(write_ptr - read_ptr)} ||
                   (level == 13'(DEPTH) && write_ptr == read_ptr))
  else $error("cpd_fmt_chk: level disagrees with the pointers");

  a_closed_written :
  assert property (@(posedge clk) disable iff (!live) hand_closed |-> hand_valid && write_en)
  else $error("cpd_fmt_chk: closed hand not written on the next clock");

  // ---------------------------------------------------------------------------
  // Tags and read-out FIFO
  // ---------------------------------------------------------------------------
  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!live)
    first_kept |-> (32'(tag_count) < TAG_DEPTH) || tag_pop)
  else $error("cpd_fmt_chk: tag FIFO overflow");

  a_tag_present :
  assert property (@(posedge clk) disable iff (!live) read_pending |-> tag_count != '0)
  else $error("cpd_fmt_chk: cell read with no symbol tag");

  a_pf_bound :
  assert property (@(posedge clk) disable iff (!live) 32'(pf_count) + 32'(read_pending) <= PF_DEPTH)
  else $error("cpd_fmt_chk: read-out FIFO overflow");

  a_pf_pop :
  assert property (@(posedge clk) disable iff (!live) pf_pop |-> pf_count != '0)
  else $error("cpd_fmt_chk: read-out FIFO underflow");

  // ---------------------------------------------------------------------------
  // Output register, across the datapath reset
  // ---------------------------------------------------------------------------
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("cpd_fmt_chk: presented beat changed before TREADY");

  a_idle_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_rst_n && !stalled |=> !m_axis_tvalid)
  else $error("cpd_fmt_chk: new beat loaded during the datapath reset");

  a_symbol_event :
  assert property (@(posedge clk) disable iff (!rst_n) symbol_event == $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast && !m_axis_tuser[44]
  ))
  else $error("cpd_fmt_chk: symbol event not one clock after a data TLAST beat was taken");

  a_user_pad :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[47:45] == '0)
  else $error("cpd_fmt_chk: TUSER padding not zero");

  // ---------------------------------------------------------------------------
  // Cell order through the buffer
  // ---------------------------------------------------------------------------

  // Every kept cell is queued with the beat it must become. Its TLAST is known
  // once the next kept cell or the end of its symbol arrives. A beat presented
  // when the datapath reset starts is stale and is not compared.
  typedef struct packed {
    logic        known;
    logic [31:0] data;
    logic [47:0] user;
    logic        last;
  } expect_t;

  expect_t expected      [$];
  expect_t expected_head;
  logic    expected_any;
  logic    ref_preamble;
  seq_t    ref_seq;
  logic    ref_open;
  logic    cell_preamble;
  seq_t    cell_seq;
  logic    in_fire;
  logic    kept;
  logic    stale;
  logic    fresh_fire;

  assign in_fire = cells_valid && cells_ready;
  assign cell_preamble = cells_first ? desc_preamble : ref_preamble;
  assign cell_seq = cells_first ? desc_seq : ref_seq;
  assign kept = in_fire && (cell_preamble ? (cells_span >= span_t'(SPAN_MARGIN)
      && cells_span < span_t'(SPAN_MARGIN + KL1)) : (cells_cls == 3'(CLS_DATA)));
  assign fresh_fire = m_axis_tvalid && m_axis_tready && !stale && dp_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || (m_axis_tvalid && m_axis_tready)) begin
      stale <= 1'b0;
    end else if (!dp_rst_n && m_axis_tvalid) begin
      stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!live) begin
      expected.delete();
      ref_preamble <= 1'b0;
      ref_seq      <= '0;
      ref_open     <= 1'b0;
    end else begin
      if (fresh_fire && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (in_fire) begin
        ref_preamble <= cell_preamble;
        ref_seq      <= cell_seq;
        if (ref_open && expected.size() != 0 && (kept || cells_last)) begin
          expected[expected.size()-1].known = 1'b1;
          expected[expected.size()-1].last  = !kept;
        end
        if (kept) begin
          expected.push_back('{known: cells_last, data: cells_data,
                             user: {
                               3'b000,
                               cell_preamble,
                               cell_seq,
                               window_start - CARRIER_W'(SPAN_MARGIN) + CARRIER_W'(cells_span),
                               cells_weight
                             },
                             last: cells_last});
        end
        ref_open <= kept ? !cells_last : (ref_open && !cells_last);
      end
    end
  end

  always_comb begin
    expected_any  = expected.size() != 0;
    expected_head = expected_any ? expected[0] : '0;
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fresh_fire |-> expected_any && expected_head.known && m_axis_tdata == expected_head.data
                   && m_axis_tuser == expected_head.user && m_axis_tlast == expected_head.last)
  else $error("cpd_fmt_chk: beat lost, duplicated, reordered or changed in the buffer");

  c_full :
  cover property (@(posedge clk) disable iff (!live) cells_valid && !cells_ready);
  c_reset_held :
  cover property (@(posedge clk) stalled && !dp_rst_n);

endmodule
