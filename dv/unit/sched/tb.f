+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_fifo.sv
rtl/pnj_crc16.sv
rtl/pnj_sched.sv
rtl/pnj_recirc.sv
dv/unit/sched/tb.sv
