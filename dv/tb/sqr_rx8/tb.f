+define+HSD_RX8_BUILD
-f dv/tb/sqr/tb.f
