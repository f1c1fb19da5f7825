-f rtl/common/common.f
-f rtl/fmt/fmt.f
dv/sva/cpd_axis_chk.sv
dv/sva/cpd_fmt_chk.sv
dv/sva/cpd_fmt_bind.sv
dv/fmt/tb_cpd_fmt.sv
