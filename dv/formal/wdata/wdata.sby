[tasks]
credit
data

[options]
credit: mode prove
data: mode bmc
data: depth 13

[engines]
credit: abc pdr
data: smtbmc bitwuzla

[script]
credit: read_slang -D SYNTHESIS -I rtl pnj_pkg.sv pnj_fifo.sv pnj_update_slots.sv wdata_proof.sv
data: read_slang -D SYNTHESIS -D DATA -I rtl pnj_pkg.sv pnj_fifo.sv pnj_update_slots.sv wdata_proof.sv
prep -top wdata_proof

[files]
rtl/pnj_pkg.sv
rtl/pnj_assert.svh
rtl/pnj_fifo.sv
rtl/pnj_update_slots.sv
dv/formal/wdata/wdata_proof.sv
