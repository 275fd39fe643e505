+incdir+rtl
rtl/pnj_pkg.sv
rtl/pnj_rst_sync.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_rf_1r1w.sv
