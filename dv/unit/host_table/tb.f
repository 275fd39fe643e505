+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_host_pkg.sv
rtl/pnj_crc16.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_host_table.sv
dv/unit/host_table/tb.sv
