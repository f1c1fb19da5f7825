// =============================================================================
// cpd_est_terms.sv : hold terms of framed and arrived symbols
// =============================================================================

module cpd_est_terms
  import cpd_pkg::*;
  import cpd_est_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            term_valid,
    input seq_t                            term_seq,
    input logic                            term_held,
    input carrier_t                        term_carrier,
    input logic signed [DC_DISTANCE_W-1:0] term_distance,
    input logic        [    DC_TURN_W-1:0] term_turn_64,
    input logic        [    DC_TURN_W-1:0] term_turn_32,
    input logic        [    DC_ZONE_W-1:0] term_zone,
    input carrier_t                        first_carrier,

    input logic arrival,
    input seq_t arrival_seq,
    input logic start,
    input seq_t start_seq,

    output logic                            held,
    output carrier_t                        carrier,
    output logic        [   TERM_REM_W-1:0] remainder,
    output logic signed [DC_DISTANCE_W-1:0] distance,
    output logic        [    DC_TURN_W-1:0] turn_64,
    output logic        [    DC_TURN_W-1:0] turn_32,
    output logic        [    DC_ZONE_W-1:0] zone,
    output logic                            zone_near,
    output span_t                           zone_first,
    output span_t                           zone_last
);

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned LOW_W = 5;
  localparam int unsigned OFFSET_W = CARRIER_W + 1;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [ZONE_REACH_W-1:0] reach_t;

  typedef struct packed {
    seq_t                            seq;
    logic                            held;
    carrier_t                        carrier;
    logic [TERM_REM_W-1:0]           remainder;
    logic signed [DC_DISTANCE_W-1:0] distance;
    logic [DC_TURN_W-1:0]            turn_64;
    logic [DC_TURN_W-1:0]            turn_32;
    logic [DC_ZONE_W-1:0]            zone;
    logic                            zone_near;
    span_t                           zone_first;
    span_t                           zone_last;
  } entry_t;

  function automatic logic [1:0] modulo3(input carrier_t number);
    logic [1:0] residue;
    logic [2:0] step;
    residue = 2'd0;
    for (int bit_index = CARRIER_W - 1; bit_index >= 0; bit_index--) begin
      step = {residue, number[bit_index]};
      unique case (step)
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue;
  endfunction

  // ---------------------------------------------------------------------------
  // Arriving terms
  // ---------------------------------------------------------------------------
  logic   staged_valid;
  entry_t staged;
  entry_t write_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= term_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      staged.seq        <= term_seq;
      staged.held       <= term_held;
      staged.carrier    <= term_carrier;
      staged.remainder  <= '0;
      staged.distance   <= term_distance;
      staged.turn_64    <= term_turn_64;
      staged.turn_32    <= term_turn_32;
      staged.zone       <= term_zone;
      staged.zone_near  <= 1'b0;
      staged.zone_first <= '0;
      staged.zone_last  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Carrier modulo 96 from its residues modulo 32 and 3
  // ---------------------------------------------------------------------------
  // With r = k mod 32, k mod 96 = r + 32 t, where t = (2 (k mod 3) + r) mod 3.
  logic [LOW_W-1:0] low;
  logic [      1:0] thirds;
  logic [      1:0] low_thirds;
  logic [      2:0] lift_sum;
  logic [      1:0] lift;

  assign low = staged.carrier[LOW_W-1:0];
  assign thirds = modulo3(staged.carrier);
  assign low_thirds = modulo3(CARRIER_W'(low));
  assign lift_sum = {thirds, 1'b0} + {1'b0, low_thirds};
  assign lift       = (lift_sum >= 3'd6) ? 2'(lift_sum - 3'd6) :
                      (lift_sum >= 3'd3) ? 2'(lift_sum - 3'd3) : lift_sum[1:0];

  // ---------------------------------------------------------------------------
  // Zone near 0 Hz against the held carrier
  // ---------------------------------------------------------------------------
  // abs(2048 (k - k_h) + d) < 2048 z holds from k_h - below to k_h + above.
  // A distance of -2048 is never sent, but it is kept exact and raises the
  // lower bound by one.
  localparam logic [DC_DISTANCE_W-1:0] DISTANCE_MIN = {1'b1, {(DC_DISTANCE_W - 1) {1'b0}}};

  logic   distance_below;
  logic   distance_above;
  reach_t zone_below;
  reach_t zone_above;

  assign distance_below = staged.distance[DC_DISTANCE_W-1];
  assign distance_above = !distance_below && staged.distance != '0;
  assign zone_below = reach_t'(staged.zone) - reach_t'(1) + reach_t'(distance_above) -
                      reach_t'(staged.distance == DISTANCE_MIN);
  assign zone_above = reach_t'(staged.zone) - reach_t'(1) + reach_t'(distance_below);

  logic     formed_valid;
  entry_t   formed;
  carrier_t formed_offset;
  reach_t   formed_below;
  reach_t   formed_above;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      formed_valid <= 1'b0;
    end else begin
      formed_valid <= staged_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (staged_valid) begin
      formed           <= staged;
      formed.remainder <= {lift, low};
      formed_offset    <= staged.carrier - first_carrier;
      formed_below     <= zone_below;
      formed_above     <= zone_above;
    end
  end

  // The held carrier's span offset is taken modulo 2^20 as a signed value
  offset_t zone_start;
  offset_t zone_end;

  assign zone_start = offset_t'(signed'(formed_offset)) - offset_t'(formed_below);
  assign zone_end   = offset_t'(signed'(formed_offset)) + offset_t'(formed_above);

  always_comb begin
    write_entry = formed;
    write_entry.zone_near = !zone_end[OFFSET_W-1] && zone_start < offset_t'(SPAN_CELLS);
    write_entry.zone_first = zone_start[OFFSET_W-1] ? '0 : span_t'(zone_start);
    write_entry.zone_last  = (zone_end >= offset_t'(SPAN_CELLS)) ? span_t'(SPAN_CELLS - 1) :
                             span_t'(zone_end);
  end

  // ---------------------------------------------------------------------------
  // Table by sequence number modulo 16
  // ---------------------------------------------------------------------------
  logic   [ENTRIES-1:0] written;
  entry_t               table_entry[ENTRIES];

  for (genvar n = 0; n < ENTRIES; n++) begin : g_entry
    logic write;

    assign write = formed_valid && formed.seq[INDEX_W-1:0] == INDEX_W'(n);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written[n] <= 1'b0;
      end else if (write) begin
        written[n] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        table_entry[n] <= write_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue of arrived data symbols, in arrival order
  // ---------------------------------------------------------------------------
  // The core starts data symbols in arrival order, and at most three are held
  // while a fourth arrives, so the terms wait here from the arrival, when the
  // table entry is at most a symbol old, until the start.
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;

  // The arrival is registered before the table read, because the sequence
  // number comes straight from the FFT's descriptor. A symbol starts at least
  // two clocks after its first cell is presented, so the entry is queued in
  // time.
  logic arrive;
  seq_t arrive_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive <= 1'b0;
    end else begin
      arrive <= arrival;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival) begin
      arrive_seq <= arrival_seq;
    end
  end

  entry_t                     arrive_entry;
  logic                       arrive_match;
  entry_t                     queued       [QUEUE];
  logic   [  QUEUE_PTR_W-1:0] write_ptr;
  logic   [  QUEUE_PTR_W-1:0] read_ptr;
  logic   [QUEUE_COUNT_W-1:0] count;
  logic                       pop;
  entry_t                     head;

  assign arrive_entry = table_entry[arrive_seq[INDEX_W-1:0]];
  assign arrive_match = written[arrive_seq[INDEX_W-1:0]] && arrive_entry.seq == arrive_seq;
  assign pop          = start && count != '0;

  always_ff @(posedge clk) begin
    if (arrive) begin
      queued[write_ptr]      <= arrive_entry;
      queued[write_ptr].seq  <= arrive_seq;
      queued[write_ptr].held <= arrive_match && arrive_entry.held;
      queued[write_ptr].zone <= arrive_match ? arrive_entry.zone : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (arrive) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + QUEUE_COUNT_W'(arrive) - QUEUE_COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Terms of the symbol that starts
  // ---------------------------------------------------------------------------
  logic head_match;

  assign head_match = count != '0 && head.seq == start_seq;
  assign head       = queued[read_ptr];
  assign held       = head_match && head.held;
  assign carrier    = head.carrier;
  assign remainder  = head.remainder;
  assign distance   = head.distance;
  assign turn_64    = head.turn_64;
  assign turn_32    = head.turn_32;
  assign zone       = head_match ? head.zone : '0;
  assign zone_near  = head.zone_near;
  assign zone_first = head.zone_first;
  assign zone_last  = head.zone_last;

endmodule
