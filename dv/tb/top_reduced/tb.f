+define+HSD_REDUCED_BUILD
-f dv/tb/top/tb.f
