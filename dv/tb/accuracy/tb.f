+incdir+dv/tb/common
-f rtl/hsd.f
-f dv/models.f
dv/tb/common/tb_util_pkg.sv
dv/tb/accuracy/tb.sv
