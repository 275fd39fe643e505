+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_nexthop.sv
dv/unit/nexthop/tb.sv
