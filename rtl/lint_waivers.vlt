`verilator_config

lint_off -rule UNUSEDPARAM -file "*_pkg.sv"  // package constants also serve the model and testbenches, so the rtl reads only some
lint_off -rule MULTIDRIVEN -file "*dv/models/*"  // macro models fill memory and output with noise at time zero, never shipped
