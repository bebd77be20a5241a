rtl/hsd_pkg.sv
rtl/hsd_llr.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_stream_bench.sv
dv/tb/llr/tb.sv
