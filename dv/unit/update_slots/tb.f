+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_update_slots.sv
dv/unit/update_slots/tb.sv
