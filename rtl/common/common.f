rtl/common/cpd_pkg.sv
rtl/common/cpd_sample_if.sv
rtl/common/cpd_fftw_if.sv
rtl/common/cpd_probe_if.sv
rtl/common/cpd_release_if.sv
rtl/common/cpd_cell_if.sv
rtl/common/cpd_class_if.sv
rtl/common/cpd_s0_if.sv
rtl/common/cpd_cp_if.sv
rtl/common/cpd_loop_if.sv
rtl/common/cpd_est_if.sv
rtl/common/cpd_est2d_if.sv
rtl/common/cpd_eqc_if.sv
rtl/common/cpd_cir_if.sv
rtl/common/cpd_dc_if.sv
rtl/common/cpd_cfg_if.sv
rtl/common/cpd_rdwin_if.sv
rtl/common/cpd_cplist_if.sv
rtl/common/cpd_lock_if.sv
rtl/common/cpd_ram_sp.sv
