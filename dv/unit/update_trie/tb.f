+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_update_trie_pkg.sv
rtl/pnj_update_node.sv
rtl/pnj_update_locate.sv
rtl/pnj_update_view.sv
rtl/pnj_update_shape.sv
rtl/pnj_update_walk.sv
rtl/pnj_update_spine.sv
rtl/pnj_update_step.sv
rtl/pnj_update_plan.sv
rtl/pnj_update_blocks.sv
rtl/pnj_update_word.sv
rtl/pnj_update_build.sv
rtl/pnj_update_trie.sv
dv/unit/update_trie/tb.sv
