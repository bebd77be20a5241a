+define+HSD_RX8_BUILD
-f dv/tb/chstore/tb.f
