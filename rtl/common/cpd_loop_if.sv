// =============================================================================
// cpd_loop_if.sv : boundaries, corrections and restart around the loops
// =============================================================================

interface cpd_loop_if;
  import cpd_pkg::*;

  // Boundary reports of the framer
  logic                        boundary;
  logic                        period_mark;
  logic                        bnd_framed;
  seq_t                        bnd_seq;
  elem_index_t                 bnd_index;
  elem_index_t                 bnd_next;
  woff_t                       bnd_woff;
  logic                        bnd_gi128;
  phase_t                      bnd_frac;

  // Correlation ratio at the last useful sample of each framed symbol
  logic                        ratio_valid;
  seq_t                        ratio_seq;
  logic        [         15:0] ratio;
  logic signed [TS_PEAK_W-1:0] ratio_offset;  // correlation peak against the last useful sample

  // Corrections, each applied at a named elementary sample
  logic                        apply_valid;
  elem_index_t                 apply_index;
  logic signed [    NCO_W-1:0] nco_word;
  logic signed [   STEP_W-1:0] step_corr;
  logic signed [   STEP_W-1:0] step_jump;  // one-time position step, input samples
  logic                        slip_valid;
  logic                        slip_late;  // window moves later
  logic        [SLIP_CNT_W-1:0] slip_count;

  // Common phase error of the last pass
  logic                        cpe_valid;
  phase_t                      cpe;

  // Symbol decisions and integer offset
  logic                        int_valid;
  logic signed [INT_CFO_W-1:0] int_cfo;
  logic                        rel_valid;
  seq_t                        rel_seq;
  logic                        rel_preamble;

  // Restart
  logic                        restart_req;
  elem_index_t                 restart_index;
  logic                        restart;

  modport loop(
      input boundary,
      input bnd_framed,
      input bnd_seq,
      input bnd_index,
      input bnd_next,
      input bnd_woff,
      input bnd_gi128,
      input bnd_frac,
      output apply_valid,
      output apply_index,
      output nco_word,
      output step_corr,
      output step_jump,
      output slip_valid,
      output slip_late,
      output slip_count,
      output cpe_valid,
      output cpe,
      input int_valid,
      input int_cfo,
      input rel_valid,
      input rel_seq,
      input rel_preamble,
      input restart
  );
  modport fe(
      input nco_word,
      input step_corr,
      input step_jump,
      input boundary,
      input bnd_framed,
      input bnd_seq,
      input bnd_index,
      input bnd_gi128,
      input apply_valid,
      input apply_index,
      input restart_req,
      input restart_index,
      output restart
  );
  modport framer(
      input slip_valid,
      input slip_late,
      input slip_count,
      input restart,
      output boundary,
      output period_mark,
      output bnd_framed,
      output bnd_seq,
      output bnd_index,
      output bnd_next,
      output bnd_woff,
      output bnd_gi128,
      output bnd_frac,
      output ratio_valid,
      output ratio_seq,
      output ratio,
      output ratio_offset
  );
  modport acq(input cpe_valid, input cpe);
  modport seq(
      input boundary,
      input period_mark,
      input bnd_framed,
      input bnd_seq,
      input bnd_index,
      input bnd_next,
      input apply_valid,
      input apply_index,
      input restart,
      output restart_req,
      output restart_index
  );

endinterface
