rtl/hsd_pkg.sv
