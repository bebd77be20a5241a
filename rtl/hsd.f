rtl/hsd_pkg.sv
rtl/hsd_sqr_pkg.sv
rtl/hsd_kbest_pkg.sv
rtl/hsd_ingress_pkg.sv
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
rtl/hsd_ram_sp.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_chstore.sv
rtl/hsd_ru_walk.sv
rtl/hsd_ingress_channel.sv
rtl/hsd_ingress_tag_compare.sv
rtl/hsd_ingress_pairing.sv
rtl/hsd_ingress_apriori.sv
rtl/hsd_ingress_front.sv
rtl/hsd_ingress_data.sv
rtl/hsd_apriori_buffer.sv
rtl/hsd_ingress.sv
rtl/hsd_sincos_table.sv
rtl/hsd_rotate_setup.sv
rtl/hsd_rotate.sv
rtl/hsd_list_advance.sv
rtl/hsd_enum_list.sv
rtl/hsd_enum.sv
rtl/hsd_kbest_step.sv
rtl/hsd_kbest.sv
rtl/hsd_tree.sv
rtl/hsd_llr.sv
rtl/hsd_egress.sv
rtl/hsd_timing.sv
rtl/hsd_regs_counters.sv
rtl/hsd_regs_ru.sv
rtl/hsd_regs.sv
rtl/hsd_top.sv
