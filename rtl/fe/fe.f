rtl/fe/cpd_fe_pkg.sv
rtl/fe/cpd_fe_sine_pkg.sv
rtl/fe/cpd_fe_farrow_rom.sv
rtl/fe/cpd_fe_rate.sv
rtl/fe/cpd_fe_dc_hold.sv
rtl/fe/cpd_fe_dc_offset_rom.sv
rtl/fe/cpd_fe_dc_turn_rom.sv
rtl/fe/cpd_fe_dc_ratio.sv
rtl/fe/cpd_fe_dc.sv
rtl/fe/cpd_fe_iq.sv
rtl/fe/cpd_fe_nco.sv
rtl/fe/cpd_fe_mixer.sv
rtl/fe/cpd_fe_timing.sv
rtl/fe/cpd_fe_farrow.sv
rtl/fe/cpd_fe_agc.sv
rtl/fe/cpd_fe.sv
