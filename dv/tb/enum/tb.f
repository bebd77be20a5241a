+incdir+dv/tb/common
rtl/hsd_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_enum_list.sv
rtl/hsd_enum.sv
dv/formal/hsd_enum_check.sv
dv/formal/hsd_enum_bind.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_tree_pkg.sv
dv/tb/common/tb_harness.sv
dv/tb/enum/tb.sv
