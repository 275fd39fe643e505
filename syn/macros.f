+define+PNJ_ASAP7_MACROS
rtl/pnj_ram_tile.sv
rtl/pnj_ram_macro_array.sv
rtl/pnj_rf_macro_array.sv
