+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
dv/common/pnj_unit_slots.sv
rtl/pnj_host_pkg.sv
rtl/pnj_update_host_pkg.sv
rtl/pnj_crc16.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_host_table.sv
rtl/pnj_update_slots.sv
rtl/pnj_update_host_search.sv
rtl/pnj_update_host_slot.sv
rtl/pnj_update_host.sv
dv/unit/host_fill/tb.sv
