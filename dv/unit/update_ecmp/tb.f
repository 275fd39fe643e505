+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_update_ecmp.sv
dv/unit/update_ecmp/tb.sv
