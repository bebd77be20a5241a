+define+HSD_RX8_BUILD
-f dv/tb/regs/tb.f
