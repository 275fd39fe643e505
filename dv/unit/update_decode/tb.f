+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_update_decode.sv
dv/unit/update_decode/tb.sv
