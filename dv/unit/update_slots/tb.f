+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_update_slots.sv
dv/unit/update_slots/tb.sv
