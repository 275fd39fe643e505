[tasks]
credit
order
bound

[options]
credit: mode prove
credit: depth 8
order: mode bmc
order: depth 28
bound: mode bmc
bound: depth 24

[engines]
credit: smtbmc yices
order: abc bmc3
bound: abc bmc3

[script]
credit: read_slang -D SYNTHESIS -I rtl pnj_pkg.sv pnj_fifo.sv pnj_crc16.sv pnj_sched.sv sched_proof.sv
order: read_slang -D SYNTHESIS -D ORDER -I rtl pnj_pkg.sv pnj_fifo.sv pnj_crc16.sv pnj_sched.sv sched_proof.sv
bound: read_slang -D SYNTHESIS -D BOUND -I rtl pnj_pkg.sv pnj_fifo.sv pnj_crc16.sv pnj_sched.sv sched_proof.sv
prep -top sched_proof

[files]
@BUILD@/formal/pnj_pkg.sv
rtl/pnj_assert.svh
rtl/pnj_fifo.sv
rtl/pnj_crc16.sv
rtl/pnj_sched.sv
dv/formal/sched/sched_proof.sv
