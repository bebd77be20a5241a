+incdir+dv/tb/common
rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_list_advance.sv
rtl/hsd_kbest_step.sv
rtl/hsd_kbest.sv
rtl/hsd_enum_list.sv
rtl/hsd_enum.sv
rtl/hsd_tree.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_tree_pkg.sv
dv/tb/common/tb_harness.sv
dv/tb/tree/tb.sv
