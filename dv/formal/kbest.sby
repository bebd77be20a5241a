[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 24
bmc: skip 22

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL hsd_pkg.sv hsd_kbest_pkg.sv hsd_list_advance.sv hsd_kbest_step.sv hsd_kbest.sv hsd_kbest_check.sv kbest.sv --top formal_kbest
prep -top formal_kbest

[files]
../../rtl/hsd_pkg.sv
../../rtl/hsd_kbest_pkg.sv
../../rtl/hsd_list_advance.sv
../../rtl/hsd_kbest_step.sv
../../rtl/hsd_kbest.sv
hsd_kbest_check.sv
kbest.sv
