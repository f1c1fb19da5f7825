// =============================================================================
// cpd_pilot_chk.sv : pilot generator stream and prefetch invariants
// =============================================================================

module cpd_pilot_chk
  import cpd_pkg::*;
#(
    parameter int unsigned WORD_DEPTH  = 4,
    parameter int unsigned CLASS_DEPTH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    table_ready,
    // class streams, arrive then emit
    input logic  [1:0]             req_valid,
    input logic  [1:0]             req_ready,
    input logic  [1:0]             valid,
    input logic  [1:0]             ready,
    input logic  [1:0][       2:0] cls,
    input logic  [1:0]             sign,
    input logic  [1:0][SPAN_W-1:0] span,
    input logic  [1:0]             last,
    // class FIFOs
    input logic  [1:0][       2:0] class_count,
    input logic  [1:0]             class_push,
    input logic  [1:0]             class_pop,
    // S0 ports and prefetch
    input logic  [1:0]             s0_req,
    input logic  [1:0]             s0_gnt,
    input logic  [1:0][       9:0] s0_addr,
    input logic  [1:0][       2:0] word_count,
    input logic  [1:0][       2:0] in_flight,
    // continual-pilot list
    input logic                    list_valid,
    input logic                    list_ready,
    input span_t                   list_span,
    input logic                    list_sign,
    input logic                    list_last,
    input logic                    list_empty
);

  // The unit reset is driven from a register, which holds a random value until
  // the first clock edge. The checks therefore wait for a clock of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam span_t SPAN_LAST = span_t'(SPAN_CELLS - 1);
  localparam span_t WINDOW_FIRST = span_t'(SPAN_MARGIN);
  localparam span_t WINDOW_LAST = span_t'(SPAN_MARGIN + KL1 - 1);

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  a_ready_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_ready |=> table_ready)
  else $error("cpd_pilot_chk: table ready withdrawn");

  for (genvar n = 0; n < 2; n++) begin : g_stream
    span_t expected_span;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expected_span <= '0;
      end else if (valid[n] && ready[n]) begin
        expected_span <= last[n] ? '0 : span[n] + 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // Class stream
    // -------------------------------------------------------------------------
    a_request_waits :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !table_ready |-> !req_ready[n])
    else $error("cpd_pilot_chk: request accepted before the table was ready");

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      req_valid[n] && !req_ready[n] |=> req_valid[n])
    else $error("cpd_pilot_chk: request withdrawn before it was accepted");

    a_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[n] && !ready[n] |=> valid[n] && $stable(
        cls[n]
    ) && $stable(
        sign[n]
    ) && $stable(
        span[n]
    ) && $stable(
        last[n]
    ))
    else $error("cpd_pilot_chk: class entry changed before it was taken");

    a_span_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) valid[n] |-> span[n] == expected_span)
    else $error("cpd_pilot_chk: class entries out of span order");

    a_last_at_end :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[n] |-> last[n] == (span[n] == SPAN_LAST))
    else $error("cpd_pilot_chk: last flag off the span end");

    a_class_legal :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[n] |-> cls[n] != 3'(CLS_SPARE) &&
                   ((cls[n] == 3'(CLS_MARGIN)) == ((span[n] < WINDOW_FIRST) || (span[n] > WINDOW_LAST))))
    else $error("cpd_pilot_chk: illegal class or margin out of place");

    a_sign_on_pilots :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[n] && sign[n] |->
      cls[n] inside {3'(CLS_MARGIN), 3'(CLS_EDGE), 3'(CLS_CP), 3'(CLS_SP)})
    else $error("cpd_pilot_chk: sign set on a cell that is not a pilot");

    // -------------------------------------------------------------------------
    // Class FIFO
    // -------------------------------------------------------------------------
    a_class_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(class_count[n]) <= CLASS_DEPTH)
    else $error("cpd_pilot_chk: class FIFO count above its depth");

    a_class_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      class_push[n] && !class_pop[n] |-> 32'(class_count[n]) < CLASS_DEPTH)
    else $error("cpd_pilot_chk: class FIFO written while full");

    a_class_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) class_pop[n] |-> class_count[n] != '0)
    else $error("cpd_pilot_chk: class FIFO popped while empty");

    a_class_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) valid[n] == (class_count[n] != '0))
    else $error("cpd_pilot_chk: class stream valid disagrees with the FIFO count");

    c_class_full :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(class_count[n]) == CLASS_DEPTH);

    // -------------------------------------------------------------------------
    // S0 reads
    // -------------------------------------------------------------------------
    a_s0_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s0_req[n] && !s0_gnt[n] |=> s0_req[n] && $stable(
        s0_addr[n]
    ))
    else $error("cpd_pilot_chk: S0 request changed before the grant");

    a_s0_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s0_req[n] |-> s0_addr[n] < 10'(S0_WORDS))
    else $error("cpd_pilot_chk: S0 word address out of range");

    a_prefetch_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(word_count[n]) + 32'(in_flight[n]) <= WORD_DEPTH)
    else $error("cpd_pilot_chk: S0 prefetch beyond its FIFO");

    a_prefetch_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid[n] && ready[n] && last[n] |=> in_flight[n] == '0)
    else $error("cpd_pilot_chk: S0 read still in flight after the symbol");

    c_stall :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) valid[n] && !ready[n] ##1 ready[n]);
  end

  // ---------------------------------------------------------------------------
  // Continual-pilot list
  // ---------------------------------------------------------------------------
  span_t list_previous;
  logic  list_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_open     <= 1'b0;
      list_previous <= '0;
    end else if (list_valid && list_ready) begin
      list_open     <= !list_last;
      list_previous <= list_span;
    end
  end

  a_list_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    list_valid && !list_ready |=> list_valid && $stable(
      list_span
  ) && $stable(
      list_sign
  ) && $stable(
      list_last
  ) && $stable(
      list_empty
  ))
  else $error("cpd_pilot_chk: list entry changed before it was taken");

  a_list_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    list_valid && list_empty |-> list_last && !list_open)
  else $error("cpd_pilot_chk: empty flag without last or inside a pass");

  a_list_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    list_valid && !list_empty |-> list_span >= WINDOW_FIRST && list_span <= WINDOW_LAST)
  else $error("cpd_pilot_chk: listed pilot outside the window");

  a_list_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    list_valid && list_open |-> list_span > list_previous)
  else $error("cpd_pilot_chk: list not in ascending span order");

endmodule
