+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_fifo.sv
rtl/pnj_crc16.sv
rtl/pnj_sched.sv
rtl/pnj_recirc.sv
dv/unit/sched/tb.sv
