-f dv/tb/top/tb.f
