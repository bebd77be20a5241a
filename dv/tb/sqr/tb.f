rtl/hsd_pkg.sv
rtl/hsd_sqr_pkg.sv
rtl/hsd_rsqrt_table.sv
rtl/hsd_rsqrt_newton.sv
rtl/hsd_sqr_delay.sv
rtl/hsd_sqr_rsqrt.sv
rtl/hsd_sqr_scale.sv
rtl/hsd_sqr_round.sv
rtl/hsd_sqr_rot_complex.sv
rtl/hsd_sqr_rot_real.sv
rtl/hsd_sqr_rot_noise.sv
rtl/hsd_sqr_noise.sv
rtl/hsd_sqr_norm.sv
rtl/hsd_sqr_sort.sv
rtl/hsd_sqr_column.sv
rtl/hsd_sqr_merge.sv
rtl/hsd_sqr_downdate.sv
rtl/hsd_sqr.sv
dv/tb/sqr/tb.sv
