-f dv/tb/tb_cpd_top.f
dv/gate/cpd_gate_trace.sv
dv/gate/cpd_gate_trace_bind.sv
