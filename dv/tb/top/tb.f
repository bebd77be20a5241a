+incdir+dv/tb/top
+incdir+dv/tb/common
-f rtl/hsd.f
-f dv/models.f
dv/formal/hsd_latency_check.sv
dv/formal/hsd_latency_bind.sv
dv/tb/common/tb_util_pkg.sv
dv/tb/top/tb_pkg.sv
dv/tb/top/tb_apb_master.sv
dv/tb/top/tb_scoreboard.sv
dv/tb/top/tb_port_checks.sv
dv/tb/top/tb_deadline.sv
dv/tb/top/tb_wait.sv
dv/tb/top/tb_cover.sv
dv/tb/top/tb.sv
