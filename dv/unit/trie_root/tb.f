+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_trie_count.sv
rtl/pnj_trie_root.sv
dv/unit/trie_root/root_bench.sv
dv/unit/trie_root/tb.sv
