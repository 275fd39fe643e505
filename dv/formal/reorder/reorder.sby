[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -I rtl pnj_pkg.sv pnj_rf_1r1w.sv pnj_reorder.sv reorder_proof.sv
prep -top reorder_proof

[files]
@BUILD@/formal/pnj_pkg.sv
rtl/pnj_assert.svh
rtl/pnj_rf_1r1w.sv
rtl/pnj_reorder.sv
dv/formal/reorder/reorder_proof.sv
