+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_update_decode.sv
dv/unit/update_decode/tb.sv
