rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_list_advance.sv
rtl/hsd_kbest_step.sv
rtl/hsd_kbest.sv
dv/tb/kbest/tb.sv
