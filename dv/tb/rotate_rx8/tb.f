+define+HSD_RX8_BUILD
-f dv/tb/rotate/tb.f
