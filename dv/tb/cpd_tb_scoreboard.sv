// =============================================================================
// cpd_tb_scoreboard.sv : output cell tags and symbol framing checks
// =============================================================================

module cpd_tb_scoreboard
  import cpd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [31:0] tdata,
    input logic [47:0] tuser,
    input logic        tlast
);

  // ---------------------------------------------------------------------------
  // Tag fields
  // ---------------------------------------------------------------------------
  localparam int unsigned WeightLsb = 0;
  localparam int unsigned CarrierLsb = 8;
  localparam int unsigned SeqLsb = 28;
  localparam int unsigned PreambleBit = 44;
  localparam int unsigned SpareLsb = 45;

  int unsigned errors = 0;
  longint window_start = -1;  // unknown until the test sets it
  int unsigned expected_cells[$];  // model count per symbol, by symbol count
  int unsigned expected_symbols = 0;  // model symbols in one run of the stimulus
  int unsigned dropped_symbols = 0;  // symbols the test drops on purpose
  int unsigned model_dropped = 0;  // manual symbols the model drops during the AGC gears

  // Automatic cases list the model's symbols in release order, because a restart
  // starts the symbol count again. Output symbols are matched to it in order.
  int unsigned release_seq[$];
  int unsigned release_run[$];
  int unsigned release_cells[$];
  string       release_kinds = "";  // D or P per release
  int          release_next[2] = '{0, 0};  // by preamble flag
  int          release_match = -1;
  int          release_previous = -1;

  // In two-dimensional estimation a preamble may leave ahead of held data symbols,
  // so the symbol count rises within each kind only
  bit          two_d = 0;
  bit          have_kind[2] = '{0, 0};
  seq_t        kind_seq[2];
  int          kind_release[2] = '{-1, -1};

  // Symbol in progress
  bit in_symbol = 0;
  bit have_previous = 0;
  bit reset_seen = 0;
  seq_t symbol_seq;
  bit symbol_preamble;
  longint symbol_last_k;
  int unsigned symbol_cells;
  logic [WEIGHT_W-1:0] symbol_exponent;

  // Totals
  int unsigned data_symbols = 0;
  int unsigned preamble_symbols = 0;
  int unsigned cut_symbols = 0;
  int unsigned data_cells = 0;
  int unsigned run_symbols = 0;  // whole symbols since the last reset

  function automatic void fail(string message);
    $display("FAIL t=%0d scoreboard: %s", $time, message);
    errors++;
  endfunction

  // A reset may cut the symbol in flight and restart the symbol count
  task automatic note_reset();
    reset_seen       = 1;
    run_symbols      = 0;
    release_next     = '{0, 0};
    release_previous = -1;
    have_kind        = '{0, 0};
    kind_release     = '{-1, -1};
  endtask

  function automatic bit release_is_preamble(int index);
    return index < release_kinds.len() && release_kinds[index] == "P";
  endfunction

  // First model release of this kind and symbol count from the kind's last match on
  function automatic int find_release(seq_t seq, bit preamble);
    for (int i = release_next[preamble]; i < release_seq.size(); i++) begin
      if (release_seq[i] == seq && release_cells[i] != 0 && release_is_preamble(i) == preamble)
        return i;
    end
    return -1;
  endfunction

  // A match in a later run moves the other kind past the earlier runs too
  task automatic advance_release(int index, bit preamble);
    release_next[preamble] = index + 1;
    while (release_next[!preamble] < index &&
           release_run[release_next[!preamble]] < release_run[index]) begin
      release_next[!preamble]++;
    end
  endtask

  // A step back in the count is a restart when the model's run changes there too
  function automatic bit run_changed(int previous);
    return release_match >= 0 && previous >= 0 &&
        release_run[release_match] != release_run[previous];
  endfunction

  function automatic bit restarted();
    return run_changed(release_previous);
  endfunction

  task automatic report();
    $display("scoreboard: %0d data symbols, %0d data cells, %0d preamble symbols, %0d cut",
             data_symbols, data_cells, preamble_symbols, cut_symbols);
    if (in_symbol && !reset_seen) fail("stream ended inside a symbol");
    if (run_symbols + dropped_symbols + model_dropped < expected_symbols) begin
      fail($sformatf("%0d symbols and %0d dropped after the last reset, model %0d and %0d dropped",
                     run_symbols, dropped_symbols, expected_symbols, model_dropped));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Beat checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [ WEIGHT_W-1:0] weight;
    logic [CARRIER_W-1:0] carrier;
    seq_t                 seq;
    logic                 preamble;
    seq_t                 seq_step;

    if (rst_n && tvalid === 1'b1 && tready === 1'b1) begin
      weight   = tuser[WeightLsb+:WEIGHT_W];
      carrier  = tuser[CarrierLsb+:CARRIER_W];
      seq      = tuser[SeqLsb+:SEQ_W];
      preamble = tuser[PreambleBit];

      if ($isunknown({tdata, tuser, tlast})) fail("unknown payload");
      if (tuser[47:SpareLsb] != '0) fail($sformatf("TUSER[47:45] = %b", tuser[47:SpareLsb]));
      if (window_start >= 0 && (carrier < window_start || carrier >= window_start + KL1)) begin
        fail($sformatf("carrier %0d outside the window from %0d", carrier, window_start));
      end

      // Symbol boundaries
      if (in_symbol && reset_seen && (seq != symbol_seq || preamble != symbol_preamble ||
                                      carrier <= symbol_last_k)) begin
        cut_symbols++;
        in_symbol = 0;
        have_previous = 0;
      end
      if (in_symbol) begin
        if (seq != symbol_seq || preamble != symbol_preamble) begin
          fail($sformatf("symbol %0d ended without TLAST, next beat is symbol %0d", symbol_seq, seq
               ));
          in_symbol = 0;
        end else if (carrier <= symbol_last_k) begin
          fail($sformatf("symbol %0d: carrier %0d after %0d", seq, carrier, symbol_last_k));
        end
      end
      if (!in_symbol) begin
        if (release_seq.size() != 0) begin
          release_match = find_release(seq, preamble);
          if (release_match < 0) begin
            fail($sformatf("symbol %0d matches no model symbol after release %0d", seq,
                           release_next[preamble]));
          end else begin
            advance_release(release_match, preamble);
          end
        end
        if (two_d) begin
          seq_step = seq - kind_seq[preamble];
          if (have_kind[preamble] && !reset_seen && (seq_step == 0 || seq_step[SEQ_W-1]) &&
              !run_changed(kind_release[preamble])) begin
            fail($sformatf("symbol count %0d after %0d of the same kind", seq, kind_seq[preamble]
                 ));
          end
          have_kind[preamble] = 1;
          kind_seq[preamble] = seq;
          kind_release[preamble] = release_match;
        end else begin
          seq_step = seq - symbol_seq;
          if (have_previous && !reset_seen && (seq_step == 0 || seq_step[SEQ_W-1]) &&
              !restarted()) begin
            fail($sformatf("symbol count %0d after %0d", seq, symbol_seq));
          end
        end
        reset_seen = 0;
        in_symbol = 1;
        have_previous = 1;
        symbol_seq = seq;
        symbol_preamble = preamble;
        symbol_cells = 0;
        symbol_exponent = weight;
        symbol_last_k = -1;
        if (preamble && window_start >= 0 && carrier != window_start) begin
          fail($sformatf("preamble %0d starts at carrier %0d", seq, carrier));
        end
      end

      // Preamble cells are contiguous and carry one exponent
      if (preamble) begin
        if (symbol_last_k >= 0 && carrier != symbol_last_k + 1) begin
          fail($sformatf("preamble %0d: carrier %0d after %0d", seq, carrier, symbol_last_k));
        end
        if (weight != symbol_exponent || weight >= (1 << EXP_W)) begin
          fail($sformatf("preamble %0d: exponent field %0d, first %0d", seq, weight, symbol_exponent
               ));
        end
      end
      symbol_last_k = carrier;
      symbol_cells++;

      if (tlast) begin
        in_symbol = 0;
        run_symbols++;
        if (release_seq.size() != 0) begin
          if (release_match >= 0 && symbol_cells != release_cells[release_match]) begin
            fail($sformatf("symbol %0d (model release %0d) has %0d cells, model %0d", seq,
                           release_match, symbol_cells, release_cells[release_match]));
          end
          release_previous = release_match;
        end else if (seq < expected_cells.size()) begin
          if (symbol_cells != expected_cells[seq]) begin
            fail($sformatf(
                 "symbol %0d has %0d cells, model %0d", seq, symbol_cells, expected_cells[seq]));
          end
        end else if (expected_cells.size() != 0) begin
          fail($sformatf("symbol %0d is beyond the model's %0d symbols", seq, expected_cells.size()
               ));
        end
        if (preamble) begin
          preamble_symbols++;
          if (symbol_cells != KL1) begin
            fail($sformatf("preamble %0d has %0d cells", seq, symbol_cells));
          end
        end else begin
          data_symbols++;
          data_cells += symbol_cells;
        end
      end
    end
  end

endmodule
