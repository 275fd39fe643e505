+incdir+rtl
rtl/pnj_pkg.sv
-f dv/common/unit.f
rtl/pnj_alloc_defer.sv
rtl/pnj_alloc_class.sv
rtl/pnj_alloc_release.sv
rtl/pnj_alloc_relist.sv
rtl/pnj_alloc_serve.sv
rtl/pnj_alloc_issue.sv
rtl/pnj_alloc_lost.sv
rtl/pnj_alloc.sv
dv/unit/alloc/tb.sv
