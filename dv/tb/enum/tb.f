rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_enum.sv
dv/tb/enum/tb.sv
