rtl/hsd_pkg.sv
rtl/hsd_sqr_pkg.sv
rtl/hsd_sincos_table.sv
rtl/hsd_rsqrt_table.sv
rtl/hsd_rsqrt_newton.sv
rtl/hsd_rotate_setup.sv
rtl/hsd_rotate.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/common/tb_stream_bench.sv
dv/tb/rotate/tb.sv
