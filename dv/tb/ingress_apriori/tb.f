rtl/hsd_pkg.sv
rtl/hsd_ingress_apriori.sv
dv/tb/ingress_apriori/tb.sv
