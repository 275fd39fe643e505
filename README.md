# Panaji LPM

An IPv4/IPv6 route and ACL lookup engine for one 300 Gb/s slice of a service-provider edge router. It
takes one lookup per clock at 575 MHz, finds the longest matching route per VRF and family in a tree
bitmap trie, and resolves ECMP groups to a next hop. Route updates arrive as commands and are applied in
hardware by copy-on-write: every change is built in free memory and made live by one word written in
place, so a lookup sees each update entirely or not at all and never stalls for it.

```
 lookup req ─► sched ─► VRF ─► S0 root ─► merge ─► S1 … S10 ─► split ─► result ─► reorder ─► next hop ─► response
   (valid/     │  ▲                        ▲                    │                    ▲
    ready)     │  └── idle bubble ◄────────┴──── recirculation ◄┘ (IPv6 past bit 68)  │
               │                                                                      │
               └─► admission record (tag, ECMP hash, host, ACL) ──────────────────────┘

 command ─► decode ─► trie updater ─┬─► slot issuer ─► sched (maintenance slots ride the pipeline)
 (AXI4-S)      │       allocator ───┘        │
               ◄── completion                 └─► write-data bus ─► every RAM's write-data FIFO
 APB ─► registers, counters, error capture, interrupt
```

The specification is in `doc/`: `interface.rst` (ports, commands, registers, lookup semantics and
ordering), `architecture.rst` (units, node formats, slot protocol, allocator, memory table),
`verification.rst` (test plan) and `design_review.rst`. Software sees the block through
`sw/pnj_regs.h`. The team tools and the step each runs are described in `tools/README.rst`.

## Features

Built and tested at the top level:

- Lookup pipeline: scheduler with reorder credits and a forced maintenance share, VRF table, stride-8
  root with per-chunk bases, ten stride-6 stages (wide, compact leaf, chain and tail nodes, two cycles
  each), IPv6 recirculation merged at S1, result stage, 128-entry reorder buffer, ECMP resolver.
- Route add and delete through the command port, IPv4 and IPv6, in a canonical trie shape, with
  copy-on-write commit, parity barrier, deferred free on retirement of the commit slot, and a coalescing
  allocator per memory with a reserve for deletes.
- Host routes (/32 and /128) in a two-way cuckoo table with an eight-entry stash, added and deleted
  through the command port. A full pair of buckets starts a breadth-first search of up to four moves
  for a free entry. A host hit wins over any trie match.
- ECMP group writes through the command port. The members are written in pairs into a newly
  allocated block of the member RAM, and one write of the group word swaps in the new base and count.
  The old block is released once that write has left the next-hop resolver. A count of 0 empties the
  group.
- Per-word parity on every RAM, a parity flag per response, per-memory error counters, first-error
  capture and an interrupt. A sweep after reset clears every RAM word that can be read before it is
  written.

- ACL of 1,024 rules: classifier by binary search on ranges per address and port field, class
  vectors, first match by lowest index. Rules are written and deleted through the command port by
  boundary insert and release, with the rule-valid bit as the commit, and a write that fails leaves
  the tables as they were.

## Build and test

```
.ci/run                  # what CI runs: make lint test elab mutants
make lint                # Verilator -Wall and slang on every shipped file list
make test                # unit and top-level tests, two seeds, in Verilator and the team simulator
make elab                # synthesis lint: no latch, loop, undriven or multiply driven net
make mutants             # the mutation table in dv/mutants/mutants.tsv
make model               # Murphi models of the slot protocol (outside CI)
make synth-stage         # one trie stage and the root, alone, at 575 MHz
make host-fill           # the host table filled at full size, four seeds (outside CI)
make synth               # the whole block at full size, with its macros per RAM (outside CI)
make synth-units         # the scheduler and the next-hop resolver, each alone, at 575 MHz
```

The top-level cases run in the reduced configuration, except `tb/full/full_size`, which runs the
shipped one.

Tests listed in `dv/known_failures.txt` are run and reported but do not fail `make test`.

## Measured results

All simulation figures come from the reduced test configuration, seed 1, in the team simulator, and are
printed as `FIGURE` lines by `make figures` (the cases `latency`, `rate_share`, `rate_burst`, `memstats`,
`alloc_fill`, `ecmp_groups` and `slots_worst_shape` of `dv/tb/tests.txt`). `make figures-full` runs the long versions outside
CI: both rate runs over 200,000 cycles, and the memory runs in the default configuration at 262,144
prefixes. Synthesis figures are the layout-estimate slack at the ASAP7
slow corner; the same runs report the netlist before buffer repair at -1.5 ns (stage), -3.0 ns
(root) and -0.8 ns (next-hop resolver), mostly on nets that fan out to many macro rows, which placement buffers. The whole block has
been synthesized (see Synthesis below) but not laid out.

