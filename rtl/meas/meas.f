rtl/meas/cpd_meas_lock_hyst.sv
rtl/meas/cpd_meas_lock.sv
rtl/meas/cpd_meas_log_rom.sv
rtl/meas/cpd_meas_log.sv
rtl/meas/cpd_meas_ratio.sv
rtl/meas/cpd_meas_error.sv
rtl/meas/cpd_meas_mer.sv
rtl/meas/cpd_meas_echo.sv
rtl/meas/cpd_meas.sv
