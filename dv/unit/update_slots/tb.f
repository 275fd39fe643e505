+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_update_slots.sv
dv/unit/update_slots/tb.sv
