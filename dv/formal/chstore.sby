[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL hsd_pkg.sv hsd_ram_sp.sv ram_model.sv hsd_chstore.sv chstore.sv --top formal_chstore
prep -top formal_chstore
setundef -undriven -anyseq

[files]
../../rtl/hsd_pkg.sv
../../rtl/hsd_ram_sp.sv
../../rtl/hsd_chstore.sv
ram_model.sv
chstore.sv
