rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
-f dv/models.f
rtl/hsd_regs_counters.sv
rtl/hsd_regs_ru.sv
rtl/hsd_regs.sv
rtl/hsd_ru_walk.sv
dv/tb/regs/tb.sv
