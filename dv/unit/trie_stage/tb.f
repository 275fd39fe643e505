+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_fifo.sv
rtl/pnj_ram_sp.sv
rtl/pnj_trie_count.sv
rtl/pnj_stage_mem.sv
rtl/pnj_trie_wide.sv
rtl/pnj_trie_compact.sv
rtl/pnj_trie_stage.sv
dv/unit/trie_stage/stage_bench.sv
dv/unit/trie_stage/tb.sv
