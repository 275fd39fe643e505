+incdir+rtl
rtl/pnj_pkg.sv
dv/common/pnj_unit_pkg.sv
dv/common/pnj_unit_clock.sv
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_trie_count.sv
rtl/pnj_trie_root.sv
dv/unit/trie_root/root_bench.sv
dv/unit/trie_root/tb.sv
