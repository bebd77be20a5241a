rtl/hsd_pkg.sv
rtl/hsd_llr.sv
dv/tb/llr/tb.sv
