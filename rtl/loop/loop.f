rtl/loop/cpd_loop_pkg.sv
rtl/loop/cpd_loop_rotator.sv
rtl/loop/cpd_loop_derotate.sv
rtl/loop/cpd_loop_cpe_ramp.sv
rtl/loop/cpd_loop_cpe_screen.sv
rtl/loop/cpd_loop_cpe.sv
rtl/loop/cpd_loop_atan.sv
rtl/loop/cpd_loop_pilot_phase.sv
rtl/loop/cpd_loop_lock.sv
rtl/loop/cpd_loop_clock.sv
rtl/loop/cpd_loop_track.sv
rtl/loop/cpd_loop.sv
