rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
rtl/hsd_chstore.sv
dv/formal/hsd_chstore_check.sv
dv/formal/hsd_chstore_bind.sv
rtl/hsd_ru_walk.sv
rtl/hsd_ingress_channel.sv
rtl/hsd_ingress_pkg.sv
rtl/hsd_ingress_tag_compare.sv
rtl/hsd_ingress_pairing.sv
rtl/hsd_ingress_apriori.sv
rtl/hsd_ingress_front.sv
rtl/hsd_ingress_data.sv
rtl/hsd_ingress.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
dv/tb/chstore/chstore_env.sv
dv/tb/chstore/ram_check.sv
dv/tb/chstore/tb.sv
