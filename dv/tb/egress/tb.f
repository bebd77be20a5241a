rtl/hsd_pkg.sv
rtl/hsd_timing.sv
rtl/hsd_egress.sv
dv/tb/egress/tb.sv
