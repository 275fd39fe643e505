+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_vrf_table.sv
rtl/pnj_result_stage.sv
dv/unit/vrf_result/tb.sv
