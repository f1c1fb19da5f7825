rtl/eq/cpd_eq_fifo.sv
rtl/eq/cpd_eq_recip_rom.sv
rtl/eq/cpd_eq_log_rom.sv
rtl/eq/cpd_eq.sv
