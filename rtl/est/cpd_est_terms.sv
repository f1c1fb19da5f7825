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
    input logic                            term_young,
    input carrier_t                        first_carrier,

    input logic arrive,
    input seq_t arrive_seq,
    input logic start,
    input seq_t start_seq,

    output logic                            held,
    output carrier_t                        carrier,
    output logic        [   TERM_REM_W-1:0] remainder,
    output logic signed [DC_DISTANCE_W-1:0] distance,
    output logic        [    DC_TURN_W-1:0] turn_64,
    output logic        [    DC_TURN_W-1:0] turn_32,
    output logic                            young,
    output logic                            zone_near,
    output span_t                           zone_span,
    output logic                            zone_pilot,
    output logic                            zone_pilot_24,
    output span_t                           zone_pilot_span
);

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned LOW_W = 5;
  localparam int unsigned GRID_FINE = 12;
  localparam int unsigned GRID_COARSE = 24;

  typedef struct packed {
    seq_t                            seq;
    logic                            held;
    carrier_t                        carrier;
    logic [TERM_REM_W-1:0]           remainder;
    logic signed [DC_DISTANCE_W-1:0] distance;
    logic [DC_TURN_W-1:0]            turn_64;
    logic [DC_TURN_W-1:0]            turn_32;
    logic                            young;
    logic                            zone_near;
    span_t                           zone_span;
    logic                            zone_pilot;
    logic                            zone_pilot_24;
    span_t                           zone_pilot_span;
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
      staged.seq             <= term_seq;
      staged.held            <= term_held;
      staged.carrier         <= term_carrier;
      staged.remainder       <= '0;
      staged.zone_near       <= 1'b0;
      staged.zone_span       <= '0;
      staged.zone_pilot      <= 1'b0;
      staged.zone_pilot_24   <= 1'b0;
      staged.zone_pilot_span <= '0;
      staged.distance        <= term_distance;
      staged.turn_64         <= term_turn_64;
      staged.turn_32         <= term_turn_32;
      staged.young           <= term_young;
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

  logic   formed_valid;
  entry_t formed;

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
    end
  end

  // ---------------------------------------------------------------------------
  // Zone of the DC gears, carriers k_lo - 2 to k_lo + 3
  // ---------------------------------------------------------------------------
  // The zone holds at most one carrier of the fine grid, k_lo - 2 + m with
  // m = (2 - k_lo) mod 12, which lies on the coarse grid when its remainder
  // modulo 96 is a multiple of 24.
  carrier_t                  zone_low;
  logic     [TERM_REM_W-1:0] zone_rem;
  logic     [TERM_REM_W-1:0] zone_fine;
  logic     [TERM_REM_W-1:0] zone_step;
  logic     [TERM_REM_W-1:0] pilot_rem;
  logic     [TERM_REM_W-1:0] pilot_coarse;
  carrier_t                  pilot_offset;
  logic                      above_zero;

  assign above_zero = formed.distance > 0;
  assign zone_low = formed.carrier - CARRIER_W'(above_zero) - CARRIER_W'(DC_ZONE_BELOW) -
                    first_carrier;

  // (k_lo - 2) mod 96 from k_h mod 96
  always_comb begin
    zone_rem = (formed.remainder >= TERM_REM_W'(DC_ZONE_BELOW) + TERM_REM_W'(above_zero)) ?
               formed.remainder - TERM_REM_W'(DC_ZONE_BELOW) - TERM_REM_W'(above_zero) :
               formed.remainder + TERM_REM_W'(96 - DC_ZONE_BELOW) - TERM_REM_W'(above_zero);
    zone_fine = zone_rem;
    for (int k = 0; k < 7; k++) begin
      if (zone_fine >= TERM_REM_W'(GRID_FINE)) begin
        zone_fine = zone_fine - TERM_REM_W'(GRID_FINE);
      end
    end
    zone_step = (zone_fine == '0) ? '0 : TERM_REM_W'(GRID_FINE) - zone_fine;
    pilot_rem = zone_rem + zone_step;
    if (pilot_rem >= TERM_REM_W'(96)) begin
      pilot_rem = pilot_rem - TERM_REM_W'(96);
    end
    pilot_coarse = pilot_rem;
    for (int k = 0; k < 3; k++) begin
      if (pilot_coarse >= TERM_REM_W'(GRID_COARSE)) begin
        pilot_coarse = pilot_coarse - TERM_REM_W'(GRID_COARSE);
      end
    end
  end

  assign pilot_offset = zone_low + CARRIER_W'(zone_step);

  always_comb begin
    write_entry = formed;
    write_entry.zone_near       = zone_low < CARRIER_W'(SPAN_CELLS) ||
                                  zone_low > CARRIER_W'(-CARRIER_W'(DC_ZONE_CELLS));
    write_entry.zone_span = span_t'(zone_low);
    write_entry.zone_pilot      = zone_step < TERM_REM_W'(DC_ZONE_CELLS) &&
                                  pilot_offset < CARRIER_W'(SPAN_CELLS);
    write_entry.zone_pilot_24 = pilot_coarse == '0;
    write_entry.zone_pilot_span = span_t'(pilot_offset);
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
      queued[write_ptr]       <= arrive_entry;
      queued[write_ptr].seq   <= arrive_seq;
      queued[write_ptr].held  <= arrive_match && arrive_entry.held;
      queued[write_ptr].young <= arrive_match && arrive_entry.young;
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
  assign head            = queued[read_ptr];
  assign held            = count != '0 && head.seq == start_seq && head.held;
  assign carrier         = head.carrier;
  assign remainder       = head.remainder;
  assign distance        = head.distance;
  assign turn_64         = head.turn_64;
  assign turn_32         = head.turn_32;
  assign young           = count != '0 && head.seq == start_seq && head.young;
  assign zone_near       = head.zone_near;
  assign zone_span       = head.zone_span;
  assign zone_pilot      = head.zone_pilot;
  assign zone_pilot_24   = head.zone_pilot_24;
  assign zone_pilot_span = head.zone_pilot_span;

endmodule
