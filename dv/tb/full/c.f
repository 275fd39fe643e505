-f dv/tb/c.f
