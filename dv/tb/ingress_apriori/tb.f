rtl/hsd_pkg.sv
rtl/hsd_ingress_pkg.sv
rtl/hsd_ingress_tag_compare.sv
rtl/hsd_ingress_pairing.sv
rtl/hsd_ingress_apriori.sv
rtl/hsd_ru_walk.sv
rtl/hsd_ingress_front.sv
rtl/hsd_ingress_data.sv
rtl/hsd_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/tb/ingress_apriori/ram_1r1w_check.sv
dv/tb/ingress_apriori/tb.sv
