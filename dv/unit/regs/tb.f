+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_regs.sv
dv/unit/regs/tb.sv
