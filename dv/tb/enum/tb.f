rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_enum.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_harness.sv
dv/tb/enum/tb.sv
