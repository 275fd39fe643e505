[tasks]
lists
release
answer

[options]
lists: mode bmc
lists: depth 271
release: mode bmc
release: depth 292
answer: mode bmc
answer: depth 290

[engines]
lists: abc bmc3
release: abc bmc3
answer: abc bmc3

[script]
lists: read_slang -D SYNTHESIS -I rtl pnj_pkg.sv pnj_alloc_defer.sv pnj_alloc_lost.sv pnj_alloc_class.sv pnj_alloc_serve.sv pnj_alloc_release.sv pnj_alloc_relist.sv pnj_alloc_issue.sv pnj_alloc.sv alloc_proof.sv
answer: read_slang -D SYNTHESIS -D ANSWER -I rtl pnj_pkg.sv pnj_alloc_defer.sv pnj_alloc_lost.sv pnj_alloc_class.sv pnj_alloc_serve.sv pnj_alloc_release.sv pnj_alloc_relist.sv pnj_alloc_issue.sv pnj_alloc.sv alloc_proof.sv
release: read_slang -D SYNTHESIS -D RELEASE -I rtl pnj_pkg.sv pnj_alloc_defer.sv pnj_alloc_lost.sv pnj_alloc_class.sv pnj_alloc_serve.sv pnj_alloc_release.sv pnj_alloc_relist.sv pnj_alloc_issue.sv pnj_alloc.sv alloc_proof.sv
prep -top alloc_proof

[files]
@BUILD@/formal/alloc/pnj_pkg.sv
rtl/pnj_assert.svh
rtl/pnj_alloc_tags.svh
rtl/pnj_alloc_defer.sv
rtl/pnj_alloc_lost.sv
rtl/pnj_alloc_class.sv
rtl/pnj_alloc_serve.sv
rtl/pnj_alloc_release.sv
rtl/pnj_alloc_relist.sv
rtl/pnj_alloc_issue.sv
rtl/pnj_alloc.sv
dv/formal/alloc/alloc_proof.sv
