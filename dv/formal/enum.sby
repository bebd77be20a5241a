[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 19
bmc: skip 18

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL hsd_pkg.sv hsd_kbest_pkg.sv hsd_list_advance.sv hsd_enum.sv hsd_enum_check.sv enum.sv --top formal_enum
prep -top formal_enum

[files]
../../rtl/hsd_pkg.sv
../../rtl/hsd_kbest_pkg.sv
../../rtl/hsd_list_advance.sv
../../rtl/hsd_enum.sv
hsd_enum_check.sv
enum.sv
