rtl/pilot/cpd_pilot_span.sv
rtl/pilot/cpd_pilot_ref.sv
rtl/pilot/cpd_pilot_walk.sv
rtl/pilot/cpd_pilot.sv
