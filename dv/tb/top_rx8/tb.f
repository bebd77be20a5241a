+define+HSD_RX8_BUILD
-f dv/tb/top/tb.f