The host table figures come from the host fill unit testbench (host updater, slot issuer and host
table with a stand-in scheduler) in the team simulator. The top level was not run at full size. Keys
are random, IPv4 and IPv6 mixed, in one VRF or spread over 4,096 VRFs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Request stall cycles at 77.6% offered load with 500,000 route updates/s, largest recirculated share | 0 over 200,000 cycles | 0 over 50,000 cycles | `make figures` (rate_share) |
| Request stall cycles, longest recirculating burst | 0 over 200,000 cycles | 0 over 50,000 cycles | `make figures` (rate_burst) |
| Latency of a lookup not recirculated, largest recirculated share | at most 64 cycles | 60 | `make figures` (rate_share) |
| Latency of a lookup not recirculated, longest recirculating burst | at most 64 cycles | 64 | `make figures` (latency, rate_burst) |
| Maintenance slots of one route update, most seen in the rate runs | at most 128 | 34 | `make figures` (rate_share) |
| Maintenance slots of one ECMP write of 64 members, most seen over 24 rewrites | at most 46 | 38 | `make figures` (ecmp_groups) |
| Maintenance slots of the worst route update shape (122 derived) | at most 128 | 94 | `make figures` (slots_worst_shape) |
| Occupancy of the failing memory at the first NO_MEMORY under insert and delete churn | at least 85% | 84.9% (missed; seed 2 of `make test`: 85.7%) | `make figures` (alloc_fill) |
| Trie and result bits per IPv4 prefix, /24-concentrated random-step case | at most 96 at 256k prefixes | 98.9 at 200 prefixes (the 256k run was not made) | `make figures` (memstats) |
| Host routes held at the first TABLE_FULL, full size (20,480 entries), seeds 1 to 4, one VRF and spread | at least 16,384 | 17,219 to 17,406 (84.1% to 85.0%) | `make host-fill` |
| Host routes held at the first TABLE_FULL, reduced size (1,024 entries), seeds 1 and 2 | at least 820 | 900 to 932 | `make test` (unit/host_fill) |
| Maintenance slots of one host update, most seen at full size | none set (derived: 71) | 71 | `make host-fill` |
| Cycles of one host update, every slot taken at once (read latency 6 cycles) | none set (derived: 116) | 116 | `make host-fill` (every_slot) |
| Setup slack of one stride-6 stage (S1, full size) at 575 MHz | 0 or more | +22.6 ps | `make synth-stage` |
| Setup slack of the root stage (full size) at 575 MHz | 0 or more | +34.4 ps | `make synth-stage` |
| Setup slack of the whole block (full size) at 575 MHz | 0 or more | +1.9 ps | `make synth` |
| Setup slack of the host updater (full size) at 575 MHz | 0 or more | +24.1 ps (+82.5 ps on the netlist before repair) | `make build/synth/pnj_update_host.log` |
| Setup slack of the scheduler at 575 MHz | 0 or more | +4.9 ps | `make synth-units` |
| Setup slack of the next-hop resolver (full size) at 575 MHz | 0 or more | +6.9 ps | `make synth-units` |

The memory-per-prefix line of every one of the nine IPv4 cases and of the IPv6 cases is printed by the
same run, at 200 prefixes each. `make figures-full FULL_COUNT=4096` gives the nine IPv4 cases at 4,096
prefixes in the default configuration:

| IPv4 case | Trie and result bits per prefix at 4,096 prefixes |
|---|---|
| constant, one-sided | 32.2 |
| constant, constant step | 66.9 |
| constant, random step | 80.9 |
| /24-concentrated, one-sided | 44.7 |
| /24-concentrated, constant step | 66.8 |
| /24-concentrated, random step | 79.1 |
| random, one-sided | 63.6 |
| random, constant step | 59.2 |
| random, random step | 63.7 |

## Synthesis

`make synth` synthesizes `pnj_lpm` flat in the shipped configuration (`Reduced = 0`) at the ASAP7 slow
corner with RVT cells and the platform's RAM macros, constrained to 575 MHz by `syn/pnj.sdc`, and then
lists the macros of every RAM (`syn/macro_table.py`). It is not part of CI, because the run takes over
half an hour and about 8 GB. The commands and the run's own figures are in `tools/`.

