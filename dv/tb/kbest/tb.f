+incdir+dv/tb/common
rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_list_advance.sv
rtl/hsd_kbest_step.sv
rtl/hsd_kbest.sv
dv/formal/hsd_kbest_check.sv
dv/formal/hsd_kbest_bind.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_tree_pkg.sv
dv/tb/common/tb_harness.sv
dv/tb/kbest/tb.sv
