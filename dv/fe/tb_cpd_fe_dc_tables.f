rtl/fe/cpd_fe_dc_offset_rom.sv
rtl/fe/cpd_fe_dc_turn_rom.sv
dv/fe/tb_cpd_fe_dc_tables.sv
