+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_host_pkg.sv
rtl/pnj_update_host_pkg.sv
rtl/pnj_crc16.sv
rtl/pnj_update_host_search.sv
rtl/pnj_update_host_slot.sv
rtl/pnj_update_host.sv
dv/unit/update_host/tb.sv
