[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL hsd_pkg.sv hsd_timing.sv hsd_egress.sv hsd_latency_check.sv latency.sv --top formal_latency
prep -top formal_latency

[files]
../../rtl/hsd_pkg.sv
../../rtl/hsd_timing.sv
../../rtl/hsd_egress.sv
hsd_latency_check.sv
latency.sv
