+define+HSD_REDUCED_BUILD
-f dv/tb/regs/tb.f
