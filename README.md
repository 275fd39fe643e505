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
  through the command port. A host hit wins over any trie match.
- ECMP group writes through the command port. The members are written in pairs into a newly
  allocated block of the member RAM, and one write of the group word swaps in the new base and count.
  The old block is released once that write has left the next-hop resolver. A count of 0 empties the
  group.
- Per-word parity on every RAM, a parity flag per response, per-memory error counters, first-error
  capture and an interrupt. A sweep after reset clears every RAM word that can be read before it is
  written.

The ACL classifier and matcher (lookup side) are in the top level, so every response carries the
ACL answer of the rules in its tables. The ACL rule updater is not built yet. ACL commands complete
with status UNSUPPORTED, so the ACL tables stay empty and no response has an ACL hit.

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
```

Tests listed in `dv/known_failures.txt` are run and reported but do not fail `make test`.

## Measured results

All simulation figures come from the reduced test configuration, seed 1, in the team simulator, and are
printed as `FIGURE` lines by `make figures` (the cases `latency`, `rate_share`, `rate_burst`, `memstats`,
`alloc_fill` and `ecmp_groups` of `dv/tb/tests.txt`). `make figures-full` runs the long versions outside
CI: both rate runs over 200,000 cycles, and the memory runs in the default configuration at 262,144
prefixes. Synthesis figures are the layout-estimate slack at the ASAP7 slow corner; the same runs report
the netlist before buffer repair at -1.7 ns (stage) and -2.9 ns (root), mostly on nets that fan out to
many macro rows, which placement buffers. The whole block has not been synthesized or laid out yet.

The host table figures come from the host fill unit testbench (host updater, slot issuer and host
table with a stand-in scheduler) in the team simulator. The top level was not run at full size. Keys
are random, IPv4 and IPv6 mixed, in one VRF or spread over 4,096 VRFs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Request stall cycles at 77.6% offered load with 500,000 route updates/s, largest recirculated share | 0 over 200,000 cycles | 0 over 200,000 cycles | `make figures-full` (rate_share) |
| Request stall cycles, longest recirculating burst | 0 over 200,000 cycles | 0 over 200,000 cycles | `make figures-full` (rate_burst) |
| Latency of a lookup not recirculated, largest recirculated share | at most 64 cycles | 61 | `make figures-full` (rate_share) |
| Latency of a lookup not recirculated, longest recirculating burst | at most 64 cycles | 65 (missed) | `make figures-full` (rate_burst) |
| Maintenance slots of one route update, most seen in the rate runs | at most 128 | 42 | `make figures-full` (rate_share) |
| Maintenance slots of one ECMP write of 64 members, most seen over 24 rewrites | at most 46 | 36 | `make figures` (ecmp_groups) |
| Occupancy of the failing memory at the first NO_MEMORY under insert and delete churn | at least 85% | 87.4% (seed 2 of `make test`: 83.6%, missed) | `make figures` (alloc_fill) |
| Trie and result bits per IPv4 prefix, /24-concentrated random-step case | at most 96 at 256k prefixes | 98.9 at 200 prefixes, 127.4 at 32,768 in the default configuration (the 256k run was not made) | `make figures` (memstats), `make figures-full FULL_COUNT=32768` |
| Host routes held at the first TABLE_FULL, full size (20,480 entries), seeds 1 to 4, one VRF and spread | at least 16,384 | 17,046 to 17,550 (83.2% to 85.7%) | `make host-fill` |
| Host routes held at the first TABLE_FULL, reduced size (1,024 entries), seeds 1 and 2 | at least 820 | 886 to 945 | `make test` (unit/host_fill) |
| Maintenance slots of one host update, most seen at full size | none set (derived: 68) | 68 | `make host-fill` |
| Cycles of one host update, every slot taken at once (read latency 6 cycles) | none set (derived: 104) | 104 | `make host-fill` (every_slot) |
| Setup slack of one stride-6 stage (S1, full size) at 575 MHz | 0 or more | +32.5 ps | `make synth-stage` |
| Setup slack of the root stage (full size) at 575 MHz | 0 or more | +52.9 ps | `make synth-stage` |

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

## Known issues

- A lookup that is not recirculated can take 65 cycles under the longest recirculating burst of the
  no-stall envelope (target 64). Sending recirculations straight into S1 and owing an idle slot only for
  a displaced slot did not close it; 61 cycles is the figure at the largest recirculated share.
- After the first NO_MEMORY in a compact RAM, some IPv6 route deletes complete NO_MEMORY
  (`tb/exhaustion_mid_insert`), where a delete must always complete. The keep-wide fallback of the
  specification does not yet cover this case.
- Under insert and delete churn the first NO_MEMORY came at 83.6% occupancy with seed 2 of
  `tb/alloc_fill`, under the 85% target (87.4% with seed 1).
- The worst route update derived in `doc/architecture.rst` costs 134 maintenance slots, over the
  128-slot target; the most measured so far is 42.
- ACL commands complete UNSUPPORTED (updater not built), so `tb/acl_rules`, `tb/mixed_churn` and
  `tb/reset_random_point_tables` fail. They are listed in `dv/known_failures.txt`.
- The 256k-prefix memory run has not been made. Loading through the command port takes about 340
  cycles a prefix, so a 256k case takes about 88 million cycles, about four hours in the team simulator.
  The largest run made, 32,768 prefixes of the /24-concentrated random-step case, took 127.4 bits per
  prefix. The step of the random value distribution scales with the count, so a smaller table is not a
  scaled copy of the 256k one, and this figure does not predict the 256k one.
- Not run yet: line and branch coverage, formal proofs, place and route, equivalence checking and a
  gate-level test.
