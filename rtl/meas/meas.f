rtl/meas/cpd_meas_lock_hyst.sv
rtl/meas/cpd_meas_lock.sv
