rtl/fmt/cpd_fmt_axis.sv
rtl/fmt/cpd_fmt.sv
