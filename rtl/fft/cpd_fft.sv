// =============================================================================
// cpd_fft.sv : 4096-point radix-4 FFT engine with three buffers
// =============================================================================

module cpd_fft
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          cpd_cfg_if.fft     cfg_bus,
          cpd_fftw_if.fft    fftw,
          cpd_probe_if.fft   probe,
          cpd_release_if.fft release_bus,
          cpd_cell_if.src    cells,
          cpd_cir_if.fft     cir
);

  localparam bin_t LAST_INDEX = bin_t'(FFT_N - 1);

  // ---------------------------------------------------------------------------
  // Buffer roles
  // ---------------------------------------------------------------------------
  // The three buffers rotate on every accepted symbol: the filled buffer
  // becomes the result, the drained result becomes the scratch, and the old
  // scratch takes the next symbol.
  logic          [ BUF_W-1:0] fill_id;
  logic          [ BUF_W-1:0] result_id;
  logic          [ BUF_W-1:0] spare_id;
  result_state_e              result_state;
  logic                       result_free;

  logic                       accept_symbol;
  logic                       overrun;

  // ---------------------------------------------------------------------------
  // Input fill
  // ---------------------------------------------------------------------------
  logic                       fill_active;
  bin_t                       fill_next;
  logic                       fill_accept;
  logic                       fill_we;
  logic          [ BUF_W-1:0] fill_buf;
  logic          [       1:0] fill_bank;
  bank_addr_t                 fill_addr;
  word_t                      fill_data;
  logic                       fill_complete;
  timing_desc_t               fill_desc;
  logic          [PEAK_W-1:0] fill_peak;
  logic          [PEAK_W-1:0] sample_peak;
  logic          [PEAK_W-1:0] magnitude_i;
  logic          [PEAK_W-1:0] magnitude_q;
  fft_sample_t                sample_i;
  fft_sample_t                sample_q;

  function automatic logic [PEAK_W-1:0] magnitude(input fft_sample_t value);
    return value[FFT_W-1] ? PEAK_W'(-value) : PEAK_W'(value);
  endfunction

  assign sample_i = fft_sample_t'(fftw.i) <<< INPUT_SHIFT;
  assign sample_q = fft_sample_t'(fftw.q) <<< INPUT_SHIFT;
  assign magnitude_i = magnitude(sample_i);
  assign magnitude_q = magnitude(sample_q);
  assign sample_peak = (magnitude_i > magnitude_q) ? magnitude_i : magnitude_q;

  // A sample out of sequence abandons the symbol being filled
  assign fill_accept = fftw.valid
                     && (fftw.start ? fftw.index == '0 : fill_active && fftw.index == fill_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_active   <= 1'b0;
      fill_next     <= '0;
      fill_we       <= 1'b0;
      fill_complete <= 1'b0;
    end else begin
      fill_we       <= fill_accept;
      fill_complete <= fill_accept && fftw.index == LAST_INDEX;
      if (fftw.valid) begin
        fill_active <= fill_accept && fftw.index != LAST_INDEX;
        fill_next   <= fftw.index + 1'b1;
      end
    end
  end

  // A sample on the clock after a completion belongs to the next fill buffer,
  // which the rotation only names at the end of that clock.
  always_ff @(posedge clk) begin
    fill_buf  <= accept_symbol ? spare_id : fill_id;
    fill_bank <= bank_of(fftw.index);
    fill_addr <= fftw.index[FFT_LOG2-1:2];
    fill_data <= {sample_i, sample_q};
    if (fftw.valid && fftw.start) begin
      fill_desc <= fftw.desc;
      fill_peak <= sample_peak;
    end else if (fill_accept && sample_peak > fill_peak) begin
      fill_peak <= sample_peak;
    end
  end

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  logic                          issue_valid;
  logic                          issue_first;
  logic                          issue_head;
  logic           [ STAGE_W-1:0] issue_stage;
  logic           [         1:0] issue_rotation;
  logic           [TW_EXP_W-1:0] issue_exponent1;
  bank_addr_vec_t                issue_addr;
  logic           [ SHIFT_W-1:0] first_shift;
  logic           [  LEFT_W-1:0] left_shift;
  logic                          shift_loaded;
  logic           [ SHIFT_W-1:0] stage_shift;
  logic           [   EXP_W-1:0] xform_exponent;
  logic                          xform_done;
  logic                          cir_xform_start;
  logic           [  PEAK_W-1:0] cir_xform_peak;
  logic                          cir_xform_done;
  logic                          write_valid;
  logic                          write_odd;
  bank_addr_vec_t                write_addr;
  word_vec_t                     write_data;
  logic           [   BUF_W-1:0] xread_id;
  logic           [   BUF_W-1:0] xread_id_q;
  logic           [   BUF_W-1:0] xread_id_qq;
  logic           [   BUF_W-1:0] xwrite_id;
  word_vec_t                     xread_data;
  timing_desc_t                  xform_desc;

  cpd_fft_agu u_agu (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (accept_symbol),
      .input_peak     (fill_peak),
      .cir_start      (cir_xform_start),
      .cir_peak       (cir_xform_peak),
      .issue_valid    (issue_valid),
      .issue_first    (issue_first),
      .issue_head     (issue_head),
      .issue_stage    (issue_stage),
      .issue_rotation (issue_rotation),
      .issue_exponent1(issue_exponent1),
      .issue_addr     (issue_addr),
      .first_shift    (first_shift),
      .left_shift     (left_shift),
      .shift_loaded   (shift_loaded),
      .stage_shift    (stage_shift),
      .exponent       (xform_exponent),
      .done           (xform_done),
      .cir_done       (cir_xform_done)
  );

  // An accepted symbol flushes the butterflies of an abandoned CIR
  cpd_fft_bfly u_bfly (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (accept_symbol),
      .issue_valid    (issue_valid),
      .issue_first    (issue_first),
      .issue_head     (issue_head),
      .issue_stage    (issue_stage),
      .issue_rotation (issue_rotation),
      .issue_exponent1(issue_exponent1),
      .issue_addr     (issue_addr),
      .first_shift    (first_shift),
      .left_shift     (left_shift),
      .read_data      (xread_data),
      .write_valid    (write_valid),
      .write_odd      (write_odd),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .shift_loaded   (shift_loaded),
      .stage_shift    (stage_shift)
  );

  // Even stages read the symbol's own buffer and write the scratch
  assign xread_id  = issue_stage[0] ? spare_id : result_id;
  assign xwrite_id = write_odd ? result_id : spare_id;

  always_ff @(posedge clk) begin
    xread_id_q  <= xread_id;
    xread_id_qq <= xread_id_q;
  end

  // ---------------------------------------------------------------------------
  // Result reads, probe and drain
  // ---------------------------------------------------------------------------
  logic                      probe_take;
  logic                      release_take;
  logic                      drop_take;
  logic                      drain_start;
  logic                      drain_req;
  bin_t                      drain_bin;
  logic                      drain_done;
  logic                      result_req;
  bin_t                      result_bin;
  logic       [FFT_LOG2-1:0] result_position;
  logic                      result_read;
  logic                      result_drain;
  logic       [         1:0] result_bank;
  bank_addr_t                result_addr;
  logic                      result_valid_q;
  logic                      result_drain_q;
  logic       [         1:0] result_bank_q;
  logic       [         1:0] result_bank_qq;
  logic       [   BUF_W-1:0] result_id_q;
  logic       [   BUF_W-1:0] result_id_qq;
  word_t                     result_word;
  sym_desc_t                 drain_desc;
  logic       [   EXP_W-1:0] result_exponent;
  logic                      cir_read_req;
  logic       [         1:0] cir_read_bank;
  bank_addr_t                cir_read_addr;

  // A result read addresses the banks in its request clock. The registered
  // bank output then leaves one clock for the word mux, which keeps the probe
  // response at PROBE_LATENCY and the drain data two clocks after its request.
  assign probe_take      = probe.req && result_state == RES_HELD;
  assign result_req      = drain_req || probe_take;
  assign result_bin      = drain_req ? drain_bin : probe.bin;
  assign result_position = digit_reverse(result_bin);
  assign result_bank     = cir_read_req ? cir_read_bank : bank_of(result_position);
  assign result_addr     = cir_read_req ? cir_read_addr : result_position[FFT_LOG2-1:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_read    <= 1'b0;
      result_drain   <= 1'b0;
      result_valid_q <= 1'b0;
      result_drain_q <= 1'b0;
      probe.rsp_valid <= 1'b0;
    end else begin
      result_read     <= result_req;
      result_drain    <= drain_req;
      result_valid_q  <= result_read;
      result_drain_q  <= result_drain;
      probe.rsp_valid <= result_valid_q && !result_drain_q;
    end
  end

  // The buffer id travels with the read, because a dropped release can hand
  // the result buffer to the next transform while a probe read is in flight.
  always_ff @(posedge clk) begin
    result_bank_q  <= result_bank;
    result_bank_qq <= result_bank_q;
    result_id_q    <= result_id;
    result_id_qq   <= result_id_q;
    probe.rsp_i    <= result_word[WORD_W-1-:FFT_W];
    probe.rsp_q    <= result_word[FFT_W-1:0];
  end

  // Released descriptor carries the exponent of its own transform
  always_comb begin
    drain_desc          = release_bus.desc;
    drain_desc.exponent = result_exponent;
  end

  // A dropped result is freed at its handshake and never drained
  assign release_take = release_bus.valid && release_bus.ready;
  assign drop_take    = release_take && release_bus.drop;
  assign drain_start  = release_take && !release_bus.drop;

  cpd_fft_drain u_drain (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (drain_start),
      .start_desc(drain_desc),
      .read_req  (drain_req),
      .read_bin  (drain_bin),
      .read_valid(result_valid_q && result_drain_q),
      .read_data (result_word),
      .cells     (cells),
      .done      (drain_done)
  );

  // ---------------------------------------------------------------------------
  // CIR slot
  // ---------------------------------------------------------------------------
  logic                        cir_slot_free;
  logic                        load_write;
  logic       [           1:0] load_bank;
  bank_addr_t                  load_addr;
  word_t                       load_data;
  logic       [CIR_SKIP_W-1:0] cir_skips;

  // The slot uses the result and scratch buffers only while no symbol holds
  // them, and an accepted symbol takes them back at once.
  assign cir_slot_free = result_state == RES_IDLE && !fill_complete;

  cpd_fft_cir u_cir (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_free     (cir_slot_free),
      .abort         (accept_symbol),
      .load_write    (load_write),
      .load_bank     (load_bank),
      .load_addr     (load_addr),
      .load_data     (load_data),
      .xform_start   (cir_xform_start),
      .xform_peak    (cir_xform_peak),
      .xform_done    (cir_xform_done),
      .xform_exponent(xform_exponent),
      .read_req      (cir_read_req),
      .read_bank     (cir_read_bank),
      .read_addr     (cir_read_addr),
      .read_data     (result_word),
      .skip_count    (cir_skips),
      .cir           (cir)
  );

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  word_vec_t               buffer_data[BUFFERS];
  logic      [BUFFERS-1:0] fill_sel;
  logic      [BUFFERS-1:0] load_sel;
  logic      [BUFFERS-1:0] xread_sel;
  logic      [BUFFERS-1:0] xwrite_sel;
  logic      [BUFFERS-1:0] result_sel;

  for (genvar u = 0; u < BUFFERS; u++) begin : g_buffer
    assign fill_sel[u]   = fill_we && fill_buf == BUF_W'(u);
    assign load_sel[u]   = load_write && spare_id == BUF_W'(u);
    assign xread_sel[u]  = issue_valid && xread_id == BUF_W'(u);
    assign xwrite_sel[u] = write_valid && xwrite_id == BUF_W'(u);
    assign result_sel[u] = (result_req || cir_read_req) && result_id == BUF_W'(u);

    cpd_fft_buffer u_buffer (
        .clk             (clk),
        .fill_write      (fill_sel[u]),
        .fill_bank       (fill_bank),
        .fill_addr       (fill_addr),
        .fill_data       (fill_data),
        .load_write      (load_sel[u]),
        .load_bank       (load_bank),
        .load_addr       (load_addr),
        .load_data       (load_data),
        .xform_read      (xread_sel[u]),
        .xform_read_addr (issue_addr),
        .xform_write     (xwrite_sel[u]),
        .xform_write_addr(write_addr),
        .xform_write_data(write_data),
        .result_read     (result_sel[u]),
        .result_bank     (result_bank),
        .result_addr     (result_addr),
        .read_data       (buffer_data[u])
    );
  end

  assign xread_data = buffer_data[xread_id_qq];
  assign result_word = buffer_data[result_id_qq][result_bank_qq];

  // ---------------------------------------------------------------------------
  // Symbol control
  // ---------------------------------------------------------------------------
  assign result_free   = result_state == RES_IDLE
                      || (result_state == RES_DRAIN && drain_done)
                      || drop_take;
  assign accept_symbol = fill_complete && result_free;
  assign overrun = fill_complete && !result_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_id      <= BUF_W'(0);
      result_id    <= BUF_W'(1);
      spare_id     <= BUF_W'(2);
      result_state <= RES_IDLE;
    end else begin
      if (accept_symbol) begin
        fill_id      <= spare_id;
        result_id    <= fill_id;
        spare_id     <= result_id;
        result_state <= RES_BUSY;
      end else begin
        unique case (result_state)
          RES_BUSY: begin
            if (xform_done) begin
              result_state <= RES_HELD;
            end
          end
          RES_HELD: begin
            if (drain_start) begin
              result_state <= RES_DRAIN;
            end else if (drop_take) begin
              result_state <= RES_IDLE;
            end
          end
          RES_DRAIN: begin
            if (drain_done) begin
              result_state <= RES_IDLE;
            end
          end
          default: result_state <= RES_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_symbol) begin
      xform_desc <= fill_desc;
    end
    if (xform_done) begin
      result_exponent <= xform_exponent;
    end
  end

  // ---------------------------------------------------------------------------
  // Release, status and events
  // ---------------------------------------------------------------------------
  assign release_bus.ready         = result_state == RES_HELD;
  assign release_bus.done          = xform_done;
  assign release_bus.done_desc     = xform_desc;
  assign release_bus.done_exponent = xform_exponent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus.fft_status <= '0;
      cfg_bus.fft_events <= '0;
    end else begin
      cfg_bus.fft_events             <= '0;
      cfg_bus.fft_events[EV_OVERRUN] <= overrun;
      cfg_bus.fft_status.cir_skips   <= cir_skips;
      if (xform_done) begin
        cfg_bus.fft_status.exponent <= xform_exponent;
      end
      if (overrun) begin
        cfg_bus.fft_status.overrun_sticky <= 1'b1;
      end
    end
  end

endmodule
