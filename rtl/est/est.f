rtl/est/cpd_est_pkg.sv
rtl/est/cpd_est_hold_pkg.sv
rtl/est/cpd_est_sine_rom.sv
rtl/est/cpd_est_coef_rom.sv
rtl/est/cpd_est_pred_rom.sv
rtl/est/cpd_est_fifo.sv
rtl/est/cpd_est_rotator.sv
rtl/est/cpd_est_cordic.sv
rtl/est/cpd_est_slope_div.sv
rtl/est/cpd_est_outlier_rom.sv
rtl/est/cpd_est_outlier_fill_rom.sv
rtl/est/cpd_est_outlier_cut_rom.sv
rtl/est/cpd_est_outlier.sv
rtl/est/cpd_est_screen_rom.sv
rtl/est/cpd_est_screen.sv
rtl/est/cpd_est_line.sv
rtl/est/cpd_est_noise.sv
rtl/est/cpd_est_export.sv
rtl/est/cpd_est_residual.sv
rtl/est/cpd_est_predict.sv
rtl/est/cpd_est_grid.sv
rtl/est/cpd_est_front.sv
rtl/est/cpd_est_back.sv
rtl/est/cpd_est_held_cell.sv
rtl/est/cpd_est_hold_comb.sv
rtl/est/cpd_est_hold_count.sv
rtl/est/cpd_est_hold_pipe.sv
rtl/est/cpd_est_hold.sv
rtl/est/cpd_est_terms.sv
rtl/est/cpd_est_skid.sv
rtl/est/cpd_est_core.sv
rtl/est/cpd_est.sv
