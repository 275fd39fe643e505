+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_nexthop.sv
dv/unit/nexthop/tb.sv
