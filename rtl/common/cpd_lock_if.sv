// =============================================================================
// cpd_lock_if.sv : per-symbol inputs of the lock detectors
// =============================================================================

interface cpd_lock_if;
  import cpd_pkg::*;

  // Time synchronizer: ratio R at the framed position of a symbol
  logic          ratio_valid;
  seq_t          ratio_seq;
  logic   [15:0] ratio;

  // Acquisition: one report per judged symbol
  logic          sym_valid;
  seq_t          sym_seq;
  logic          sym_preamble;
  logic          sym_gi128;
  logic          sym_cpe_valid;
  phase_t        sym_cpe;
  logic          sym_comb_decided;
  logic          sym_comb_agree;

  modport ts(output ratio_valid, output ratio_seq, output ratio);
  modport acq(
      input ratio_valid,
      input ratio_seq,
      input ratio,
      output sym_valid,
      output sym_seq,
      output sym_preamble,
      output sym_gi128,
      output sym_cpe_valid,
      output sym_cpe,
      output sym_comb_decided,
      output sym_comb_agree
  );
  modport lock(
      input ratio_valid,
      input ratio_seq,
      input ratio,
      input sym_valid,
      input sym_seq,
      input sym_preamble,
      input sym_gi128,
      input sym_cpe_valid,
      input sym_cpe,
      input sym_comb_decided,
      input sym_comb_agree
  );

endinterface
