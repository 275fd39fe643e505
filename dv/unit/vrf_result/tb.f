+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_vrf_table.sv
rtl/pnj_result_stage.sv
dv/unit/vrf_result/tb.sv
