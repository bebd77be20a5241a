+incdir+dv/tb/common
-f rtl/hsd.f
-f dv/models.f
dv/tb/accuracy/tb.sv
