+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_host_pkg.sv
rtl/pnj_update_host_pkg.sv
rtl/pnj_crc16.sv
rtl/pnj_update_host_search.sv
rtl/pnj_update_host_slot.sv
rtl/pnj_update_host.sv
dv/unit/update_host/tb.sv
