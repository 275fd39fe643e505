+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_rf_1r1w.sv
rtl/pnj_reorder.sv
dv/unit/reorder/tb.sv
