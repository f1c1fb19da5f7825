// =============================================================================
// cpd_est_terms_chk.sv : hold-term table and queue of arrived symbols
// =============================================================================

module cpd_est_terms_chk
  import cpd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            arrive,
    input logic                            arrive_match,
    input seq_t                            arrive_seq,
    input logic                            arrive_found,
    input seq_t                            found_seq,
    input logic                            term_valid,
    input seq_t                            term_seq,
    input logic                            start,
    input seq_t                            start_seq,
    input logic        [              2:0] count,
    input seq_t                            head_seq,
    // zone near 0 Hz of a written entry, against its inequality
    input carrier_t                        entry_carrier,
    input logic signed [DC_DISTANCE_W-1:0] entry_distance,
    input logic        [    DC_ZONE_W-1:0] entry_zone,
    input logic                            zone_near,
    input span_t                           zone_first,
    input span_t                           zone_last,
    input carrier_t                        first_carrier
);

  localparam logic [2:0] QUEUE = 3'd4;

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arrive && !start |-> count < QUEUE)
  else $error("hold-term queue overflow at data symbol %0d", arrive_seq);

  // Every data symbol that starts arrived before, in the same order
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    start |-> count != '0 && head_seq == start_seq)
  else $error("data symbol %0d starts without its queued terms", start_seq);

  // The front end writes the entry at the symbol's next boundary, before the
  // FFT drains it, and keeps it for 16 boundaries. Only a symbol whose next
  // boundary never comes, because the input ends, arrives before its entry, so
  // an entry found must not be newer than the symbol and none may come later.
  seq_t found_age;
  logic missing;
  seq_t missing_seq;

  assign found_age = arrive_seq - found_seq;

  always @(posedge clk) begin
    if (!rst_n) begin
      missing <= 1'b0;
    end else if (arrive && !arrive_match) begin
      missing     <= 1'b1;
      missing_seq <= arrive_seq;
    end
  end

  a_terms_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    arrive && arrive_found && !arrive_match |-> found_age[$bits(seq_t)-1] == 1'b0)
  else $error("data symbol %0d found the hold terms of the later symbol %0d", arrive_seq,
              found_seq);

  a_terms_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && missing |-> term_seq != missing_seq)
  else $error("the hold terms of data symbol %0d came after its arrival", term_seq);

  // ---------------------------------------------------------------------------
  // Zone near 0 Hz
  // ---------------------------------------------------------------------------
  // The zone is one run of carriers, so its clamped bounds are right when both
  // are inside it and their outer neighbours in the span are not.
  localparam int LAST_SPAN = SPAN_CELLS - 1;

  function automatic bit in_zone(input int span_cell);
    longint offset;
    longint reach;
    offset = longint'(signed'(carrier_t'(entry_carrier - first_carrier)));
    reach  = 2048 * (longint'(span_cell) - offset) + longint'(entry_distance);
    return (reach < 0 ? -reach : reach) < 2048 * longint'(entry_zone);
  endfunction

  function automatic int nearest_cell();
    longint offset;
    offset = longint'(signed'(carrier_t'(entry_carrier - first_carrier)));
    return (offset < 0) ? 0 : (offset > LAST_SPAN) ? LAST_SPAN : int'(offset);
  endfunction

  a_zone_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && entry_zone != '0 && zone_near |->
        in_zone(int'(zone_first)) && in_zone(int'(zone_last)) &&
        (zone_first == '0 || !in_zone(int'(zone_first) - 1)) &&
        (int'(zone_last) == LAST_SPAN || !in_zone(int'(zone_last) + 1)))
  else $error("zone of carrier %0d, distance %0d, half-width %0d spans cells %0d to %0d",
              entry_carrier, entry_distance, entry_zone, zone_first, zone_last);

  a_zone_outside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    term_valid && entry_zone != '0 && !zone_near |-> !in_zone(nearest_cell()))
  else $error("zone of carrier %0d, half-width %0d reaches span cell %0d", entry_carrier,
              entry_zone, nearest_cell());

endmodule
