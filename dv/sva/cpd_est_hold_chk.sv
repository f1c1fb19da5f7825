// =============================================================================
// cpd_est_hold_chk.sv : symbol timeline ownership, merge and order
// =============================================================================

module cpd_est_hold_chk
  import cpd_pkg::*;
  import cpd_est_hold_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // arriving cells and classes
    input logic                           cell_valid,
    input logic                           cell_ready,
    input logic                           cell_first,
    input logic                           cell_last,
    input span_t                          cell_span,
    input sym_desc_t                      cell_desc,
    input logic                           arrive_ready,
    input span_t                          arrive_span,
    input logic                           arrive_request,
    input logic                           emit_request,
    input logic                           arriving,
    // slots
    input logic        [ HOLD_SLOT_W-1:0] head,
    input logic        [HOLD_COUNT_W-1:0] held,
    input logic                           start_arrival,
    input logic        [ HOLD_SLOT_W-1:0] write_slot,
    // symbol buffer
    input logic                           buffer_read,
    input logic                           buffer_write,
    input logic                           run_emit,
    input logic        [ HOLD_ADDR_W-1:0] buffer_addr,
    // emitted cells
    input logic                           fifo_push,
    input logic                           fifo_pop,
    input logic        [             4:0] fifo_count,
    input span_t                          fifo_span,
    input span_t                          emit_span,
    // output
    input logic                           out_valid,
    input logic                           out_ready,
    input logic                           out_first,
    input logic                           out_last,
    input span_t                          out_span,
    input sym_desc_t                      out_desc,
    input fft_sample_t                    out_i,
    input fft_sample_t                    out_q,
    input logic                           out_two_d,
    input logic                           out_flushed
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_PTR_W = 3;

  // ---------------------------------------------------------------------------
  // Reset and joins
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cell_ready && !arrive_ready && !arrive_request &&
                                             !emit_request && !out_valid)
  else $error("timeline active in reset");

  a_arrive_join :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arriving && cell_valid && cell_ready |-> arrive_span == cell_span)
  else $error("arriving class span %0d does not match cell span %0d", arrive_span, cell_span);

  a_emit_join :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_pop |-> emit_span == fifo_span)
  else $error("emitted class span %0d does not match cell span %0d", emit_span, fifo_span);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    fifo_push |-> fifo_count < 5'(HOLD_FIFO_DEPTH) || fifo_pop)
  else $error("emitted cell FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_pop |-> fifo_count != '0)
  else $error("emitted cell FIFO underflow");

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  logic [HOLD_SLOT_W-1:0] write_distance;

  assign write_distance = (write_slot >= head) ? write_slot - head :
                          write_slot + HOLD_SLOT_W'(HOLD_SLOTS) - head;

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    held <= HOLD_COUNT_W'(HOLD_SLOTS) && head < HOLD_SLOT_W'(HOLD_SLOTS))
  else $error("slot state out of range, head %0d held %0d", head, held);

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    start_arrival |-> (held == HOLD_COUNT_W'(HOLD_SLOTS)) ? write_slot == head :
                      write_distance == HOLD_SLOT_W'(held))
  else $error("arriving symbol given held slot %0d, head %0d held %0d", write_slot, head, held);

  // A word of the emitted slot is written only after it has been read
  logic [HOLD_ADDR_W-1:0] read_addr;
  logic                   read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      read_addr <= '0;
    end else if (buffer_read) begin
      read_open <= 1'b1;
      read_addr <= buffer_addr;
    end else if (buffer_write) begin
      read_open <= 1'b0;
    end
  end

  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    buffer_write && run_emit |-> read_open && read_addr == buffer_addr)
  else $error("buffer word %0d overwritten before it was read", buffer_addr);

  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(buffer_read && buffer_write))
  else $error("buffer read and write in one clock");

  // ---------------------------------------------------------------------------
  // Output handshake and whole-symbol merge
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && !out_ready |=> out_valid && $stable(
      out_span
  ) && $stable(
      out_i
  ) && $stable(
      out_q
  ) && $stable(
      out_desc.seq
  ))
  else $error("output cell changed while stalled");

  logic  open;
  span_t last_span;
  seq_t  open_seq;
  logic  open_two_d;
  logic  open_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open         <= 1'b0;
      last_span    <= '0;
      open_seq     <= '0;
      open_two_d   <= 1'b0;
      open_flushed <= 1'b0;
    end else if (out_valid && out_ready) begin
      open         <= !out_last;
      last_span    <= out_span;
      open_seq     <= out_desc.seq;
      open_two_d   <= out_two_d;
      open_flushed <= out_flushed;
    end
  end

  a_merge_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && out_ready && out_first |-> !open && out_span == '0)
  else $error("symbol %0d starts inside symbol %0d", out_desc.seq, open_seq);

  a_merge_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && out_ready && !out_first |->
      open && out_span == last_span + 1'b1 && out_desc.seq == open_seq && out_two_d == open_two_d &&
      out_flushed == open_flushed)
  else $error("cell %0d of symbol %0d breaks symbol %0d", out_span, out_desc.seq, open_seq);

  a_merge_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid && out_last |-> out_span == span_t'(SPAN_CELLS - 1))
  else $error("last cell at span %0d", out_span);

  // ---------------------------------------------------------------------------
  // Data symbols leave once each, in arrival order
  // ---------------------------------------------------------------------------
  seq_t                   order       [ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_write;
  logic [ORDER_PTR_W-1:0] order_read;
  logic [  ORDER_PTR_W:0] order_count;
  logic                   data_in;
  logic                   data_out;

  assign data_in  = cell_valid && cell_ready && cell_first && !cell_desc.preamble;
  assign data_out = out_valid && out_ready && out_first && !out_desc.preamble;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      order_count <= '0;
    end else begin
      if (data_in) begin
        order[order_write] <= cell_desc.seq;
        order_write        <= order_write + 1'b1;
      end
      if (data_out) begin
        order_read <= order_read + 1'b1;
      end
      order_count <= order_count + (ORDER_PTR_W + 1)'(data_in) - (ORDER_PTR_W + 1)'(data_out);
    end
  end

  // A symbol passed through leaves in the clock it arrives
  seq_t expected_seq;

  assign expected_seq = (order_count == '0) ? cell_desc.seq : order[order_read];

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) data_out |-> order_count != '0 || data_in)
  else $error("data symbol %0d emitted that never arrived", out_desc.seq);

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) data_out |-> out_desc.seq == expected_seq)
  else $error("data symbol %0d emitted, %0d expected", out_desc.seq, expected_seq);

  // An arriving data symbol releases at most one held symbol, at a break too
  logic taking;
  logic released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taking   <= 1'b0;
      released <= 1'b0;
    end else begin
      if (data_in) begin
        taking   <= !cell_last;
        released <= data_out;
      end else begin
        if (cell_valid && cell_ready && cell_last) begin
          taking <= 1'b0;
        end
        if (data_out) begin
          released <= 1'b1;
        end
      end
    end
  end

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) taking && data_out |-> !released)
  else $error("second data symbol %0d emitted while one symbol arrives", out_desc.seq);

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_count <= (ORDER_PTR_W + 1)'(HOLD_SLOTS + 2))
  else $error("%0d data symbols in the timeline", order_count);

endmodule
