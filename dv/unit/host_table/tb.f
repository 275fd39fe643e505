+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_host_pkg.sv
rtl/pnj_crc16.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_host_table.sv
dv/unit/host_table/tb.sv
