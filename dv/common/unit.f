+incdir+dv/common
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_watchdog.sv
