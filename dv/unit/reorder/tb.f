+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_rf_1r1w.sv
rtl/pnj_reorder.sv
dv/unit/reorder/tb.sv
