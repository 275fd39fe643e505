+incdir+rtl
+define+PNJ_ASAP7_MACROS
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_rst_sync.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_rf_1r1w.sv
rtl/pnj_ram_tile.sv
rtl/pnj_ram_macro_array.sv
rtl/pnj_rf_macro_array.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_128x64.sv
dv/unit/prim/tb_fifo.sv
dv/unit/prim/tb_ram.sv
dv/unit/prim/tb_tiles.sv
dv/unit/prim/tb_rf.sv
dv/unit/prim/tb_rst_sync.sv
dv/unit/prim/tb.sv
