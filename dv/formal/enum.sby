[tasks]
bmc
order

[options]
bmc: mode bmc
bmc: depth 22
bmc: skip 21
order: mode bmc
order: depth 22
order: skip 21

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL hsd_pkg.sv hsd_kbest_pkg.sv hsd_enum_list.sv hsd_enum.sv hsd_enum_check.sv enum.sv --top formal_enum
order: read_slang -DFORMAL -DHSD_PROVE_EMISSION_ORDER hsd_pkg.sv hsd_kbest_pkg.sv hsd_enum_list.sv hsd_enum.sv hsd_enum_check.sv enum.sv --top formal_enum
prep -top formal_enum

[files]
../../rtl/hsd_pkg.sv
../../rtl/hsd_kbest_pkg.sv
../../rtl/hsd_enum_list.sv
../../rtl/hsd_enum.sv
hsd_enum_check.sv
enum.sv
