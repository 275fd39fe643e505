+define+PNJ_HOST_FULL
-f dv/unit/host_fill/tb.f
