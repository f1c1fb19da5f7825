// =============================================================================
// cpd_fft_formal.sv : proof harness for FFT buffer ownership
// =============================================================================

module cpd_fft_formal
  import cpd_pkg::*;
  import cpd_fft_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         fftw_valid,
    input  elem_sample_t fftw_i,
    input  elem_sample_t fftw_q,
    input  bin_t         fftw_index,
    input  logic         fftw_start,
    input  timing_desc_t fftw_desc,
    input  logic         probe_req,
    input  bin_t         probe_bin,
    input  logic         release_valid,
    input  sym_desc_t    release_desc,
    input  logic         release_drop,
    input  logic         cells_ready,
    input  logic         grid_valid,
    input  fft_sample_t  grid_i,
    input  fft_sample_t  grid_q,
    input  logic         grid_last,
    input  logic         cir_ready,
    output logic         release_ready,
    output logic         cells_valid,
    output logic         cells_last
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DRAIN_MAX = SPAN_CELLS + 3;
  localparam int unsigned DRAIN_W = 13;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  cpd_cfg_if cfg_bus ();
  cpd_fftw_if fftw ();
  cpd_probe_if probe ();
  cpd_release_if release_bus ();
  cpd_cell_if cells ();
  cpd_cir_if cir ();

  assign cfg_bus.cfg       = '0;
  assign fftw.valid        = fftw_valid;
  assign fftw.i            = fftw_i;
  assign fftw.q            = fftw_q;
  assign fftw.index        = fftw_index;
  assign fftw.start        = fftw_start;
  assign fftw.desc         = fftw_desc;
  assign probe.req         = probe_req;
  assign probe.bin         = probe_bin;
  assign release_bus.valid = release_valid;
  assign release_bus.desc  = release_desc;
  assign release_bus.drop  = release_drop;
  assign cells.ready       = cells_ready;
  assign cir.grid_valid    = grid_valid;
  assign cir.grid_i        = grid_i;
  assign cir.grid_q        = grid_q;
  assign cir.grid_last     = grid_last;
  assign cir.cir_ready     = cir_ready;

  cpd_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_bus    (cfg_bus),
      .fftw       (fftw),
      .probe      (probe),
      .release_bus(release_bus),
      .cells      (cells),
      .cir        (cir)
  );

  assign release_ready = release_bus.ready;
  assign cells_valid   = cells.valid;
  assign cells_last    = cells.last;

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------

  // The solver starts this flag at zero, which puts the first clock in reset
  logic started = 1'b0;
  logic rst_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_q   <= rst_n;
  end

  m_start_in_reset :
  assume property (@(posedge clk) started || !rst_n);

  // ---------------------------------------------------------------------------
  // Roles and buffer access
  // ---------------------------------------------------------------------------
  logic [BUF_W-1:0] fill_id;
  logic [BUF_W-1:0] result_id;
  logic [BUF_W-1:0] spare_id;
  logic             busy;
  logic             holding;
  logic             idle;
  logic             cir_load;
  logic             cir_xform;
  logic             cir_stream;

  assign fill_id    = u_fft.fill_id;
  assign result_id  = u_fft.result_id;
  assign spare_id   = u_fft.spare_id;
  assign busy       = u_fft.result_state == RES_BUSY;
  assign holding    = u_fft.result_state == RES_HELD || u_fft.result_state == RES_DRAIN;
  assign idle       = u_fft.result_state == RES_IDLE;
  assign cir_load   = u_fft.u_cir.state == CIR_LOAD;
  assign cir_xform  = u_fft.u_cir.state == CIR_XFORM;
  assign cir_stream = u_fft.u_cir.state == CIR_STREAM;

  a_roles :
  assert property (@(posedge clk)
    !(started && rst_q) || (fill_id < BUF_W'(BUFFERS) && result_id < BUF_W'(BUFFERS)
      && spare_id < BUF_W'(BUFFERS) && fill_id != result_id && fill_id != spare_id
      && result_id != spare_id));

  a_fill_own :
  assert property (@(posedge clk) !(started && rst_q && u_fft.fill_we) || u_fft.fill_buf == fill_id);

  for (genvar u = 0; u < BUFFERS; u++) begin : g_owner
    logic fill_hit;
    logic load_hit;
    logic xread_hit;
    logic xwrite_hit;
    logic result_hit;

    assign fill_hit   = u_fft.fill_sel[u];
    assign load_hit   = u_fft.load_sel[u];
    assign xread_hit  = u_fft.xread_sel[u];
    assign xwrite_hit = u_fft.xwrite_sel[u];
    assign result_hit = u_fft.result_sel[u];

    a_one_source :
    assert property (@(posedge clk)
      !(started && rst_q) || 32'(fill_hit) + 32'(load_hit) + 32'(xread_hit) + 32'(xwrite_hit)
        + 32'(result_hit) <= 1);

    a_transform_own :
    assert property (@(posedge clk)
      !(started && rst_q && (xread_hit || xwrite_hit))
        || ((busy || (idle && cir_xform)) && BUF_W'(u) != fill_id));

    a_result_own :
    assert property (@(posedge clk)
      !(started && rst_q && result_hit) || ((holding || (idle && cir_stream)) && BUF_W'(u) == result_id));

    a_load_own :
    assert property (@(posedge clk)
      !(started && rst_q && load_hit) || (idle && (cir_load || cir_xform) && BUF_W'(u) == spare_id));
  end

  // ---------------------------------------------------------------------------
  // Dropped release
  // ---------------------------------------------------------------------------
  logic drop_take;
  logic dropped;

  assign drop_take = u_fft.drop_take;

  always_ff @(posedge clk) begin
    dropped <= started && rst_n && drop_take;
  end

  a_drop_frees :
  assert property (@(posedge clk)
    !(started && rst_q && drop_take && u_fft.fill_complete) || u_fft.accept_symbol);

  a_drop_held :
  assert property (@(posedge clk) !(started && rst_q && drop_take) || u_fft.result_state == RES_HELD);

  a_drop_undrained :
  assert property (@(posedge clk)
    !(started && dropped) || (!u_fft.u_drain.active && (idle || busy)));

  // ---------------------------------------------------------------------------
  // Induction lemmas
  // ---------------------------------------------------------------------------
  logic agu_active;
  logic agu_ending;
  logic pipe_early;
  logic pipe_any;

  assign agu_active = u_fft.u_agu.state != 2'd0;
  assign agu_ending = u_fft.u_agu.finishing || u_fft.u_agu.done;
  assign pipe_early = u_fft.u_agu.issue_valid || u_fft.u_bfly.valid_t2 || u_fft.u_bfly.valid_t3
      || u_fft.u_bfly.valid_t4 || u_fft.u_bfly.valid_t5 || u_fft.u_bfly.valid_t6
      || u_fft.u_bfly.valid_t7 || u_fft.u_bfly.valid_t8 || u_fft.u_bfly.valid_t9;
  assign pipe_any = pipe_early || u_fft.u_bfly.write_valid;

  logic agu_cir;
  logic cir_ending;
  logic cir_starting;

  assign agu_cir      = u_fft.u_agu.cir_mode;
  assign cir_ending   = u_fft.u_agu.cir_finishing || u_fft.u_agu.cir_done;
  assign cir_starting = u_fft.u_cir.xform_start;

  l_transform_busy :
  assert property (@(posedge clk)
    !(started && rst_q && ((agu_active && !agu_cir) || agu_ending)) || busy);

  l_transform_end :
  assert property (@(posedge clk)
    !(started && rst_q && agu_ending) || (!agu_active && !pipe_early
      && !(u_fft.u_agu.done && u_fft.u_bfly.write_valid)));

  l_pipe_owner :
  assert property (@(posedge clk) !(started && rst_q && pipe_any) || busy || (idle && cir_xform));

  l_cir_idle_result :
  assert property (@(posedge clk) !(started && rst_q && (cir_load || cir_xform || cir_stream)) || idle);

  l_cir_agu :
  assert property (@(posedge clk) !(started && rst_q && agu_active && agu_cir) || cir_xform);

  l_cir_end :
  assert property (@(posedge clk)
    !(started && rst_q && cir_ending) || (cir_xform && !agu_active && !pipe_early
      && !(u_fft.u_agu.cir_done && u_fft.u_bfly.write_valid)));

  l_cir_start :
  assert property (@(posedge clk)
    !(started && rst_q && cir_starting) || (cir_xform && !agu_active && !pipe_any && !cir_ending));

  l_cir_load :
  assert property (@(posedge clk)
    !(started && rst_q && cir_load) || (!agu_active && !pipe_any && !cir_ending && !cir_starting));

  l_cir_xform :
  assert property (@(posedge clk)
    !(started && rst_q && cir_xform) || cir_starting || (agu_active && agu_cir) || cir_ending);

  l_cir_stream :
  assert property (@(posedge clk)
    !(started && rst_q && cir_stream) || (!agu_active && !pipe_any && !cir_ending && !cir_starting));

  l_grid_start :
  assert property (@(posedge clk)
    !(started && rst_q && !u_fft.u_cir.in_grid) || u_fft.u_cir.grid_position == '0);

  l_grid_load :
  assert property (@(posedge clk) !(started && rst_q && cir_load) || u_fft.u_cir.in_grid);

  l_load_write :
  assert property (@(posedge clk)
    !(started && rst_q && u_fft.u_cir.load_write) || cir_load || (cir_xform && cir_starting));

  l_drain_active :
  assert property (@(posedge clk)
    !(started && rst_q) || u_fft.u_drain.active == (u_fft.result_state == RES_DRAIN));

  logic [3:0] drain_flight;
  logic [3:0] drain_used;

  assign drain_flight = 4'(u_fft.result_read && u_fft.result_drain)
      + 4'(u_fft.result_valid_q && u_fft.result_drain_q);
  assign drain_used = 4'(u_fft.u_drain.fill) + drain_flight;

  l_drain_credit :
  assert property (@(posedge clk)
    !(started && rst_q) || (u_fft.u_drain.fill <= 3'd4
      && 4'(u_fft.u_drain.credit_used) == drain_used));

  l_drain_span :
  assert property (@(posedge clk)
    !(started && rst_q && u_fft.u_drain.active) || (u_fft.u_drain.pop_span <= span_t'(SPAN_CELLS - 1)
      && u_fft.u_drain.read_span
      == u_fft.u_drain.pop_span + span_t'(u_fft.u_drain.credit_used) && (u_fft.u_drain.read_left
      ? u_fft.u_drain.read_span <= span_t'(SPAN_CELLS - 1) : u_fft.u_drain.read_span == span_t'(SPAN_CELLS))));

  l_drain_idle :
  assert property (@(posedge clk)
    !(started && rst_q && !u_fft.u_drain.active) || u_fft.u_drain.credit_used == '0);

  l_result_reads :
  assert property (@(posedge clk)
    !(started && rst_q && u_fft.result_read)
      || (u_fft.result_drain ? u_fft.u_drain.active : (holding || dropped)));

`ifdef CPD_FFT_PROGRESS
  // ---------------------------------------------------------------------------
  // Drain progress
  // ---------------------------------------------------------------------------
  logic [DRAIN_W-1:0] drain_clocks;

  m_ready :
  assume property (@(posedge clk) cells_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || u_fft.result_state != RES_DRAIN) begin
      drain_clocks <= '0;
    end else if (drain_clocks != '1) begin
      drain_clocks <= drain_clocks + 1'b1;
    end
  end

  l_drain_pace :
  assert property (@(posedge clk)
    !(started && rst_n && u_fft.result_state == RES_DRAIN)
      || 32'(drain_clocks) <= 32'(u_fft.u_drain.pop_span) + 32'd3);

  a_drain_bound :
  assert property (@(posedge clk)
    !(started && rst_n && u_fft.result_state == RES_DRAIN) || drain_clocks < DRAIN_W'(DRAIN_MAX));
`endif

endmodule
