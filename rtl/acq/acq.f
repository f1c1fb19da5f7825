rtl/acq/cpd_acq_vote.sv
rtl/acq/cpd_acq_comb.sv
rtl/acq/cpd_acq_int.sv
rtl/acq/cpd_acq.sv
