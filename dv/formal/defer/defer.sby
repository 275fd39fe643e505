[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl pnj_pkg.sv pnj_alloc_defer.sv defer_proof.sv
prep -top defer_proof

[files]
rtl/pnj_pkg.sv
rtl/pnj_assert.svh
rtl/pnj_alloc_defer.sv
dv/formal/defer/defer_proof.sv
