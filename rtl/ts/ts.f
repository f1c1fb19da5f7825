rtl/ts/cpd_ts_corr.sv
rtl/ts/cpd_ts_cordic.sv
rtl/ts/cpd_ts_peak.sv
rtl/ts/cpd_ts_ratio.sv
rtl/ts/cpd_ts_detect.sv
rtl/ts/cpd_ts_framer.sv
rtl/ts/cpd_ts.sv
