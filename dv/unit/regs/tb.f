+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_regs.sv
dv/unit/regs/tb.sv
