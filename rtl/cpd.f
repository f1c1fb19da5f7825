-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/fe/fe.f
-f rtl/ts/ts.f
-f rtl/fft/fft.f
-f rtl/pilot/pilot.f
-f rtl/acq/acq.f
-f rtl/loop/loop.f
-f rtl/est/est.f
-f rtl/eq/eq.f
-f rtl/meas/meas.f
-f rtl/fmt/fmt.f
rtl/top/cpd_top.sv
