+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_update_ecmp.sv
dv/unit/update_ecmp/tb.sv
