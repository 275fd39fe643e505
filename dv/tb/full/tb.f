-f dv/tb/tb.f
-GReduced=0