| Figure | Value |
|---|---|
| Cells | 1,202,143, of which 227,208 are registers |
| Standard-cell area | 179,112 um2 |
| Macros | 1,414 (944 x 2048x39, 462 x 256x256, 8 x 128x64 register file) |
| Macro area | 4,439,612 um2 |
| Total cell area | 4,618,725 um2 |
| Macro bits | 105.7 Mbit, which hold the 78.3 Mbit of stored words of the macro map |
| Worst setup slack, layout estimate | +1.9 ps |
| Worst setup slack, netlist before buffer repair | -3,288.2 ps |

The worst path by the layout estimate runs in S1, from the row select register of the wide RAM's read
mux (bank 0) through the 57-row mux, the bitmap count and the child address add into the stage output
register. The next three, at +22.3 to +26.7 ps, are the same path in S1 and S2, so every other path
between registers has at least 26.7 ps, and every path from an input at least 88 ps. On the netlist before repair the worst path is the copy path of
S2, from the wide RAM's read mux through the write-data parity into the compact RAM's write data, over
two nets that each fan out to the 54 macro rows of a bank, which placement buffers.

Macros per RAM, against the macro map of the architecture:

| RAM | Macros | Map | Macro bits | Macro area (um2) |
|---|---|---|---|---|
| VRF table | 4 x 2048x39 | 4 | 319,488 | 13,415 |
| root pool | 152 x 256x256 | 152 | 9,961,472 | 418,286 |
| wide S1 | 114 x 256x256 | 114 | 7,471,104 | 313,715 |
| wide S2 | 86 x 256x256 | 86 | 5,636,096 | 236,662 |
| wide S3 | 38 x 256x256 | 38 | 2,490,368 | 104,572 |
| wide S4 to S10 | 14 x 256x256 | 14 (2 each) | 917,504 | 38,527 |
| compact S1 | 324 x 2048x39 | 324 | 25,878,528 | 1,086,650 |
| compact S2 | 108 x 2048x39 | 108 | 8,626,176 | 362,217 |
| compact S3 | 324 x 2048x39 | 324 | 25,878,528 | 1,086,650 |
| compact S4 | 60 x 2048x39 | 60 | 4,792,320 | 201,231 |
| compact S5 | 16 x 2048x39 | 16 | 1,277,952 | 53,662 |
| compact S6, S7 | 24 x 2048x39 | 24 (12 each) | 1,916,928 | 80,493 |
| compact S8 to S10 | 12 x 2048x39 | 12 (4 each) | 958,464 | 40,246 |
| result | 10 x 2048x39 | 10 | 798,720 | 33,539 |
| ECMP group | 1 x 2048x39 | 1 | 79,872 | 3,354 |
| ECMP member | 6 x 2048x39 | 5 | 479,232 | 20,123 |
| host way 0, 1 | 54 x 2048x39 | 54 (27 each) | 4,313,088 | 181,108 |
| ACL address levels | 8 x 256x256 | 8 (4 per field) | 524,288 | 22,015 |
| ACL port levels | 6 x 128x64 | 6 (3 per field) | 49,152 | 1,651 |
| ACL vectors | 40 x 256x256 | 40 (10 per field) | 2,621,440 | 110,075 |
| ACL protocol vector | 5 x 256x256 | 5 | 327,680 | 13,759 |
| ACL DSCP vector | 5 x 256x256 | 5 | 327,680 | 13,759 |
| ACL action | 1 x 2048x39 | 1 | 79,872 | 3,354 |
| reorder buffer | 2 x 128x64 | 1 x 128x64 | 16,384 | 550 |

The compact RAMs hold 51-bit words in two 39-bit macros, so a third of their macro bits is unused, as
the map states.

## Known issues

- Under insert and delete churn the first NO_MEMORY came at 84.9% occupancy with seed 1 of
  `tb/alloc_fill`, under the 85% target. Seed 2 gives 85.7%, and seeds 3 to 6, run by hand, give
  89.9%, 84.7%, 84.4% and 86.3%.
- The whole block meets 575 MHz by only 1.9 ps by the layout estimate, on the wide RAM read path of S1
  and S2. Placement has not been run to confirm it.
- The ECMP member RAM is built as two banks of 5,120 words, three 2048x39 macros each, where the macro
  map has one bank of five macros. The reorder buffer's side RAM has a word wider than 64 bits and takes
  two 128x64 register files, where the map has one.
- The 256k-prefix memory run has not been made. Loading through the command port takes about 340
  cycles a prefix, so a 256k case takes about 88 million cycles, about four hours in the team simulator.
  The largest run made, 32,768 prefixes of the /24-concentrated random-step case, took 127.4 bits per
  prefix. The step of the random value distribution scales with the count, so a smaller table is not a
  scaled copy of the 256k one, and this figure does not predict the 256k one.
- Not run yet: line and branch coverage, formal proofs, place and route, equivalence checking of the
  netlist and a gate-level test.
