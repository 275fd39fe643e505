+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_regs.sv
dv/unit/regs/tb.sv
