+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_nexthop.sv
dv/unit/nexthop/tb.sv
