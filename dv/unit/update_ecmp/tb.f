+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_update_ecmp.sv
dv/unit/update_ecmp/tb.sv
