# Panaji LPM

An IPv4/IPv6 route and ACL lookup engine for one 300 Gb/s slice of a service-provider edge router. It
takes one lookup per clock at 575 MHz, finds the longest matching route per VRF and family in a tree
bitmap trie, checks a host table of /32 and /128 routes, classifies the five-tuple against 1,024 ACL
rules, and resolves ECMP groups to a next hop. Updates arrive as commands and are applied in hardware:
a route change is built in free memory by copy-on-write and made live by one word written in place,
so a lookup sees each update entirely or not at all and never stalls for it.

```
 lookup req ─► sched ─► VRF ─► S0 root ─► merge ─► S1 … S10 ─► split ─► result ─► reorder ─► next hop ─► response
   (valid/     │  ▲                        ▲                    │                    ▲
    ready)     │  └── idle bubble ◄────────┴──── recirculation ◄┘ (IPv6 past bit 68)  │
               │                                                                      │
               ├─► host table (two-way cuckoo, stash) ────────────────────────────────┤
               └─► ACL classifier ─► class vectors ─► first match ────────────────────┘

 command ─► decode ─┬─► trie updater ──┬─► allocator
 (AXI4-S)     ▲     ├─► ECMP updater ──┘      │
              │     ├─► host updater          │
              │     └─► ACL rule updater      │
              │            │                  │
              └ completion └─► slot issuer ◄──┘ ─► sched (maintenance slots ride the pipeline)
                                   └─► write-data bus ─► every RAM's write-data FIFO
 APB ─► registers, counters, error capture, interrupt
```

The specification is in `doc/`: `interface.rst` (ports, commands, registers, lookup semantics and
ordering), `architecture.rst` (units, node formats, slot protocol, updaters, allocator, memory table),
`verification.rst` (test plan) and `design_review.rst`. Software sees the block through
`sw/pnj_regs.h`. The team tools and the step each runs are described in `tools/README.rst`.

The block is not released. What holds it back:

- S1 at its shipped size misses 575 MHz by 2.8 ns once routed with its RAM tiles as blocks, and no
  floorplan of its tiles closes it without a further cycle in the crossing of its macro field. The
  root stage at its shipped size misses it by 2.3 ns once routed with its tiles as blocks.
- The ACL matcher with its fields as blocks misses 575 MHz by 948.6 ps, the ACL classifier
  misses 575 MHz by 325.5 ps with its searches as blocks, the trie updater's walk and plan do not
  route as blocks, the allocator with its blocks misses by 3.7 ns and does not route, and the
  updater, the ACL block and the top level have not been laid out.
- Both capacity cases complete every add and answer every lookup, but leave several memories a little
  over the occupancy of the capacity derivation.
- Under the churn of `tb/alloc_churn_wide` the first NO_MEMORY, in wide S1, comes at 72.7% to 79.3%,
  under the 85% target, in every run: the arrays there reach an eighth of the memory, and no design
  reviewed, a compactor of live arrays included, reaches 85% there (design review DR-92 to DR-94). `tb/alloc_fill` misses the target by
  two words in one of six seeds (84.9%). The churn of compact S2 in `tb/alloc_churn` meets it.
- A route delete that finds no room in a node memory runs in place, and a word it leaves inside an
  array, below one that holds a route, stays until an update reaches it or a later delete trims it
  from the end of the array. Below a depth-10 node such a word, or a node kept wide where the
  canonical shape has a tail, makes IPv6 lookups recirculate (DR-95 to DR-98). The 128-slot bound of a route update holds only while its single words
  are allocated from the single region.
- Every output now has a minimum delay of -20 ps. Every unit that passed before was laid out again
  with it on its RTL as it stands and passes, proven equal to its RTL, but S1, which now routes with
  no DRC violation and misses the clock.
- The latency bound inside the no-stall envelope meets the 64-cycle target with no margin and rests
  on a search in a cycle model.

Known issues lists these and the rest.

## Features

Built and tested at the top level:

- Lookup pipeline: scheduler with reorder credits, admission from the port when no lookup waits and a
  forced maintenance share, VRF table, stride-8 root with per-chunk bases, ten stride-6 stages (wide,
  compact leaf, chain and tail nodes, two cycles each), IPv6 recirculation merged at S1, result stage,
  128-entry reorder buffer, ECMP resolver. An idle slot is owed to a recirculation only when the idle
  slots already on their way to the merge cannot empty the merge FIFO.
- Macro arrays built of tiles of four macro rows, each with its own row decode and its own registered
  hit and row select, so that a cycle of a stage crosses its macro field once. The stages and the root
  add a base to a count of at most 63 by carry select. Copy writes take their word from the stage's copy
  register only, in a bank-paired order that keeps a copy at `n + 2` slots.
- Route add and delete through the command port, IPv4 and IPv6, in a canonical trie shape, with
  copy-on-write commit, parity barrier, deferred free on retirement of the commit slot, and a coalescing
  allocator per memory. A delete that finds no room in a node memory rewrites its path in place and
  trims the words left holding nothing from the ends of their arrays, and the result RAM keeps a
  reserve for deletes in its gap. Allocator refill reads ride in the trie updater's write-only slots.
- Host routes (/32 and /128) in a two-way cuckoo table with an eight-entry stash. A full pair of
  buckets starts a breadth-first search of up to four moves for a free entry, and every key stays
  findable during a move. A host hit wins over any trie match.
- ECMP group writes. The members are written in pairs into a newly allocated block of the member RAM,
  one write of the group word swaps in the new base and count, and the old block is released once that
  write has left the next-hop resolver. A count of 0 empties the group.
- ACL of 1,024 rules: classifier by binary search on ranges per address and port field, protocol and
  DSCP tables, class vectors ANDed with the rule-valid vector, first match by lowest index. Rules are
  written and deleted by boundary insert and release with duplicate moves, with the rule-valid bit as
  the commit, and a delete clears the rule's column after it. A write that fails leaves the tables as
  they were. The rule's bit is set or cleared in each class vector by a bit write from a copy register
  at the class-vector RAM, so the updater keeps no whole vector and issues a slot in every cycle the
  scheduler gives it while a step streams.
- Per-word parity on every RAM, a parity flag per response, per-memory error counters, first-error
  capture and an interrupt. A sweep after reset clears every RAM word that can be read before it is
  written.

## Build and test

```
.ci/run                  # what CI runs: make lint test elab formal mutants coverage
make lint                # Verilator -Wall and slang on every shipped file list
make test                # unit and top-level tests, seed 1 in Verilator and seed 2 in the team simulator
make elab                # synthesis lint: no latch, loop, undriven or multiply driven net
make formal              # SymbiYosys proofs of dv/formal at small sizes, one line per proof with its depth
make mutants             # the mutation table in dv/mutants/mutants.tsv
make coverage            # line and branch coverage of rtl/ and the cover points, from the runs of make test
make times               # CPU and wall minutes per target of the last run, from the .time file of each job
make test-long           # the long ACL cases at their full counts, the result RAM fill and 16 runs of
                         # each allocator churn, both simulators (outside CI)
make figures             # the measurement cases of the top-level testbench, FIGURE lines
make figures-full        # the 200,000-cycle rate runs, the memory runs and capacity cases A and B (outside CI)
make host-fill           # the host table filled at full size, four seeds (outside CI)
make alloc-fill          # compact S2 churned to its first refusal at its shipped depth, four seeds (outside CI)
make model               # Murphi models of the slot protocol (outside CI)
make queue-model         # queueing cycle model: a trace of tb/latency replayed, the envelope searched (outside CI)
make alloc-model         # allocator model of one memory under churn, with and without a compactor (outside CI)
make synth-stage         # one trie stage and the root, alone, at 575 MHz
make synth-units         # the scheduler and the next-hop resolver, each alone, at 575 MHz
make stage-bound         # what the period leaves S1 for the crossing from each kind of tile, and the
                         # least delay of a repeated wire, from the layout of S1 (outside CI)
make stage-paths         # the worst path from each kind of tile read of S1 and to its outputs, split into
                         # its parts, from its layout (outside CI)
make synth               # the whole block at full size, with its macros per RAM and the register bits
                         # that it removed as constant or unused (outside CI)
make pnr                 # every layout unit placed and routed, joining modules with their units as blocks,
                         # or those of UNITS="..." (outside CI)
make gate                # one top-level case on the netlist of the test configuration (outside CI)
make equiv-synth         # the ACL updater and the allocator, netlists proven equal to the RTL (outside CI)
make equiv UNITS="..."   # routed netlists of layout units proven equal to their RTL (outside CI)
```

The top-level cases run in the reduced configuration, except `tb/full/full_size`, which runs the
shipped one. `make test` runs `tb/acl_random_scan` with 256 rules and `tb/acl_update_slots` with 64,
and `make test-long` runs them at the counts of `dv/tb/long.txt` (1,024 and 254 rules). Each top-level
case prints a count of every scenario it claims to reach and fails when one stays at 0. Every random
top-level case resets the block once in the middle of its traffic, rebuilds its tables and carries on
against the reference model.

`make test` runs each case once in each simulator, seed 1 in Verilator and seed 2 in the team
simulator, and `make test SEEDS="1 2"` runs both seeds in both. Every job prints its wall and CPU
seconds, and `.ci/run` ends with `make times`, which sums them per target.

A run that fails in the way `dv/known_failures.txt` expects is reported as a KNOWN FAILURE and does not
fail `make test` or `make test-long`. Each line of that list describes one run in five fields separated
by tabs: the test, the simulator (`verilator`, or `SIM_NAME` for the team simulator), the seed, the
expected text and the reason. Lines that begin with `#` are comments. A run is excused only when its
test, simulator and seed match a line and the last line that it printed contains the expected text,
compared as a fixed string. The expected text is normally the whole last line, as the run's FAIL line
quotes it after `last line`. Every other failure of a listed test counts, including another seed or
last line, a time-out, an exit on a signal (code 128 or more) and a failed build. A listed run that
passes is counted as passed and marked as listed.

`.ci/run` on a fresh clone of commit a6083cc with an empty HOME and eight jobs took 21.4 minutes and
169.8 CPU minutes, user and system time, on an eight-core machine with no other job running. By
target, from `make times`: lint 10 tops clean, test 152.2 CPU minutes (326 jobs, 291 passed, 0 failed,
the 15 runs of `dv/known_failures.txt` that CI makes reported as known failures), elab 0.0 (2 tops
clean), formal 3.5 (10 proofs passed), mutants 13.4 (104 rows killed and 2 waived) and coverage 0.1
(99.0% of lines and 98.0% of branches after exclusions, 206 of 217 cover points, the 11 others waived
until the trie updater writes vacant positions). The ten runs of the five vacancy cases added in it
take some 12 CPU minutes. A two-core run of this commit was not made. `.ci/run` on a fresh clone of
commit bf0a209, which has sixteen fewer test jobs, held to two cores of the machine (so `nproc` gave
2) while other runs used the other six, took 73.3 minutes and 139.6 CPU minutes, inside CI's limit of
120 minutes: lint 0.4 CPU minutes, test 124.6 (300 jobs, 275 passed, 0 failed, 5 known failures),
elab 0.0, formal 3.7 (10 of 10), mutants 10.7 (95 killed, 2 waived) and coverage 0.1 (98.9% of lines,
97.9% of branches, 190 of 190 cover points). The runs added since take some 30 CPU minutes by the
times of that run, so a two-core run of commit a5504b6 would take some 90 minutes, and the vacancy
cases add some 12 CPU minutes to that. Neither was run.
Eight-job runs count more CPU time than two-core ones (171.8 CPU minutes for commit e400593, which
has four runs more than bf0a209), so their totals do not give the two-core time. The largest jobs are
the two Verilator builds of the top-level testbench (about 6 CPU minutes each).

Every top-level case holds each answer to the leading-part rule of the ordering section, and prints the
CPU seconds of that judgement, timed on the simulation thread. In `make test` on commit 14cd1cc, with
`TESTS` set to every top-level case, the judgement took 15.8 CPU seconds over the Verilator runs and
37.3 over the runs of the team simulator. The three cases added with it (`tb/malformed_beat_gaps`,
`tb/host_parity_way0_stash` and `tb/cmd_recirc_train`) took 65.6 CPU seconds in both simulators, so
together they add 2.0 CPU minutes to the 100.1 CPU minutes of the 184 top-level runs, builds not
included. The run before it, on nearly the same code, took 81.9 CPU minutes in all, so the totals of
two runs on this shared machine cannot show a difference this small.

Ten top-level cases close the gaps that the interface audit of the verification plan found (section
Interface audit): `tb/ready_no_valid_path`, `tb/apb_traffic`, `tb/key_aliasing`, `tb/cmd_kinds_train`,
`tb/ecmp_limit_train`, `tb/reset_in_sweep`, `tb/ecmp_member_parity`, `tb/field_limits_acl`,
`tb/cmd_order_window` and `tb/parity_acl_fields`. `make test` with `TESTS` set to them and
`SEEDS="1 2 3"` passed every run, seeds 1 to 3 in Verilator and in the team simulator: the first nine
on commit 75bdc64 (54 runs), `tb/parity_acl_fields` on commit 5f4896f (6 runs), and `tb/apb_traffic`
again with its checks of `irq_o` on commit 47ebc60 (6 runs). None of them found a fault of the RTL
against the interface specification. In the split of `make test` they add 134 CPU seconds of Verilator
runs and 211 of the team simulator, 5.8 CPU minutes in all, the longest being `tb/cmd_kinds_train`
with 41 and 50 seconds.

`make coverage` reads the coverage data that the Verilator runs of the top-level cases write in
`make test`, and fails under 90% of the line or of the branch points of `rtl/`, on a cover point of the
test plan that no case reaches, and on a waiver of `dv/coverage_waivers.tsv` whose line is gone. The
table's format is given in the verification plan (Coverage). In the run above it gave 99.0% of lines
(983 of 993) and 98.0% of branches (1,606 of 1,638), with every one of the 72 cover points reached.

## Measured results

Simulation figures come from the reduced test configuration, seed 1, in the team simulator.
The `make figures` lines are from the cases `latency`, `rate_share`, `rate_burst`, `memstats`,
`alloc_fill`, `ecmp_groups`, `slots_worst_shape` and `slots_large_list` of `dv/tb/tests.txt`. The host
table figures come from the host fill testbench (host updater, slot issuer and host table with a
stand-in scheduler) at full size, with random keys, IPv4 and IPv6 mixed, in one VRF or spread over 4,096
VRFs. Synthesis figures are the layout-estimate slack at the ASAP7 slow corner.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Request stall cycles at 77.6% offered load with 500,000 route updates/s, largest recirculated share | 0 over 200,000 cycles | 0 over 200,000 cycles on commits 4b23c77 and bf0a209 | `make figures-full FULL_SIMULATOR=verilator FULL_RUNS="rate_share rate_burst"` (rate_share) |
| Request stall cycles, longest recirculating burst | 0 over 200,000 cycles | 0 over 200,000 cycles on commits 4b23c77 and bf0a209 | `make figures-full FULL_SIMULATOR=verilator FULL_RUNS="rate_share rate_burst"` (rate_burst) |
| Latency of a lookup not recirculated, largest recirculated share | at most 64 cycles | 57 over 50,000 cycles on commit 4b23c77 (`make figures`), 58 over 200,000 cycles on the same commit and 57 on commit bf0a209 (`make figures-full`) | `make figures` (rate_share), `make figures-full` (rate_share) |
| Latency of a lookup not recirculated, longest recirculating burst | at most 64 cycles | 60 over 50,000 cycles and over 200,000 cycles on commit 4b23c77, and over 200,000 cycles on commit bf0a209 | `make figures` (latency, rate_burst), `make figures-full` (rate_burst) |
| Latency of a lookup not recirculated, worst case inside the envelope found by the cycle model's search | at most 64 cycles | 64 (13.4 million patterns on commit c14a98f, see Known issues) | `make queue-model` |
| Latency of a lookup not recirculated, the requests of that worst case and of the longest burst after a pause, with ECMP member writes as maintenance | at most 64 cycles | 62 and 59 on commit c66bd0a, both simulators, as the cycle model gives them (65 for the second before the merge's rule for owed idle slots) | `make test` (tb/worst_queueing) |
| Maintenance slots of one route update, most seen in the rate runs | at most 128 | 43 (54 under the burst) on commit aecb211, both simulators; 45 (54) on commit bf0a209, Verilator | `make figures-full FULL_RUNS="rate_share rate_burst"` (rate_share, rate_burst) |
| Maintenance slots of the worst route update shape (128 derived with its single words from the single region, with size-list blocks or the large list; up to 189 with every single split from a multi-word block) | at most 128 | 92 on commit 59e04c1, with a listed block split before the gap (90 on commit aecb211; 94 before the singly linked large list and the bank-paired copy order) | `make figures` (slots_worst_shape) |
| Maintenance slots of one ECMP write of 64 members, most seen over 24 rewrites (46 derived for a pop, 49 for a split of a size-list block, 50 for a split of the large head) | none set (derived: 46 to 50) | 41 on commit 59e04c1 (42 on commit aecb211) | `make figures` (ecmp_groups) |
| Maintenance slots of the worst route update shape with its splits and releases on the large list, most over eight rounds | at most 128 | 107 on commit 4ce3a30, both simulators, seeds 1 and 2 | `make test` (tb/slots_large_list), also printed by `make figures` |
| Maintenance slots of one ECMP write of 64 members that pops the large head, beside a release between two large free blocks | none set (derived: 50) | 43 on commit 4ce3a30, both simulators, seeds 1 and 2 | `make test` (tb/slots_large_list), also printed by `make figures` |
| Maintenance slots of one ACL rule write and delete at 508 boundaries per field | none set (derived: 17,311 and 17,294) | 17,279 and 17,262 | `make test-long` (tb/acl_update_slots) |
| Cycles of one ACL rule write and delete at 128 boundaries per field, lookups offered at 60% of cycles | a slot in every cycle the scheduler gives the updater | 10,838 and 10,733 (2.12 and 2.10 a slot), with 5,419 and 5,366 lookups accepted. The 5,119 and 5,102 slots took 94.5% and 95.1% of the other cycles | `make test` (tb/acl_update_slots) |
| Cycles of one ACL rule write and delete at 508 boundaries per field, lookups offered at 60% of cycles | a slot in every cycle the scheduler gives the updater | 35,176 and 35,005 (2.04 and 2.03 a slot), with 17,588 and 17,502 lookups accepted. The slots took 98.2% and 98.6% of the other cycles | `make test-long` (tb/acl_update_slots, Verilator) |
| Cycles to load the random rules of tb/acl_random_scan | none set | 630,948 for 256 rules; 2,576,392 for 1,024 rules (539 s in Verilator, 538 s CPU) | `make test`, `make test-long` (tb/acl_random_scan) |
| Occupancy of the failing memory (compact S2) at the first NO_MEMORY under insert and delete churn, reduced configuration, seeds 1 to 6 | at least 85% | 84.9%, 89.5%, 87.8%, 88.6%, 85.2% and 89.6% on commit 8ff4f8a (seed 1 missed) | `make figures` (alloc_fill) |
| Occupancy of compact S2 at the first NO_MEMORY under the churn of IPv6 /127s and IPv4 /14s below 24 /8s, four runs | at least 85% | 89.7%, 89.4%, 89.6% and 89.3% on commit 59e04c1, team simulator, seed 2; 89.1% to 89.9% in the eight runs of seeds 1 and 2 in both simulators on commit 269a546 | `make test` (tb/alloc_churn) |
| Occupancy of wide S1 at the first NO_MEMORY under the churn of IPv4 /14s at random /8s of four VRFs, four runs | at least 85% | 72.7%, 75.2%, 74.6% and 75.0% (Verilator, seed 1) and 74.8%, 75.0%, 79.3% and 77.1% (team simulator, seed 2) on commit d867ab0 (missed); 71.5% to 75.0% on commit 269a546, before the trims | `make test` (tb/alloc_churn_wide) |
| Occupancy of compact S2 at its first refused allocation under the same churn, shipped depth (110,592 words), allocator testbench, seeds 1 to 4 | at least 85% | 96.0%, 95.1%, 95.7% and 96.1% on commit 8ff4f8a | `make alloc-fill` |
| Trie and result bits per IPv4 prefix, /24-concentrated random-step case | at most 96 at 256k prefixes | 62.5 at 262,144 prefixes in the shipped configuration, Verilator, after the IPv4 half of capacity case A on commits 8ff4f8a and bf0a209 (98.9 at 200 prefixes in `make figures`) | `make figures-full FULL_SIMULATOR=verilator FULL_RUNS=capacity_single_vrf VERILATOR_OPT=-O2 FULL_THREADS=1` |
| Host routes held at the first TABLE_FULL, full size (20,480 entries), seeds 1 to 4, one VRF and spread | at least 16,384 | 17,219 to 17,406 (84.1% to 85.0%) | `make host-fill` |
| Host routes held at the first TABLE_FULL, reduced size (1,024 entries), seeds 1 and 2 | at least 820 | 900 to 932 | `make test` (unit/host_fill) |
| Maintenance slots of one host update, most seen at full size | none set (derived: 71) | 71 | `make host-fill` |
| Cycles of one host update, every slot taken at once (read latency 6 cycles) | none set (derived: 116) | 116 | `make host-fill` (every_slot) |
| Setup slack of the whole block (full size) at 575 MHz | 0 or more | +4.8 ps by the layout estimate on commit a60a14b (+1.6 ps on commit 52af01c, +18.8 ps on commit ef1aad0) | `make synth` |
| Setup slack of one stride-6 stage (S1, full size) at 575 MHz | 0 or more | +73.9 ps with vacant positions (commit f827b3c), +80.0 ps (commit 468c786), +62.9 ps (commit ef1aad0, `make build/synth/pnj_trie_stage.log`), +44.1 ps (commit d64cbe1) | `make synth-stage` |
| Setup slack of the root stage (full size) at 575 MHz | 0 or more | +5.4 ps (commit d64cbe1) | `make synth-stage` |
| Setup slack of the root stage (full size) after routing, WC, its RAM tiles as blocks | 0 or more | -2,296.2 ps (missed, commit d39c528) | `make pnr` |
| Setup slack of one stride-6 stage (S1, full size) after routing, WC, its RAM tiles as blocks | 0 or more | -2,221.0 ps (missed, commit a60a14b), -2,846.7 ps (missed, commit 8c704aa), -3,660.5 ps (missed, commit bff19f2) | `make pnr` |
| Setup slack of the scheduler at 575 MHz | 0 or more | +3.8 ps | `make synth-units` |
| Setup slack of the next-hop resolver (full size) at 575 MHz | 0 or more | +41.3 ps | `make synth-units` |
| Setup slack of the recirculation merge and split (`pnj_recirc`) at 575 MHz, commit 9d19678 | 0 or more | +199.2 ps | `make build/synth/pnj_recirc.log` |
| Setup slack of the trie updater at 575 MHz | 0 or more | +0.0 ps on commit ef1aad0 (+19.5 ps on older RTL) | `make build/synth/pnj_update_trie.log` |
| Setup slack of the host updater at 575 MHz | 0 or more | +13.3 ps | `make build/synth/pnj_update_host.log` |
| Setup slack of the ACL rule updater at 575 MHz | 0 or more | +65.8 ps | `make build/synth/pnj_update_acl.log` |
| Setup slack of the ACL classifier and matcher (`pnj_acl`) at 575 MHz | 0 or more | +10.8 ps on commit ef1aad0 (+61.3 ps on older RTL) | `make build/synth/pnj_acl.log` |
| Setup slack of the ECMP group updater at 575 MHz | 0 or more | +19.3 ps | `make build/synth/pnj_update_ecmp.log` |
| Setup slack of the allocator (full size) at 575 MHz | 0 or more | +25.6 ps | `make build/synth/pnj_alloc.log` |

The memory-per-prefix line of every one of the nine IPv4 cases and of the IPv6 cases is printed by the
same run, at 200 prefixes each. The table gives them at 4,096 and 32,768 prefixes in the default
configuration, with the adds that completed NO_MEMORY at 32,768 (see Known issues).

| Case | Trie and result bits per prefix at 4,096 prefixes | At 32,768 prefixes | Adds failed NO_MEMORY at 32,768 |
|---|---|---|---|
| constant, one-sided | 32.2 | 32.0 | 0 |
| constant, constant step | 66.9 | 178.5 | 0 |
| constant, random step | 80.9 | 135.6 | 0 |
| /24-concentrated, one-sided | 44.7 | 44.7 | 0 |
| /24-concentrated, constant step | 66.8 | 159.6 | 0 |
| /24-concentrated, random step | 79.1 | 127.4 | 0 |
| random, one-sided | 63.6 | 56.0 | 696 |
| random, constant step | 59.2 | 83.8 | 0 |
| random, random step | 63.7 | 87.4 | 0 |
| IPv6 | | 149.3 | 0 |

The column at 32,768 prefixes comes from one run of all ten cases on commit bf0a209, seed 1, in
Verilator, four at a time on one thread each (631 to 739 s of CPU a case), with the two rate runs:

```
make figures-full JOBS=4 FULL_SIMULATOR=verilator VERILATOR_OPT=-O2 FULL_THREADS=1 FULL_COUNT=32768 \
  FULL_RUNS="memstats_constant_one_sided memstats_constant_constant_step memstats_constant_random_step \
  memstats_concentrated_one_sided memstats_concentrated_constant_step memstats_concentrated_random_step \
  memstats_random_one_sided memstats_random_constant_step memstats_random_random_step memstats_ipv6 \
  rate_share rate_burst"
```

Every figure but the random one-sided case's is the same to the last digit as on commit ef1aad0,
before the node reserves were removed and the order of sources changed. The random one-sided case is the
only one that fails: its 696 refused adds (784 on commit ef1aad0) end it with an error, because the case does not fit the
configuration at 32,768 prefixes (see Known issues). The bits of that case are counted over the
prefixes that it holds. The column at 4,096 prefixes comes from `make figures-full FULL_COUNT=4096`
on older RTL, before the route update and ECMP merges, which do not change the trie shape of a table
without allocation failures. The 96-bit target applies to the /24-concentrated random-step case at
256k prefixes, which the capacity run of case A gives.

## Synthesis

`make synth` synthesizes `pnj_lpm` flat in the shipped configuration (`Reduced = 0`) at the ASAP7 slow
corner with RVT cells and the platform's RAM macros, constrained to 575 MHz by `syn/pnj.sdc`, and then
lists the macros of every RAM (`syn/macro_table.py`) and the register bits that synthesis removed. It
is not part of CI, because the run takes some 15 minutes on two threads and 8.5 GB. The commands and the run's
own figures are in `tools/`.

The last run, on commit a60a14b (the RTL of this version), met 575 MHz by the layout estimate with
4.8 ps to spare, on a path of the allocator's release from its size register (`u_release.size_q`) to
its known flag (`rel_known_q`), logic that this version did not change. The run on commit 52af01c had
1.6 ps, in the trie updater's planner, and the one on commit ef1aad0 18.8 ps, in the allocator's plan
choice. On the netlist before the layout's buffer repair the worst slack is -11,249.9 ps, on nets that
fan out to the macro rows of a bank, which placement buffers. The tool's own self-check of the netlist
ended simulated, not proven, and no equivalence check of the whole netlist was run. The register
record marks 6,010 register bits removed as constant and 2,814 as unread. The table below is of
commit 52af01c but for the slack and the macros, which the run on commit a60a14b gave again (1,413
macros of 105,662,464 bits).

| Figure | Value |
|---|---|
| Cells | 1,422,097, of which 249,120 are registers |
| Standard-cell area | 212,263 um2 |
| Macros | 1,413 (943 x 2048x39, 462 x 256x256, 8 x 128x64 register file) |
| Macro area | 4,436,259 um2 |
| Total cell area | 4,648,522 um2 |
| Macro bits | 105.7 Mbit, which hold the 78.4 Mbit of stored words of the macro map |
| Worst setup slack, layout estimate | +4.8 ps (commit a60a14b) |
| Worst setup slack, netlist before buffer repair | -11,249.9 ps (commit a60a14b) |

The macro list gives five 2048x39 macros for the ECMP member RAM and the two 128x64 register files of
the reorder buffer's side RAM, as the macro map has them. The run took 1,124 s of CPU on eight
threads and 11.0 GB at its peak.

### Constant register bits

The synthesis of commit ef1aad0 (`make synth`, shipped configuration) removed 5,308 register bits as
constant, 5,301 of them at 0 and 7 at 1, and 2,541 as unused. The log excerpt
`tools/logs/removed_registers_pnj_lpm.txt` names every one, grouped by register, and `make synth`
writes the same list for each run. The synthesis log's own count is lower (1,974), and `tools/` says
what is known of the difference. Every constant bit falls in one of the classes below, which were
assigned from the RTL of each register.

In the first six classes a type, a bus or a module is sized for its largest use (the deepest memory,
the widest word, every status code, four macro rows, the largest reserve), or one struct serves
several stages, and the register at hand uses less of it. These bits follow from the sizes of the
shipped configuration and from types that other units share, so they stay in the RTL for that reason.
The last class is constant in every configuration, whatever the sizes, because the logic never sets
it. Those bits are still in the RTL of this version and are to be removed.

| Class | Bits | Registers | Reason |
|---|---|---|---|
| Address fields wider than the memory | 474 | `plan_addr_o`, `plan_lead_addr_o` and `plan_whole_o` of every allocator class, `plan_q`, `out_rd_addr_q` and `out_wr_addr_q` of the host updater, `perr_q` of the ACL, the three fault registers of the ACL matcher, the addresses in `out_op_q` of the ACL rule updater's stream, the root pointer in the slot of the VRF table and root, and the old base in `root_block_q` of the trie plan | An address field is 19 bits, enough for the deepest memory (331,776 words), and the bits above the address width of a shallower memory stay 0. The depth of a trie, result, member or host memory is set by the configuration. The ACL memories have at most 1,024 words, and a root pointer has 14 bits. |
| Memory identifiers, request tags and status codes | 72 | the read and write memory of the ECMP updater (the 5 bits at 1) and of the host updater's slot, `perr_mem_q` of the host updater (the 2 bits at 1), `rd_sibling_mem_q`, `fail_mem_q` and the return memory in `walk_ret_q` of the trie updater, the request tag in `out_op_q` of the trie updater and the ACL stream (with the stream's walk flag), `commit_mtag_q` of the ECMP updater, and the status and detail registers of the updaters, the decoder and the registers | The memories of one unit share the high bits of their 7-bit identifiers. The slot issuer fills the tag of a request after the requester. The completion's status and detail fields are 4 and 8 bits wide for codes up to 7 and 8. |
| Data wider than the memory word | 1,594 | `out_wdata_q` of the ACL stream above bit 148 and of the trie updater above bit 998, the data of `walk_ret_q` above bit 999, and `lo_q`, `hi_q` and `next_q` of the ACL scan for the two port fields | The write-data bus and the return data are 1,024 bits for the root word. The widest ACL word is 149 bits, the widest word of the trie updater is the 999-bit root node, written with its free mark clear, and a port range is held in the 128-bit address type. |
| Fields that another stage, level or array fills | 1,340 | `stage_q` of the next-hop resolver, `slot_q` and `next_slot_q` of every level of the ACL boundary search, the slot in the VRF table, root and merge FIFO (`slot_q`, `out_slot_q`, `slot2_q`, `slot3_q`, `entries_q`, `ret_pass2_q`), the walk, pass and format of the ACL's `ret_q`, and `level_q` and `root_block_q` of the trie plan | One struct serves every stage, level or array, and each fills only its own fields. A slot reaches the VRF table and root before the recirculation merge and so is never a second pass, and their best match is at most a root length of 7 or a default route with a 15-bit result. |
| Counters and sizes bounded by a parameter | 1,289 | the reserve, need, floor and lost-unit registers, `holding_q` and `plan_lead_o` of the allocator classes, `path_cand_q` of the host updater and `counts_q` of the trie step | An allocator count is as wide as the memory's depth, but it holds at most the memory's reserve and a block of 64 words. `holding_q` and `plan_lead_o` follow the memory's reserve and banking. A cuckoo path candidate stays inside its level, and a rank within a chunk stays below 64. |
| Row select of a tile with fewer rows | 74 | `select_q` of the macro tiles of the wide memories of S4 to S10, the compact memories of S8 to S10, the ACL boundary, class-vector and action RAMs, and the ECMP group RAM | A tile selects one of up to four macro rows with two bits. A bank of two macro rows never sets the upper bit, and a bank of one sets neither. |
| Constant in every configuration | 465 | see below | The logic never sets them. |

| Register | Bits | Why it is constant |
|---|---|---|
| `below_q[63]` of S1 to S10 | 10 | The register marks the positions below the 6-bit chunk, and no chunk is above 63. |
| `level_below_q` of S1 to S10, the last position of each length | 60 | The leading bits of a chunk are never above the last position of their length. The other bits of the register equal bits of `below_q`. |
| `wdata_pop_q` of the ACL, the six class-vector memories | 6 | The class-vector RAMs are written from their copy registers and never pop a write-data FIFO. |
| `parity_inc_q` of the registers | 285 | The count of parity events of one memory in a cycle has room for all 17 sources, but only a few sources can report a given memory. |
| `issue_q` of the allocator's issuer (slots 4 and 5, and the read flag of slots 2 and 3), `expect_q` and `expect_count_q[2]` of its release engine | 103 | A burst has six slots, but no engine fills more than four, and no release expects more than two returns. |
| `status_q[1]` of the trie plan | 1 | The plan's status has two codes in two bits. |

The unused bits are fields that no reader takes, such as the tags and addresses of the ACL's
return, and registers that only assertions read (the copy memory flags of each trie stage, the
outstanding count of the reorder buffer).

## Layout

The whole block synthesizes to 1.4 million cells and 1,413 macros, far more than the 40,000 cells that
one layout can take, so `make pnr` places and routes it unit by unit. Each unit is synthesized alone at
the slow corner and then laid out by the stock OpenROAD flow on ASAP7, with `syn/config.mk` as its
configuration and `syn/pnj.sdc` as its constraints. The unit's module is the flow's `DESIGN_NAME`, and
everything of a unit is built in `build/pnr/UNIT`. `make pnr UNITS="pnj_sched pnj_regs"` lays out a
subset. Units run one after the other on `PNR_THREADS` threads each (4 by default), and a unit whose
inputs are unchanged goes on from its last finished step. `make pnr` ends with the table of
`syn/pnr_table.py`, which reads the reports of every unit and fails on a missing report, on a line that
it cannot read and on a unit that does not pass. The tools behind each step are described in `tools/`.

A unit passes with every net routed, no DRC violation left by the router, and no negative setup or hold
slack at the WC and BC corners, at a period of 1,739 ps. Every input and output has a maximum delay of 20% of the period. Every input
has a minimum delay of 20 ps and every output one of -20 ps, so an output is held to change no earlier
than 20 ps after the clock edge, which is what every input of a neighbouring unit assumes. Block budgets
keep both minimum delays of `syn/pnj.sdc`.
The false path on `rst_ni` is lifted before clock tree
synthesis (`syn/reset_timing.tcl`), once placement has buffered the reset net, so the recovery and
removal of the reset are timed in every routed unit but the reset synchronizer.

Macros are placed in columns from the left and right core edges inward (`syn/macro_columns.tcl`), with
the cells of the unit in the middle. The columns are mirrored in pairs, so that two pin edges face one
channel of 14 um and the plain edges of the next pair touch. An array of more than half the macro area
of a unit is split between the two sides, except in the ACL port search (`MACRO_SPLIT = 0`), which keeps its
two level-8 register files in one column. The cores of the host table, the result stage, the VRF table,
the next-hop resolver, both layouts of the ACL port search and the RAM tiles are sized by hand for their
columns. Other units
are sized at 40% utilization, or 50% with macros. The updaters take the returns of every memory and so
have more pins than such a core can hold, and a unit like that gets a square core sized for a pin on
every track of M4 to M7 (`syn/unit_floorplan.tcl`). The same hook refuses a unit whose netlist has more
than 40,000 cells. Those ports also need a hold buffer on nearly every input, more than the flow's
repair inserts, so hold is repaired once more after the clock tree (`syn/hold_repair.tcl`).

The cores of the ACL port search, alone and as a block, are sized so that no register file with its pins
on the left edge starts at an x of 1 modulo 8 sites. There an M5 track runs 6 nm inside the outer edge
of the pins, and the router left some 300 violations along that pin edge, most of them shorts and
spacing faults on M4. It happened in two layouts, to a different register file each time, and to no
register file placed elsewhere. `syn/macro_columns.tcl` does not avoid that position by itself, so a
unit whose core changes must be checked for it.

### Joining modules

A module that joins units, and with them is over the 40,000 cells of one layout, is laid out with its
routed units as hard blocks. The Makefile names the blocks of such a parent in `PNR_BLOCKS_MODULE`
(`PNR_BLOCKS_pnj_update_acl` names the scan and the stream of the ACL rule updater), and the parent is
a unit of `make pnr` like any other, laid out after its blocks. A block can also be a unit named apart
from its module, which `PNR_MODULE_UNIT` then gives, and one layout serves every instance of a
module with the same parameters. The steps are these:

1. The parent is synthesized with its blocks as black boxes. `syn/block_ports.py` reads that netlist
   and writes the constraints of each block, `syn/pnj.sdc` with a budget for two kinds of port. Each
   side of a net that runs straight from one block to another has 52.5% of the period outside its
   block, which leaves 5% for the wire across the channel between them. A port that meets only
   registers of the parent has 10% of the period outside the block. Other ports keep the 20% of every
   unit. The same script puts each pin that meets the parent's cells or another block on the edge of
   the block that faces them. A block with more such pins than one edge holds is named in
   `PNR_SPREAD_PINS`, and its pins are dealt out bit by bit over all four edges. Each side edge takes
   at most a quarter of its pin bits, or the share that `PNR_SIDE_SHARE_UNIT` gives, and the top and
   bottom edges take the rest. The bits that the facing edge cannot take go to the top and bottom
   edges, which face the parent's bands, in four equal stretches of each edge in turn, and last to
   the far edge. The clock pin of such a block is placed in the middle of its bottom edge.
2. Each block is synthesized and laid out with those constraints. It routes on M2 to M5 only, has its
   pins on the M4 and M5 tracks, and brings its M5 straps out as supply pins (the platform's block
   grid), to which a block with RAM macros also joins their M4 supply pins (`syn/block_search_pdn.tcl` in the ACL port search, `syn/block_macros_pdn.tcl` in the field blocks and the action RAM's array of the ACL matcher).
   The flow then writes its abstract, which obstructs M1 to M5 over the whole block and leaves M6 and
   above free, and a timing model at each corner.
3. The parent takes these views under the names its netlist gives the blocks (`syn/block_views.py`). A
   black box that is given parameters is named by a hash of their values, while its block is laid out
   with the parameters of its unit, so the two must agree (the stream's `Requester` is `ReqAcl` in
   both). A block unit laid out from a module of another name (`PNR_MODULE_UNIT`, a name
   `MODULE__LABEL`, a RAM tile or a stage) is found by its parameters: the synthesis log reports the
   names and parameter values of every box (`tools/` for the log), and the box whose parameters equal
   the unit's, value by value, is its block. A unit that matches no box or several stops the parent. The parent's core holds the blocks in
   one row, or in rows (see below), by instance name, with a channel of 24 um between them and at both
   ends and a band above and below for its own cells, at least `BLOCK_BAND` high where the settings give one
   (`syn/unit_floorplan.tcl`, `syn/block_row.tcl`).
   Each block is placed unmirrored at a multiple of 0.432 um in x and 2.16 um in y, so that its pins lie
   on the parent's tracks. The parent's grid (`syn/blocks_pdn.tcl`) runs its M6 straps across the blocks
   and drops them onto their M5 supply pins.

A block passes by the rule of every unit, except that its setup and hold slack are taken on its paths
from register to register. The paths through its ports are timed in the parent against its timing
model, with the real wires and neighbours, and the setup slack of the block under its budgets is only
printed below the table of `make pnr`. A block with no path from register to register, such as an
encoder or a macro array, is judged on all its paths under its budgets. The synthesis of a block goes
on to layout with a negative
slack, because the layout estimate counts a buffered wire at every port, where a port that meets the
next block faces it across one channel. The parent keeps the I/O delays, reset handling and hold
repair of every unit, and its routed netlist is proven equal to its RTL with the blocks compared at
their pins, each block's own routed netlist being proven as a unit.

A module that a parent uses with several sets of parameters is laid out once for each set, as a unit
named `MODULE__LABEL` with its parameters in the Makefile (`PNR_PARAMS_pnj_acl_field__class` is
`-GDepth=512`), and every instance with that set shares its layout. The parent boxes the modules of
its blocks. Each box is named by a hash of its parameter values, and the box of a unit is the one
whose values are exactly the unit's, taken from the synthesis of the parent. A port of a unit with
several instances takes the budget of a net between blocks where any instance gives it one, that of
a register port only where every instance does, and the edge that most of them give it.

The first attempt at `pnj_update_acl` took its units as they were laid out alone, and failed because
their abstracts obstructed M1 to M7 and had their pins off the parent's tracks. A trial of the present
method without the budgets, the pin sides and the channel, on settings that were not committed,
routed cleanly (no DRC violation, every net routed, the grid joined to both blocks) and missed setup
at WC by 411.7 ps. The worst paths ran from the head of the stream's return FIFO into the scan's
compare, and out of one block, through the parent's logic and into a block again over wires of 100 to
200 um. The budgets, the pin sides and the channel closed them. A later trial that gave the driver of
a net between blocks 60% of the period and its reader 47% (commit ec41f93) had both blocks meet
their budgets, and the parent missed setup at WC by 171.4 ps, from its state register through the
stream and its own logic into the scan's free input. Such a path crosses two blocks and the parent's
logic, and the budgets of its ports add up to more than one period, so they do not bound it and its
slack in the parent depends on the layouts of both blocks. The split of 52.5% each is kept because
the parent met setup with it, which the budgets alone do not ensure (see Known issues).

The ACL classifier holds four range searches, two on 128-bit addresses and two on 16-bit ports, so its
blocks are two units, `pnj_acl_search_addr` and `pnj_acl_search_port`, each laid out once for both of
its instances. A port gets the budget of a net between blocks if it has one in either instance, and the
pins take the side that most instances give (here that of the first instance in the row). The classifier keeps its protocol and DSCP tables
with their write-data FIFOs and the slot delay line (19,627 cells when synthesized with the searches as
boxes). An address search synthesized alone comes to 55,063 cells, so it is split in turn. Its level
memories are no help there: levels 5 to 8 take one 256x256 macro each, levels 0 to 4 are registers, and
with the macro arrays as boxes the search still came to 54,791 cells. Its nine write-data FIFOs hold
6,882 of its 15,854 registers, and without them the search comes to 34,008 cells, so they are its
blocks, one unit per depth: `pnj_acl_wdata_4` for levels 0 to 6, `pnj_acl_wdata_6` for level 7 and
`pnj_acl_wdata_12` for level 8, each 149 bits wide with the sweep word of an address bound. These counts
are from `make build/synth/MODULE.log` with `SYNTH_PARAMS` set to the parameters and boxes, on commit
ef1aad0.

An address search is then both a parent and a block, and the layers nest in pairs. Its FIFOs route on M2
to M5, as every block does. The search routes its own cells on M2 to M7 and crosses its FIFOs on M6 and
M7, puts its pins on M6 and M7, and brings its supply out on M7 straps, so its abstract obstructs M1 to
M7. The classifier routes its cells on M2 to M7 around the address searches and over the port searches,
and reaches the M7 supply pins of the address searches with straps on M8, which its own grid joins to M6
through M7 (`syn/blocks_pdn.tcl`, which tells the blocks apart by the layer of their supply pins). M9
stays free, which is one layer, not the pair that a parent of the classifier would need.

Blocks stand in several rows where `BLOCK_ROWS` asks for them (`syn/block_rows.tcl`), three in the
address search and two in the classifier, with a band of cells between the rows as well as above
and below. The rows are split by instance name so that the widest is as narrow as it can be, and
every other row runs from right to left, which keeps each level's FIFO beside the FIFO and RAM of
the next level. The first trial kept one row, which made the address search 815 um long and the
classifier 2 mm. The classifier's clock tree then had a latency of 607 to 1,230 ps, and after
placement its inputs missed the far searches by 1,871.6 ps at WC, through the write data that runs to
every FIFO of a search.

The other joining modules take the same steps once they name their blocks. `pnj_update_trie` would name
its walk, plan, blocks and build. It was started on settings that were not committed, and its walk, laid
out as a block, stopped at pin placement, which found no free slots for the pins that face the parent's
cells. The walk has 25,511 pins, and those are more than the M4 tracks of one edge of its 372 um core
hold, so a block of that kind needs its inner pins spread over two edges, or a core sized for them.
`pnj_alloc` takes its laid-out units in the same way, but its 22 other size classes have other
parameters, and each set must be laid out as a block of its own. `pnj_acl` cannot take the classifier as
a block as it stands. The address searches inside it already hold blocks and the classifier takes M8 for
its grid, so `pnj_acl` would have M9 alone to cross it and reach its supply, where each level takes a
pair of layers. It would take the four searches and the matcher as its blocks instead, and hold the
classifier's own logic itself. `pnj_update` and `pnj_lpm` take laid-out parents as blocks in their turn, and each level needs a pair of
layers of its own. The blocks of this method use M2 to M5 and their parents M6 and M7, so a parent that
is itself a block must bring its supply out on M7 and leave M8 and M9 to its own parent. S1, the root
stage, the allocator and the trie updater do not pass, so `pnj_lpm` cannot be assembled yet.

The stages whose RAMs are tiled take their tiles as blocks by the same steps.
`PNR_BLOCKS_pnj_trie_stage_s1` names the four tiles of S1 (the full and the last tile of its compact
and of its wide RAM), and `PNR_BLOCKS_pnj_trie_root_shipped` the two of the root stage at its shipped
size. A tile unit is `pnj_ram_tile` with the parameters of one kind of tile, and every instance with
those parameters takes its one layout. The parent's synthesis names the box of each set of parameters
by a hash that only the synthesis tool knows, so the names are read from its log as above, and
each tile's views are copied under its own. A
tile with several instances takes the budgets that all of them allow. Every port of a tile meets the
parent's cells, so each keeps the 20% of every unit. Synthesized with its tiles as black boxes, S1
has 14,840 cells (1,936 um2) and the shipped root stage 24,703 (3,500 um2). The tiles of S1 come to
106 to 968 cells and those of the root to 2,406 and 3,948, before layout.

A tile has one column of macros on each side, pins facing the cells in the middle, because a block's
wires cannot cross a macro (the macro obstructs M1 to M4, and M6 is the parent's). Its pins are on
its top edge above the middle (`syn/tile_pins.tcl`), and a ring joins its M5 straps, which would
otherwise meet the macros' supply pins and not the cells' rails (`syn/tile_pdn.tcl`). The parent
places its tiles in columns from both core edges inward, the largest outermost, with its own cells
in the middle (`syn/block_columns.tcl`, chosen by `BLOCK_COLUMNS` in `syn/config.mk` for these
parents alone). The tiles of a column are paired across a channel of `BLOCK_CHANNEL` (24 um in S1),
the upper one mirrored about x, which keeps its pins on their M5 tracks, so both pin edges face the
channel. The instances of each tile are split between the sides by name, which puts bank 0 of S1 on
the left and bank 1 on the right. The core is as high as a pair of the tallest tiles with their
channel, and `syn/unit_floorplan.tcl` sizes its width from the same plan.

A tile of the root holds 16 macros of 256x256 and has 2,047 pins. Its macros stand in four columns of
four (two in the last tile), in two pairs that each face a channel of 72 um, and the four rows of one
column of the word stand in one macro column (`MACRO_ORDER` and `MACRO_CHANNEL` in `syn/config.mk`).
The 4:1 mux of each bit thus lies in one channel, and the tile is 369 um high where two columns of
eight made it 681 um. A band of 14 um above and below the macros joins the two channels. Each bit of
the read and write words leaves by the channel of its macros, the lower half of a channel's bits by
the bottom edge and the upper half by the top (`TILE_PIN_CHANNELS`, `syn/tile_pins.tcl`), and the
other pins stand on the top edge between the pairs. The inputs of a tile come from the parent, which
times them against the tile's model, so the tile takes their hold from the clock at its first macro,
as the matcher's arrays do (`syn/block_array_timing.tcl`). Timed from the ideal edge, every bit of the
write word needed 400 to 660 ps of hold buffers in the tile, and hold repair stopped at its limit of
buffers.

Before that change the macros stood in one column of eight on each side, with the pins on 156 um of
the top edge (commit bff19f2) and then the lower half of each bus on the bottom edge and the upper
half on the top (commit 1d4d81d). Pins dealt out to the two edges in turn (commit b06c009) left the
tile's own global routing with 18,069 tracks of overflow beside its left column of macros. The root's
columns are paired across a channel of 120 um, with a channel of 96 um to the top and the bottom core
edge (`BLOCK_EDGE_CHANNEL`) for the pins that face outward, and a middle of 288 um (`BLOCK_MIDDLE`).
A column that holds one tile stands it on the lower slot of a pair (`BLOCK_PAIR_SLOTS`). Centred in
its column, the lone tile of the inner column cut off the channel between the pairs of its side, and
global routing overflowed there by 25,500 tracks with channels of 72 and 48 um and by 23,512 with
channels of 120 and 96 um.

The other joining modules take the same steps once they name their blocks. `pnj_update_trie` would
name its walk, plan, blocks and build. It was started on settings that were not committed, and its
walk, laid out as a block, stopped at pin placement, which found no free slots for the pins that face
the parent's cells. The walk has 25,511 pins, and those are more than the M4 tracks of one edge of its
372 um core hold, so a block of that kind needs its inner pins spread over two edges, or a core sized
for them. `pnj_acl` takes its laid-out units in the same way, and each set of parameters of one module is
laid out as a block of its own, as the allocator's size classes and the ACL searches are. The ACL matcher is
laid out with its fields as blocks and does not pass (see ACL matcher below).
`pnj_update` and `pnj_lpm` take laid-out parents as

`pnj_update_trie` names its walk, plan, blocks and build in `PNR_BLOCKS_pnj_update_trie`, and all
four have their pins dealt out, but the parent is not laid out, because neither the walk nor the plan
has been routed as a block. The walk has 25,511 pins, of which the 17,072 returns of the memories
reach only the parent's ports, and the plan, the build and the blocks have 12,384, 13,274 and 4,474.
A core sized for such a number of pins on M4 and M5 has a pin on most tracks of its edges, and M2 to
M5 could not route the wires that fan in from them. A larger core lengthens the clock tree, and every
input register then needs hold buffers for most of the latency of the tree, because its inputs
arrive 20 ps after the clock edge. The trials ran one at a time with `PNR_THREADS=2`:

| Block | Commit | Core | Pin layers | Clock latency | Result |
|---|---|---|---|---|---|
| walk | 1ec4872 | 367 um, sized for its pins | M4, M5 | 473 to 481 ps | stopped in hold repair at its limit of buffers, 377 ps of hold left |
| walk | 401b099 | 220 um, sized for its pins | M4, M3 and M5 | 340 to 345 ps | global routing failed with 37.7% of the die over what detailed routing can fill |
| walk | 23f094d | about 280 um, at 7% utilization | M4, M3 and M5 | 355 to 360 ps | global routing failed with 6.3% of the die over, at its corners |
| walk | 8451ef1 | about 280 um, top and bottom pins in stretches | M4, M3 and M5 | 344 to 349 ps | global routing failed with 19.1% of the die over |
| walk | 335142b | 329 um, at 5% utilization | M4, M3 and M5 | 417 to 422 ps | stopped in hold repair at its limit of buffers, 200 ps of hold left |
| plan | 8451ef1 | 178 um, sized for its pins | M4, M5 | 255 to 261 ps | global routing failed with 10.5% of the die over |
| plan | 335142b | 233 um, at 8% utilization | M4, M5 | 301 to 310 ps | global routing failed with 8.1% of the die over, along its top and bottom edges |
| plan | 7866f5f | 295 um, at 5% utilization | M4, M5 | 358 to 367 ps | hold met, global routing failed with 2.7% of the die over |
| build | 8451ef1 | 191 um, sized for its pins | M4, M5 | 56 ps | routed and met the rule of a block, and its timing model at WC came to 4.25 GB |
| blocks | 1ec4872 | 64 um, sized for its pins | M4, M5 | 125 to 127 ps | passed, with its abstract and timing models |
| blocks | 988b82b | 64 um, sized for its pins | M4, M5 | 121 to 128 ps | passed, with its abstract and timing models |

From commit 23f094d on, the clock pin of each of these blocks is in the middle of its bottom edge.
The trials on commit 335142b ran only up to the routed layout, without abstracts (`pnr_targets=finish`
given to make), and the last one of the plan by `make pnr UNITS=pnj_update_plan`. The layout of the build was stopped while it wrote its timing model at BC, because
the shared disk was filling, so it has no views for its parent. The build met the rule of a block
with +256.7 ps of setup and +103.5 ps of hold at WC and +1006.9 ps and +48.1 ps at BC, 27,207 cells on
a die of 38,212 um2, every net routed and no DRC violation, and it missed its budgets by 767.8 ps at
WC. Its routed netlist was proven equal to its RTL (`make equiv UNITS=pnj_update_build`), and its
row in the tables below is still that of the plain unit, because it has no views. The blocks passed
on commit 988b82b, whose pin files are those of the present commit, and their row in the tables
below is that layout. They met their budgets by 32.0 ps at WC and 265.0 ps at BC. An earlier layout
on commit 1ec4872, before the stretches and the placed clock pin, passed as well.

A way through would give the walk and the plan pins on fewer tracks of each edge, which needs a core
that is larger still and a clock tree that reaches the far registers in time, or let these blocks
route on M6 and M7 as the plain units do, which leaves M8 and M9 to the parent and needs a grid that
joins the blocks on M7. Why the timing model of the build is so large was not looked into.

The other joining modules take the same steps once they name their blocks. `pnj_acl`,
`pnj_acl_classifier` and `pnj_alloc` take their laid-out units in the same way, but each holds
instances of one module with other parameters (three more range searches, 22 more size classes), and
each such instance must be laid out as a block of its own. The ACL matcher takes its field modules
as blocks (see ACL matcher). `pnj_update` and `pnj_lpm` take laid-out parents as
blocks in their turn, and each level needs a pair of layers of its own. The blocks of this method use
M2 to M5 and their parents M6 and M7, so a parent that is itself a block must bring its supply out on
M7 and leave M8 and M9 to its own parent.

### ACL matcher

The class-vector logic of each of the six ACL fields is a module of its own, `pnj_acl_field`, which
holds the field's class-vector RAM, its two copy words and its write word with the bit write. The
matcher instantiates it once a field in its generate loop (`gen_vector[N].u_field`) and keeps the decode
of each slot's memory, the rule-valid vector, the AND of the six vectors with it, the first-match
encoders, the return mux and the action read. The split is plain hierarchy with the same registers and
cycle timing. Its netlist was proven equal, register by register, to that of the matcher before the
split, with the 51 RAM macros of both compared at their pins (`tools/`, Equivalence of a split). On
commit a183721 `make lint elab` was clean, and `make test` with `TESTS` set to `unit/acl`,
`unit/update_acl` and the 18 top-level cases whose names hold `acl` passed all 40 runs, seed 1 in
Verilator and seed 2 in the team simulator. Mutation row 26, which moved to the line that now registers
`select_op_q`, was killed by `unit/acl`. The rest of `make test`, `make formal` and `make coverage` were
not run after the split.

`PNR_BLOCKS_pnj_acl_matcher` (`MATCHER_BLOCKS`) names six units as the matcher's blocks: one field unit
for each RAM depth, `pnj_acl_field__class` for the four address and port fields (512 words),
`pnj_acl_field__proto` (256) and `pnj_acl_field__dscp` (64), the macro array of the action RAM and the
write-data FIFOs of the rule-valid vector and of the action RAM. The first-match encoders are no longer
blocks. A class-vector read runs from a field block through the AND straight into them, and with the
encoders as blocks that path would cross two blocks, which the budgets do not bound. With its blocks
boxed the matcher synthesizes to 20,748 cells, 3,728 of them registers (`make pnr` on commit bf52781).

| Unit | Cells before layout | Registers | Macros | Setup slack, layout estimate |
|---|---|---|---|---|
| `pnj_acl_matcher`, its 9 block instances boxed | 20,748 | 3,728 | 0 | +22.2 ps |
| `pnj_acl_field__class` | 16,829 | 3,088 | 10 x 256x256 | +27.2 ps |
| `pnj_acl_field__proto` | 15,255 | 3,086 | 5 x 256x256 | +90.3 ps |
| `pnj_acl_field__dscp` | 14,887 | 3,084 | 5 x 256x256 | +60.1 ps |

A field block keeps its macros in one column on the left, their pins facing its cells, and has its own
pins on the right edge, as the action RAM's array does. It routes on M2 to M5 alone and could reach the
cells from a second column only around the ends of the first. The macros are ordered by macro column, so
that the two rows of a 512-word RAM, which meet in one mux for each bit, stand side by side
(`syn/array_column.tcl`). With the rows one above the other, global routing of a 512-word array alone
ended with 842 tracks of overflow. The clock enters at the middle of the right edge
(`syn/array_pins.tcl`), and the M5 straps of the block's grid run over the macros and drop onto their M4
supply straps (`syn/block_macros_pdn.tcl`). The field blocks take the hold of their inputs from the
ideal edge, as every block does. Only the action RAM's array takes it from the clock at its macro
(`syn/block_array_timing.tcl`), because its inputs come from registers of the parent that share the
block's balanced clock tree. From the ideal edge the DSCP RAM's array, when it was a block of its own,
needed some 230 ps of hold delay on each of its 1,025 data inputs. The class field keeps a setup margin
of 20 ps in its repairs (`PNR_FLOW_pnj_acl_field__class`). Without it, hold repair lengthened a path
from a copy word through the compare of its class into the write word, and the block missed setup by 3.3
ps at WC.

The matcher's six field blocks face a middle of 200 um that holds the AND and the encoders, three on
each side, with the right three mirrored so that their pins face the middle, and the action RAM and the
two FIFOs stand at the left end (`BLOCK_FACING`, `syn/block_facing.tcl`). Bit `r` of a class vector
leaves each field at about the same height, so the AND of bit `r` gathers its inputs across the middle.
The matcher's cells are placed at a density of 0.35. In one row (`syn/block_row.tcl`), with the fields
spread over 920 um, global routing still had 622,052 tracks of overflow after 14 of its 30 extra
iterations and was stopped. Facing a middle of 120 um at the default density of 0.60, it failed with
16,504 tracks of overflow beside the small blocks where they stood in the middle, and with 19,565 where
the wires of the left fields enter the middle once they stood at the left end.

The matcher does not pass. With its present floorplan it routes with no DRC violation and meets hold,
but misses setup at WC by 948.6 ps (`make pnr` on commit 473b6ae), on 1,144 endpoints by the router's
timing of the routed layout. Its failing paths are of three kinds, and no floorplan tried closes any of
them:

- A field block's inputs arrive, by its budget, 20 ps after the ideal edge, and its registers see a
  clock tree 280 to 535 ps deep (class field, WC), so hold repair delays each input by most of that
  latency. At the block's pins the timing model of the class field then asks for `leaving_addr_i` some
  1,320 ps before the clock edge, on the path from the copy word's class through the compare and the
  select of the write word. The match-stage registers of the parent that drive these pins sit behind a
  clock tree balanced against the blocks' own. In the routed matcher `match_op_q` is clocked at 836 ps
  and the field at 306 ps, and the worst path, into `leaving_i`, misses by 948.6 ps.
- The class vector leaves the class field 620 to 920 ps after the clock at its pin, by the load it
  drives, from the row select of the RAM, and then runs through the AND and the encoder of its group
  into `select_first_q`. In the routed matcher it leaves a field after 1,112 ps and reaches the AND some
  970 ps later over the buffered wires of the middle, and `select_first_q` misses by 786.1 ps and
  `select_ret_data_q`, behind the return mux, by 813.7 ps.
- The action RAM's array is read in the matcher's last cycle and drives `action_o`, `hit_o` and
  `fault_o`, which have 80% of the period from the ideal edge. The array's clock pin is reached after
  586 ps of the parent's balanced tree, and the array adds 644 ps of its own before its parity leaves it
  at the left end of the core, so `fault_o` misses by 496.9 ps.

A register on the class vector inside each field block, ahead of the AND, would cut the second kind, but
it adds a cycle to the ACL's lookup at its ports, which is a change of the architecture (ACL sections
and the pipeline table) that must first be reviewed, and it was not made. The first and third kinds
follow from the budgets and clock trees of a block, as in the ACL classifier (see Known issues).

### The allocator

`pnj_alloc` is laid out with 29 blocks: its six sub-modules and its 23 size classes. The classes come
in 13 sets of parameters (depth, banked, reserve, reserve extra and gap only), and each set is laid
out once, as the unit `pnj_alloc_class__DEPTH_BANKED_RESERVE_EXTRA_GAPONLY` of `ALLOC_CLASS_SETS` in
the Makefile. The figures of the class units below are of their layouts with the reserves that the
node RAMs and the root pool no longer keep, and the units under their present names have not been
laid out again. Every
class with that set takes its abstract, timing models and layout. The parent's synthesis boxes the
classes by module (`PNR_BOXES_pnj_alloc`), which names each set by a hash of its values. The notes of
that synthesis tell which hash stands for which values, and `BOX_NAMES` (see `tools/`) writes the name
of each block unit into `build/pnr/pnj_alloc/ports/names.txt`, which `syn/block_ports.py` and
`syn/block_views.py` read. A block with several instances takes, on each port, the largest budget
that any of them gives it, and its pin sides from the first of them by instance name. The relist and
the defer buffer are given their default depths by the parent, so their blocks are laid out with the
defaults. The synthesis of the parent goes on to layout with a negative slack, as a block's does,
because it times the pins of its boxes at the synthesis tool's own defaults.

The plan choice (`pnj_alloc_serve`) has 3,129 pins and the slot issue 2,700, more than the M4 tracks
of one edge of a square core hold. The allocator's blocks therefore set `BLOCK_EDGE_PINS`, which makes
a block's core tall enough for all of its pins on one edge, with a fifth to spare, and as wide as its
cells need (`syn/unit_floorplan.tcl`). The core of the plan choice is 10.0 um wide and 181.2 um high.

The plan choice and the slot issue meet every class, so the parent stands them in one column in its
middle as hubs (`PNR_HUBS_pnj_alloc`), with the other blocks in columns on both sides
(`syn/block_hub.tcl`). `syn/block_ports.py` gives each block unit a side, so that all instances of a
unit stand on one side, balancing the number of instances, and writes the arrangement for the
parent's floorplan. A block puts its pins on the edge that faces the hubs. A hub puts each pin bit on
the edge that faces the block its net reaches, and a bit that reaches both sides, the other hub or
only the parent's logic on the less used of its two long edges. The columns of each side are filled
outward from the hubs by instance name, each up to the height of the hub column or of a square of all
the blocks, whichever is higher.

The reports of lost words (`pnj_alloc_lost`) register the acknowledge that they return to a class
(architecture, Lost words), so that no path runs from a class through them back to a class. As a block
they have a path from register to register, from that acknowledge through the choice of the next
report, and meet their budgets.

In `make pnr UNITS=pnj_alloc` on commit e042dd0 the parent's core is 838.1 by 673.9 um, with the
hubs and six columns of blocks on a plan of 837.9 by 649.8 um. The parent does not meet setup. Timing
repair after placement left -3,364.2 ps at WC and repair after the clock tree -2,791.9 ps, against
-4,644.8 ps and -3,732.2 ps with the blocks in five rows by name (commit 6279d9e). The worst path
after placement ran from the head of the defer buffer through the parent's release check into the
plan choice, out as `reserved_o`, through a class's refill request and the slot issue's refill grant
into the start of the release engine. After the clock tree it runs from a class's `refill_busy_o`
through the undo's wait, the undo's burst request, the slot issue's `rel_burst_ready_o` and the
release engine's push into another class, four blocks in one cycle, with a clock latency of some
700 ps over the die. Global routing then ended with congestion, and the flow stopped there: 8,485
nets must cross the edge of the hub column's stretch from (372.8, 294.1) to (437.2, 383.0) um, where
the router counts 7,076 tracks, up to 149% of what detailed routing can fill. The parent has no routed
netlist, so it was not proven equal to its RTL and its power grid was not checked. Wider channels
beside the hubs were not tried.

### Units

Each unit is one module with the parameters that it has in the block, except where the table says
otherwise. Where a module is used several times with other sizes, one of them is laid out, the largest
that fits in one layout. A unit named apart from its module gives the module first in the parameters
column, and is laid out for every instance with those parameters.

| Unit | Parameters | Contains | Macros |
|---|---|---|---|
| `pnj_rst_sync` | | reset synchronizer | 0 |
| `pnj_regs` | `NumPerr = 17` | APB registers, counters, error capture, interrupt | 0 |
| `pnj_sched` | | input FIFO, slot issue, reorder credits, ECMP hash | 0 |
| `pnj_vrf_table` | | VRF table with its write-data FIFO | 4 x 2048x39 |
| `pnj_trie_root` | `Reduced = 1` | S0 with its root pool, chunk counts and write-data FIFO | 4 x 256x256 (152 shipped) |
| `pnj_recirc` | | recirculation merge and split | 0 |
| `pnj_trie_stage_s1` | `Stage = 1` | S1 with its node decoders and counts, and the tiles of its wide and compact memories as 72 blocks | 0, and 72 blocks (114 x 256x256, 324 x 2048x39) |
| `pnj_result_stage` | | result stage | 10 x 2048x39 |
| `pnj_host_table` | | host table, both ways, stash, hashes | 54 x 2048x39 |
| `pnj_acl_search` | `ValueWidth = 16` | range search of one port field, with its level memories and write-data FIFOs | 3 x 128x64 |
| `pnj_acl_first` | | first-match encoder of a group of 64 rules | 0 |
| `pnj_reorder` | | reorder buffer | 2 x 128x64 |
| `pnj_nexthop` | | ECMP group and member reads, response output | 6 x 2048x39 |
| `pnj_update_decode` | | command decoder and completions | 0 |
| `pnj_update_walk` | | route walk of the trie updater | 0 |
| `pnj_update_plan` | | update planner with its locate, spine and step logic | 0 |
| `pnj_update_blocks` | | allocation and release of the blocks of a route update | 0 |
| `pnj_update_build` | | node build of the trie updater | 0 |
| `pnj_update_host` | | host updater with its search and slot logic | 0 |
| `pnj_update_acl_scan` | | boundary scan of the ACL rule updater, with its class logic, a block of `pnj_update_acl` | 0 |
| `pnj_update_acl_stream` | | slot stream of the ACL rule updater, a block of `pnj_update_acl` | 0 |
| `pnj_update_ecmp` | | ECMP group updater | 0 |
| `pnj_update_slots` | `NumReq = 5`, `Carrier = 0`, `Rider = 2` | maintenance slot issuer, write-data bus, return routing | 0 |
| `pnj_alloc_class` | `Depth = 331776`, `Reserve = 0`, `ReserveExtra = 0` | free lists of one memory (compact S1 and S3, the deepest) | 0 |
| `pnj_alloc_serve` | | choice of a waiting request's plan, and the rest of a split block, a block of `pnj_alloc` | 0 |
| `pnj_alloc_relist` | | undo of allocations, newest first, a block of `pnj_alloc` | 0 |
| `pnj_alloc_defer` | | frees held until their command commits, a block of `pnj_alloc` | 0 |
| `pnj_alloc_release` | | release engine of freed blocks, a block of `pnj_alloc` | 0 |
| `pnj_alloc_issue` | | slot bursts of the allocator and its refill reads, a block of `pnj_alloc` | 0 |
| `pnj_alloc_lost` | | reports of lost words, lowest memory first, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__9728_0_0_0_0` | `Depth = 9728`, `Banked = 0`, `Reserve = 0`, `ReserveExtra = 0`, `GapOnly = 0` | free lists of the root pool, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__29184_1_0_0_0` | `Depth = 29184`, `Banked = 1`, `Reserve = 0`, `ReserveExtra = 0`, `GapOnly = 0` | free lists of wide S1, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__22016_1_0_0_0` | `Depth = 22016`, as above | free lists of wide S2, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__9728_1_0_0_0` | `Depth = 9728`, as above | free lists of wide S3, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__512_1_0_0_0` | `Depth = 512`, as above | free lists of wide S4 to S10, seven instances, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__331776_1_0_0_0` | `Depth = 331776`, as above | free lists of compact S1 and S3, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__110592_1_0_0_0` | `Depth = 110592`, as above | free lists of compact S2, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__61440_1_0_0_0` | `Depth = 61440`, as above | free lists of compact S4, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__16384_1_0_0_0` | `Depth = 16384`, as above | free lists of compact S5, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__12288_1_0_0_0` | `Depth = 12288`, as above | free lists of compact S6 and S7, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__4096_1_0_0_0` | `Depth = 4096`, as above | free lists of compact S8 to S10, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__20480_1_32_1_1` | `Depth = 20480`, `Banked = 1`, `Reserve = 32`, `ReserveExtra = 1`, `GapOnly = 1` | free lists of the result RAM, a block of `pnj_alloc` | 0 |
| `pnj_alloc_class__10240_0_0_0_0` | `Depth = 10240`, `Banked = 0`, `Reserve = 0`, `ReserveExtra = 0`, `GapOnly = 0` | free lists of the ECMP member RAM, a block of `pnj_alloc` | 0 |
| `pnj_update_acl` | | ACL rule updater, its rule write and delete sequencing, with the scan and stream as blocks | 0, and 2 blocks |
| `pnj_ram_tile_s1c` | `Kind = 0`, `Rows = 4`, `Columns = 2`, `Width = 51`, `SelectWidth = 2`, `IndexWidth = 5` | full tile of S1's compact RAM (20 of 21 a bank), with its row decode, hit, row select and mux, a block of S1 | 8 x 2048x39 |
| `pnj_ram_tile_s1c_last` | as `pnj_ram_tile_s1c`, `Rows = 1` | last tile of S1's compact RAM, one a bank, a block of S1 | 2 x 2048x39 |
| `pnj_ram_tile_s1w` | `Kind = 1`, `Rows = 4`, `Columns = 1`, `Width = 253`, `SelectWidth = 2`, `IndexWidth = 4` | full tile of S1's wide RAM (14 of 15 a bank), a block of S1 | 4 x 256x256 |
| `pnj_ram_tile_s1w_last` | as `pnj_ram_tile_s1w`, `Rows = 1` | last tile of S1's wide RAM, one a bank, a block of S1 | 1 x 256x256 |
| `pnj_ram_tile_root` | `Kind = 1`, `Rows = 4`, `Columns = 4`, `Width = 1001`, `SelectWidth = 2`, `IndexWidth = 4` | full tile of the root pool (9 of 10), a block of the shipped root stage | 16 x 256x256 |
| `pnj_ram_tile_root_last` | as `pnj_ram_tile_root`, `Rows = 2` | last tile of the root pool, a block of the shipped root stage | 8 x 256x256 |
| `pnj_trie_root_shipped` | `Reduced = 0` | S0 at its shipped size, with the tiles of its root pool as 10 blocks | 0, and 10 blocks (152 x 256x256) |
| `pnj_acl_field__class` | `pnj_acl_field`, `Depth = 512` | class-vector RAM of an address or port field with its copy words and write word, a block of the ACL matcher (4 instances) | 10 x 256x256 |
| `pnj_acl_field__proto` | `pnj_acl_field`, `Depth = 256` | the same for the protocol field | 5 x 256x256 |
| `pnj_acl_field__dscp` | `pnj_acl_field`, `Depth = 64` | the same for the DSCP field | 5 x 256x256 |
| `pnj_ram_macro_array__action` | `Depth = 1024`, `Width = 9` | macro of the action RAM, a block of the ACL matcher | 1 x 2048x39 |
| `pnj_acl_wdata__valid` | `Width = 1`, `SweepWord = 0` | write-data FIFO of the rule-valid vector, a block of the ACL matcher | 0 |
| `pnj_acl_wdata__action` | `Width = 8`, `SweepWord = 0` | write-data FIFO of the action RAM, a block of the ACL matcher | 0 |
| `pnj_acl_wdata_4` | `pnj_acl_wdata`, `Width = 149`, `Depth = 4`, `SweepWord` of an address bound | write-data FIFO of an address search's levels 0 to 6, a block of `pnj_acl_search_addr` | 0 |
| `pnj_acl_wdata_6` | as above, `Depth = 6` | write-data FIFO of level 7, a block of `pnj_acl_search_addr` | 0 |
| `pnj_acl_wdata_12` | as above, `Depth = 12` | write-data FIFO of level 8, a block of `pnj_acl_search_addr` | 0 |
| `pnj_acl_search_addr` | `pnj_acl_search`, `ValueWidth = 128` | range search of one address field with its level memories, a block of `pnj_acl_classifier` with its FIFOs as blocks | 4 x 256x256, and 9 blocks |
| `pnj_acl_search_port` | `pnj_acl_search`, `ValueWidth = 16` | range search of one port field, a block of `pnj_acl_classifier` | 3 x 128x64 |
| `pnj_acl_classifier` | | ACL classifier, its slot delay line and its protocol and DSCP tables with their write data, with the four range searches as blocks | 0, and 4 blocks |
| `pnj_acl_matcher` | | ACL matcher, its rule-valid vector, the AND of the class vectors, the first-match encoders and the action read, with its fields, action RAM and write-data FIFOs as blocks | 0, and 6 blocks in 9 instances |

### Not laid out

These modules hold logic of their own above the units and were not laid out, because each, with the
units below it, is over the 40,000 cells of one layout. Their logic is covered by synthesis alone.
`pnj_update_acl`, `pnj_acl_classifier` and `pnj_acl_matcher`, which were in this list, are laid out
with their units as blocks (see Joining modules and ACL matcher), and the matcher does not pass.
`pnj_alloc` was laid out with its units as blocks and does not meet setup (see The allocator).

| Module | Cells when synthesized alone | What lies above its units |
|---|---|---|
| `pnj_lpm` | 1,298,692 | unit wiring, write-data pops by memory, sweep-done gate |
| `pnj_update` | over 518,145, the allocator's count | command routing to the updaters, slot count of a command that reaches none |
| `pnj_alloc` | 518,145 | request hold and plan choice over the free lists of 23 memories |
| `pnj_update_trie` | 82,246 | sequencing of walk, plan, blocks and build, commit |
| `pnj_acl` | 296,178 | classifier and matcher joined in admission order |

The other instances of a laid-out module are not laid out either: S2 to S10. The allocator's size
classes are laid out as its blocks, one for each set of parameters.

Of the trie stages only S1 is laid out, because it holds the most macros of any stage and every other
stage is `pnj_trie_stage` with the same node logic and no more tiles of either RAM in a bank. By the
macro map and the tile table of the architecture, S1 has 21 compact and 15 wide tiles a bank. S3 has
the same compact RAM, whose tiles are S1's two compact blocks with the same parameters, and 5 wide
tiles a bank against 15. S2 has 7 compact and 11 wide tiles a bank, S4 has 4 compact tiles and one
wide, and S5 to S10 have one tile of each. The columns of every other stage are therefore no longer
than those of S1, and so are the wires between its tiles and its logic. Their tiles with other
parameters (a narrower tile number, a last tile of 3 rows) hold the same macros, decode and mux as
S1's and were not laid out. S1 misses the clock (see Known issues), so the bound is one of size
only, and no stage is shown to meet the clock. S3 was not laid out.

### Results

Figures of `make pnr` at 1,739 ps. Cells are counted after layout, with the buffers and clock tree that
it added, which take `pnj_update_walk` from 34,908 cells to 90,303. Slacks are in ps and the die area
in um2. The run time is that of synthesis and layout of the unit on two threads of a machine loaded
well past its eight cores. The routed netlist of a unit is
`build/pnr/UNIT/results/asap7/UNIT/base/6_final.v`, and the equivalence column gives the checks of the
next section.

Each row comes from one run of `make pnr` with `PNR_THREADS=2` and of `make equiv` on the same units,
on the commit below.

- The `vacant_compact` bit makes the wide RAM's word 253 bits stored. The two wide tiles of S1 were
  laid out again on commit a60a14b, which holds their RTL as it stands, by `make pnr
  UNITS="pnj_ram_tile_s1w_last pnj_ram_tile_s1w" PNR_THREADS=3`, and proven equal to their RTL
  (`make equiv`). Both pass, and under the budgets of S1 they keep +161.9 ps (full tile) and +486.1 ps
  (last tile) of setup slack at WC. S1 with its four tiles was laid out again on the same commit by
  `make pnr UNITS="pnj_ram_tile_s1c_last pnj_ram_tile_s1c pnj_trie_stage_s1" PNR_THREADS=4`: the two
  compact tiles pass with the figures of their rows to the last digit, and the stage, 224,184 cells
  on 3,498,379 um2, was routed with every net routed and no DRC violation, and misses setup by
  2,221.0 ps at WC and 489.1 ps at BC, with hold met (+60.7 ps and +24.8 ps). Its routed netlist was
  not proven equal to its RTL.
- Compact forms changed the trie stages (the wide RAM's word is 252 bits, one wider, and a compact
  form read from it goes to the compact decoder), the wide RAM tiles of S1 and the trie updater's
  walk, plan, spine, blocks and build. The two wide tiles of S1 and the updater's blocks and build
  were laid out again on commit abe5e00, which holds their RTL as it stands, with `PNR_THREADS=2`,
  and proven equal to their RTL (`make equiv`); all four pass, and under the budgets of S1 the tiles
  keep +175.0 ps (full tile) and +443.0 ps (last tile) of setup slack at WC. The stages and the
  updater's walk and plan, which did not pass before, were not laid out again, so their rows are of
  the commits named, on the RTL before that change. The stage's synthesis estimate (`make
  synth-stage`, Stage 1) is +80.0 ps after the change against +48.7 ps on the commit before it, the
  same worst path.

- Every unit that passed before, but those named below: laid out again with the minimum output delay
  of -20 ps on commits b763eed to 08027cb, which hold their RTL as it stands, and proven again. Most figures are the same
  to the last digit as with +20 ps. The ACL first-match encoders lost 40 ps of hold slack, still met.
- The allocator's sub-modules but the reports of lost words and the release: laid out on commit
  1065cbe, which has their RTL as it stands, with the minimum output delay of -20 ps, and proven. The
  release, the command decoder and the trie updater's walk, plan, blocks and build: commit d867ab0,
  with the trims. All proven.
- The allocator's lone size class and its thirteen classes, on the RTL that splits a listed block
  before the gap: commit 8ff4f8a, and the classes of compact S5 and of the member RAM on commit
  6101f3b at a placement density of 0.40 (at the default they left one short on M4 and some 3,500
  violations). All proven. Under the budgets of their parent the class of compact S4 has -8.7 ps of
  setup slack at WC and the others +1.2 ps to +38.3 ps.
- The ECMP updater: commit c085ce0, proven.
- S1 and its four tiles: commit 8c704aa. The tiles were laid out again on it and pass with the
  figures of their rows to the last digit. The stage was routed with no DRC violation and misses the
  clock (see Known issues), and its routed netlist was not proven equal to its RTL. Two trials of other
  settings since then did not reach a routed layout and were taken back (see Known issues).
- The root stage (`Reduced = 1`): commit 08027cb. The root stage at its shipped size and its two
  tiles: commit d39c528 (see below). The layout settings of commits c131d4d to d39c528 change only
  these three units, since the scripts change nothing unless `MACRO_ORDER`, `TILE_PIN_CHANNELS`,
  `BLOCK_MIDDLE` or `BLOCK_PAIR_SLOTS` is set, and no other unit was laid out again after them.

The ACL rule updater and its two blocks were laid out on commit 8628c16 by `make pnr
UNITS="pnj_update_acl_scan pnj_update_acl_stream pnj_update_acl"`, and again on commits 6a54ac2,
cb7d379 (after the changes for the ACL classifier) and a65f8a5 (with the dealt-out pins of the trie
updater's blocks) with the same figures to the last digit, and proven again on each. The slacks of the two blocks are taken from register to register (see Joining modules). Under their budgets the scan had +32.5 ps and
the stream -95.0 ps of setup slack at WC, and +336.3 ps and +355.4 ps at BC, so the stream's head
paths did not reach their budget, and the parent, which times them through both blocks, met setup by
32.2 ps. Its worst path runs from the scan's compare register through the stream and its own logic
into the scan's class release. The cells of the parent do not count its blocks. Its M6 straps
meet the scan with 902 vias of VDD and 861 of VSS and the stream with 760 of each, and the power grid check finds every shape of
both nets connected (`tools/logs`).

S1 and its four tiles were laid out on commit bff19f2 by `make pnr UNITS="pnj_ram_tile_s1w_last
pnj_ram_tile_s1c_last pnj_ram_tile_s1w pnj_ram_tile_s1c pnj_trie_stage_s1" PNR_THREADS=2`, and again on
commit 8c704aa with the same settings and `PNR_THREADS=2`. Every tile passed as a block, and under their
budgets the tiles had +34.9 ps (compact, full), +572.2 ps (compact, last), +175.0 ps (wide, full) and
+443.0 ps (wide, last) of setup slack at WC on commit 8c704aa. The parent's core is 2,526 by 1,378 um,
with a middle of 97 um between the columns of the two banks. On commit 8c704aa it was routed with every
net routed and no DRC violation, with repair in every step, and missed setup by 2,846.7 ps at WC and
890.1 ps at BC (3,660.5 ps and 1,383.3 ps on commit bff19f2, see Known issues). The cells of the parent
do not count its tiles. The power grid check of the flow found both supply nets connected in the
parent and in each tile.

The root stage at its shipped size and its two tiles were laid out on commit d39c528 by `make pnr
UNITS="pnj_ram_tile_root_last pnj_ram_tile_root pnj_trie_root_shipped" PNR_THREADS=2`, with each tile
in four macro columns (see Joining modules), and all three were proven equal to their RTL. Both tiles
passed as blocks. Under its budgets the full tile had -579.2 ps of setup slack at WC and +383.2 ps at
BC, against -1,676.0 ps and -838.0 ps with two columns of eight (commit 1d4d81d), and the last tile
+168.5 ps and +668.2 ps. The stage's core is 2,061.9 by 1,060.6 um, with a middle of 288 um. It was
routed with every net routed and no violation left by the router, and misses setup by 2,296.2 ps at WC
and 651.1 ps at BC (see Known issues). The flow's final report first stopped when the shared disk was
full, as it wrote the parasitics, and that step alone was run again on the same routed design, so the
unit has no `layout.status` and `make pnr` lists it without figures. Its row is taken from that
report. The cells of the stage do not count its tiles. The row of `pnj_trie_root` with `Reduced = 1`
stands for the root stage.

The six blocks of the ACL matcher were laid out on commit bf52781 by `make pnr UNITS=pnj_acl_matcher
PNR_THREADS=2`, which lays out the blocks and then the matcher, and each block was proven equal to its
RTL by `make equiv`. The class field was laid out again with its setup margin by `make pnr
UNITS=pnj_acl_field__class`, and its row is that layout. The fields and the FIFOs are judged on their
paths from register to register, and the action RAM's array, which has none, on all its paths under its
budgets. Under their budgets the class field had -173.3 ps of setup slack at WC and +417.7 ps at BC, the
protocol field +136.3 ps and +634.7 ps and the DSCP field +113.5 ps and +636.4 ps, and the class field's
worst port path is its row select through the parity tree to `rperr_o`. The clock trees of the fields
are 280.3 to 534.6 ps deep at WC in the class field and 125.9 to 353.8 ps in the other two.

The matcher itself was laid out five times on these blocks. The last layout, on commit 473b6ae, routed
with no DRC violation, every net routed and both supply nets whole by the power grid check, and its
routed netlist was proven equal to its RTL with its blocks compared at their pins. It misses setup at WC
by 948.6 ps and meets hold at both corners (see ACL matcher and Known issues). Its cells do not count
its blocks, and 21,266 of them are hold buffers. The earlier layouts stopped in global routing, and
their slacks are those at WC after the repair that follows the clock tree.

| Floorplan | Commit | Core | Clock latency | Worst setup slack | Global routing |
|---|---|---|---|---|---|
| fields in one row with the small blocks (`syn/block_row.tcl`) | a183721, with the block settings of bf52781 and one row | 920.6 by 879.1 um | 385.3 to 1,038.8 ps | -1,172.6 ps, from the action RAM to `fault_o` | stopped by hand after 14 of 30 extra iterations, 622,052 tracks of overflow |
| fields facing a middle of 120 um, small blocks in the middle, density 0.60 | a183721, settings not committed | 890.8 by 879.1 um | 362.0 to 911.6 ps | -1,104.9 ps, from `match_op_q` into a field's `leaving_i` | failed, 16,504 tracks of overflow beside the small blocks |
| fields facing a middle of 120 um, small blocks at the left end, density 0.60 | bf52781 | 975.5 by 879.1 um | 518.5 to 1,091.9 ps | -945.2 ps, from the action RAM to `fault_o` | failed, 19,565 tracks of overflow where the left fields' wires enter the middle |
| fields facing a middle of 200 um, small blocks at the left end, density 0.35 | 473b6ae | 1,055.4 by 879.1 um | 382.3 to 952.4 ps | -909.9 ps after the clock tree, -948.6 ps routed, into a field's `leaving_i` | routed, no DRC violation |

Each layout of the matcher took 14 to 25 minutes on two threads of the shared machine. The blocks of the
first layout ran side by side, because `make pnr` then ran the layouts that a parent waits for up to
`JOBS` at a time (it now runs them one after the other), and the later layouts of the matcher kept those blocks. No other unit was laid out again after
the changes to `syn/unit_floorplan.tcl` and `syn/config.mk`, which touch only the matcher and its
blocks.

The ACL classifier and its blocks were laid out by `make pnr UNITS="pnj_acl_wdata_4 pnj_acl_wdata_6
pnj_acl_wdata_12 pnj_acl_search_addr pnj_acl_search_port pnj_acl_classifier"`. The three FIFOs and the
port search ran on commit 1dd8bc7, and the address search and the classifier on commit 0de86fe, whose
settings differ from those of 1dd8bc7 only for these two units. The five blocks pass, with their slacks
taken from register to register. Under their budgets the address search had +145.7 ps of setup slack
at WC and the port search +378.4 ps, and the FIFOs over +870 ps. The classifier is routed with no DRC
violation and meets hold at both corners, but misses setup at WC by 325.5 ps (see Known issues). Its
cells do not count its blocks, and 40,622 of them are hold buffers. The cells of the address search do
not count its FIFOs. The classifier's M8 straps meet the two address searches with 810 and 840 vias of
each supply net, and its M6 straps each port search with 1,512. In the address search the M6 straps
meet each FIFO with 96 to 266 vias and the M5 straps each RAM macro with 798 to 804. The power grid
check finds every shape of both nets connected in both parents (`tools/logs`).

The allocator's 19 block units and its parent were laid out on commit e042dd0 by
`make pnr UNITS=pnj_alloc PNR_THREADS=2 JOBS=1`, with the classes around the plan choice and the slot
issue. Eight classes were first started side by side, stopped and then continued one at a time from
their last finished step, so the minutes of those count the second part alone. Each block is counted
once, whatever the number of its instances. The rows of the plan choice, relist, defer buffer, release
engine and slot issue are those of their layouts as blocks, which replace their layouts as plain
units, and their slacks are taken from register to register. On that commit the reports of lost words,
with the acknowledge taken straight from the pick, held no path from register to register and missed
their budgets by 356.0 ps at WC. With the acknowledge registered they were laid out again as a block
on commit 6df7c76 by `make pnr UNITS=pnj_alloc_lost`, with the parent's rows of blocks of that commit,
and proven equal to their RTL, and their row is that layout: under their budgets they meet setup by
173.9 ps at WC and 518.7 ps at BC. The classes, whose only change since is that an acknowledge in the
cycle after a new report leaves that report set, and the parent were not laid out again after that
change. Under their budgets the plan choice had -302.2 ps of setup slack at WC, the slot issue
-443.4 ps, the release engine -101.3 ps and the relist -8.2 ps, while the classes ranged from
-8.7 ps to +38.3 ps. Those paths run between blocks through the parent's choice of a class, and are
judged in the parent. The classes whose pins moved to their left edge (those of wide S2, compact S1 to
S3 and S5 to S10, and the result RAM) have new figures, and the others are the same as on commit
6279d9e to the last digit. Every routed block was proven equal to its RTL with `make equiv`.

| Unit | Cells | Macros | Die area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Minutes | Equivalence | Target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `pnj_rst_sync` | 10 | 0 | 400 | +1242.5 | +68.1 | +1323.0 | +31.5 | 0 | 0 | proven | `make pnr` |
| `pnj_regs` | 25,501 | 0 | 8,171 | +48.8 | +67.4 | +757.2 | +27.7 | 0 | 1 | proven | `make pnr` |
| `pnj_sched` | 30,087 | 0 | 9,186 | +425.5 | +65.7 | +948.9 | +17.2 | 0 | 1 | proven | `make pnr` |
| `pnj_vrf_table` | 7,766 | 4 | 36,000 | +236.7 | +74.5 | +827.1 | +30.7 | 0 | 1 | proven | `make pnr` |
| `pnj_trie_root` | 40,387 | 4 | 29,758 | +268.3 | +44.9 | +834.6 | +13.8 | 0 | 1 | proven | `make pnr` |
| `pnj_recirc` | 12,629 | 0 | 3,528 | +755.0 | +42.6 | +905.8 | +19.6 | 0 | 1 | proven | `make pnr` |
| `pnj_result_stage` | 8,979 | 10 | 93,600 | +116.5 | +17.9 | +781.1 | +4.4 | 0 | 1 | proven | `make pnr` |
| `pnj_host_table` | 63,872 | 54 | 307,400 | +154.5 | +66.5 | +857.4 | +24.0 | 0 | 3 | proven | `make pnr` |
| `pnj_acl_search` | 33,232 | 3 | 11,363 | +361.6 | +58.5 | +855.1 | +24.4 | 0 | 1 | proven | `make pnr` |
| `pnj_acl_first` | 199 | 0 | 52 | +580.0 | +84.6 | +821.3 | +40.5 | 0 | 0 | proven | `make pnr` |
| `pnj_reorder` | 39,260 | 2 | 11,144 | +294.8 | +53.1 | +894.0 | +27.0 | 0 | 1 | proven | `make pnr` |
| `pnj_nexthop` | 10,172 | 6 | 114,000 | +206.1 | +49.2 | +859.5 | +24.2 | 0 | 1 | proven | `make pnr` |
| `pnj_update_decode` | 7,601 | 0 | 2,100 | +403.8 | +49.3 | +935.6 | +18.3 | 0 | 1 | proven | `make pnr` |
| `pnj_update_walk` | 94,653 | 0 | 45,936 | +224.5 | +42.9 | +596.2 | +21.8 | 0 | 7 | proven | `make pnr` |
| `pnj_update_plan` | 50,825 | 0 | 12,294 | +114.8 | +66.9 | +641.9 | +20.7 | 0 | 3 | proven | `make pnr` |
| `pnj_update_blocks` | 11,403 | 0 | 2,600 | +195.4 | +26.6 | +664.4 | +14.2 | 0 | 2 | proven | `make pnr` |
| `pnj_update_build` | 24,648 | 0 | 12,958 | +24.6 | +38.7 | +536.6 | +27.5 | 0 | 3 | proven | `make pnr` |
| `pnj_update_host` | 29,508 | 0 | 24,591 | +435.3 | +64.5 | +945.4 | +17.1 | 0 | 1 | proven | `make pnr` |
| `pnj_update_acl_scan` | 32,710 | 0 | 13,865 | +240.2 | +73.8 | +1020.3 | +33.4 | 0 | 2 | proven | `make pnr` |
| `pnj_update_acl_stream` | 30,566 | 0 | 11,812 | +24.2 | +90.3 | +917.9 | +41.7 | 0 | 1 | proven | `make pnr` |
| `pnj_update_ecmp` | 13,024 | 0 | 26,745 | +301.8 | +73.9 | +890.9 | +28.1 | 0 | 3 | proven | `make pnr` |
| `pnj_update_slots` | 22,746 | 0 | 4,473 | +147.1 | +54.4 | +624.2 | +15.7 | 0 | 1 | proven | `make pnr` |
| `pnj_alloc_class` | 32,579 | 0 | 10,934 | +58.2 | +88.9 | +639.1 | +38.4 | 0 | 6 | proven | `make pnr` |
| `pnj_alloc_serve` | 5,834 | 0 | 2,664 | +357.4 | +95.4 | +1080.4 | +44.9 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_relist` | 9,064 | 0 | 3,984 | +701.2 | +91.1 | +1235.4 | +41.9 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_defer` | 8,266 | 0 | 3,986 | +780.9 | +78.4 | +1285.7 | +33.5 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_release` | 4,042 | 0 | 1,589 | +242.4 | +87.1 | +1031.1 | +40.8 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_issue` | 6,445 | 0 | 2,356 | +679.2 | +105.5 | +1238.5 | +49.3 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_lost` | 878 | 0 | 481 | +965.5 | +107.4 | +1372.4 | +47.0 | 0 | 2 | proven | `make pnr` |
| `pnj_alloc_class__9728_0_0_0_0` | 23,847 | 0 | 10,444 | +153.4 | +67.3 | +958.7 | +30.5 | 0 | 15 | proven | `make pnr` |
| `pnj_alloc_class__29184_1_0_0_0` | 25,864 | 0 | 11,144 | +79.7 | +78.1 | +933.6 | +34.2 | 0 | 5 | proven | `make pnr` |
| `pnj_alloc_class__22016_1_0_0_0` | 25,316 | 0 | 11,153 | +63.6 | +77.2 | +937.7 | +35.8 | 0 | 5 | proven | `make pnr` |
| `pnj_alloc_class__9728_1_0_0_0` | 23,854 | 0 | 10,498 | +104.6 | +84.9 | +964.8 | +39.7 | 0 | 5 | proven | `make pnr` |
| `pnj_alloc_class__512_1_0_0_0` | 16,720 | 0 | 7,608 | +112.8 | +88.3 | +964.4 | +38.1 | 0 | 4 | proven | `make pnr` |
| `pnj_alloc_class__331776_1_0_0_0` | 34,639 | 0 | 14,645 | +45.9 | +82.5 | +911.2 | +37.2 | 0 | 16 | proven | `make pnr` |
| `pnj_alloc_class__110592_1_0_0_0` | 28,864 | 0 | 12,409 | +55.8 | +85.0 | +930.2 | +38.3 | 0 | 5 | proven | `make pnr` |
| `pnj_alloc_class__61440_1_0_0_0` | 27,989 | 0 | 11,816 | +78.3 | +78.9 | +932.0 | +36.4 | 0 | 6 | proven | `make pnr` |
| `pnj_alloc_class__16384_1_0_0_0` | 25,659 | 0 | 10,778 | +83.7 | +79.6 | +947.7 | +36.6 | 0 | 10 | proven | `make pnr` |
| `pnj_alloc_class__12288_1_0_0_0` | 24,314 | 0 | 10,514 | +76.7 | +76.6 | +942.9 | +35.4 | 0 | 7 | proven | `make pnr` |
| `pnj_alloc_class__4096_1_0_0_0` | 21,524 | 0 | 9,471 | +114.8 | +80.1 | +967.4 | +36.7 | 0 | 6 | proven | `make pnr` |
| `pnj_alloc_class__20480_1_32_1_1` | 25,619 | 0 | 11,285 | +73.1 | +70.3 | +937.0 | +31.9 | 0 | 6 | proven | `make pnr` |
| `pnj_alloc_class__10240_0_0_0_0` | 24,856 | 0 | 10,430 | +119.8 | +84.5 | +962.3 | +37.9 | 0 | 6 | proven | `make pnr` |
| `pnj_alloc` | 8,431 before layout | 0, and 29 blocks | 571,346 | -2,791.9 after clock tree synthesis | not timed | not timed | not timed | not routed | about 17, stopped in global routing | not run | `make pnr` |
| `pnj_update_acl` | 13,515 | 0, and 2 blocks | 44,607 | +32.2 | +97.0 | +773.3 | +27.3 | 0 | 1 | proven | `make pnr` |
| `pnj_ram_tile_s1c` | 3,086 | 8 | 48,974 | +1109.2 | +446.9 | +1445.5 | +212.0 | 0 | 1 | proven, from any start | `make pnr` |
| `pnj_ram_tile_s1c_last` | 724 | 2 | 12,312 | +1471.9 | +224.6 | +1612.6 | +103.6 | 0 | 1 | proven, from any start | `make pnr` |
| `pnj_ram_tile_s1w` | 4,688 | 4 | 22,028 | +1470.8 | +139.2 | +1612.7 | +64.8 | 0 | 1 | proven, from any start | `make pnr` |
| `pnj_ram_tile_s1w_last` | 1,737 | 1 | 8,244 | +1522.2 | +157.1 | +1634.8 | +72.1 | 0 | 1 | proven, from any start | `make pnr` |
| `pnj_ram_tile_root` | 15,447 | 16 | 107,546 | +473.7 | +301.6 | +1137.6 | +141.9 | 0 | 4 | proven, from any start | `make pnr` |
| `pnj_ram_tile_root_last` | 5,929 | 8 | 58,018 | +1293.9 | +100.9 | +1530.5 | +46.4 | 0 | 2 | proven, from any start | `make pnr` |
| `pnj_trie_root_shipped` | 310,048 | 0, and 10 blocks | 2,200,315 | -2296.2 (missed) | +58.2 | -651.1 (missed) | +24.7 | 0 | about 42 | proven, 10 blocks at their pins | `make pnr` |
| `pnj_trie_stage_s1` | 243,639 | 0, and 72 blocks | 3,498,379 | -2846.7 (missed) | +49.4 | -890.1 (missed) | +27.3 | 0 | 31 | not run on this layout (proven on commit bff19f2, 72 blocks at their pins) | `make pnr` |
| `pnj_acl_field__class` | 34,936 | 10 | 85,327 | +45.7 | +44.1 | +815.7 | +29.5 | 0 | 6 | proven | `make pnr` |
| `pnj_acl_field__proto` | 22,365 | 5 | 42,717 | +263.3 | +70.6 | +999.5 | +35.4 | 0 | 13 | proven | `make pnr` |
| `pnj_acl_field__dscp` | 23,427 | 5 | 42,717 | +266.2 | +54.6 | +997.5 | +35.8 | 0 | 13 | proven | `make pnr` |
| `pnj_ram_macro_array__action` | 132 | 1 | 10,149 | +676.9 | +67.0 | +740.9 | +16.3 | 0 | 6 | proven, from any start | `make pnr` |
| `pnj_acl_wdata__valid` | 49 | 0 | 38 | +1290.5 | +96.1 | +1524.5 | +44.8 | 0 | 5 | proven | `make pnr` |
| `pnj_acl_wdata__action` | 151 | 0 | 103 | +1143.9 | +87.4 | +1454.5 | +40.8 | 0 | 6 | proven | `make pnr` |
| `pnj_acl_matcher` | 121,390 | 0, and 6 blocks in 9 instances | 936,178 | -948.6 (missed) | +76.5 | +219.2 | +34.8 | 0 | 14 | proven, 9 blocks at their pins | `make pnr` |
| `pnj_acl_wdata_4` | 2,593 | 0 | 1,153 | +1151.2 | +84.2 | +1456.4 | +38.4 | 0 | 1 | proven | `make pnr` |
| `pnj_acl_wdata_6` | 3,576 | 0 | 1,676 | +1048.1 | +76.8 | +1404.3 | +32.5 | 0 | 1 | proven | `make pnr` |
| `pnj_acl_wdata_12` | 6,789 | 0 | 3,231 | +1018.7 | +73.4 | +1389.9 | +31.1 | 0 | 1 | proven | `make pnr` |
| `pnj_acl_search_addr` | 56,380 | 4, and 9 blocks | 96,541 | +145.7 | +41.4 | +897.7 | +28.1 | 0 | 2 | proven | `make pnr` |
| `pnj_acl_search_port` | 34,158 | 3 | 17,212 | +454.3 | +40.6 | +1119.8 | +26.4 | 0 | 1 | proven | `make pnr` |
| `pnj_acl_classifier` | 65,860 | 0, and 4 blocks | 466,478 | -325.5 | +70.4 | +362.7 | +15.2 | 0 | 10 | proven | `make pnr` |

## Gate level and equivalence

`make gate` synthesizes the whole block in the test configuration and runs one top-level case on the
netlist from an unknown start, without the RTL's assertions, checkers and backdoor. The last run was
made on the RTL of commit ef1aad0 with the testbench of commit b0a37b2 (which gives the testbench its
own largest block size, so that the netlist's build needs no RTL package), with `tb/mixed_churn` cut
to 20 prefixes and 24 updates, seed 1. The case resets the block in mid-traffic and sends the commands
that the reset cut off again.

| Figure | Value |
|---|---|
| Cells of the netlist of the test configuration | 1,148,129, of which 233,581 are registers |
| Setup slack of that netlist, layout estimate | +34.0 ps |
| Gate-level case `mixed_churn`, 38,283 cycles with a reset in the middle | passed in 652 s (368 s of CPU) |
| Commands completed OK in it | 20 route adds, 2 host adds, 3 ACL rule writes, 5 ECMP group writes |
| Lookup answers checked against the model | 630, all with commands in flight |
| Control outputs unknown out of reset | none, over 38,267 cycles |
| Unknown at the first release of reset | 59 of 59 response bits, 34 of 64 completion bits |

Netlists proven equal to their RTL, with the RAM macros compared at their pins, after a reset of one
cycle. Times are wall times with one or two threads on a machine loaded well past its eight cores.

| Netlist | Cells | Result | Time | Make target |
|---|---|---|---|---|
| ACL rule updater, synthesized alone | 58,174 | proven | 96 s, 338 s in a second run | `make equiv-synth` |
| allocator, synthesized alone, whole | 518,145 | no answer: its 6 GB memory budget ran out | 370 s | `make equiv-synth EQUIV_UNITS=pnj_alloc EQUIV_MEMORY=6` |
| allocator logic outside its sub-modules | 8,435 | proven | 44 s | `make equiv-synth` |
| allocator sub-modules, six, each alone | 370 to 7,729 | proven | 8 to 32 s | `make equiv-synth` |
| allocator size class, 13 sets of parameters, each alone | 14,510 to 26,213 | proven | 58 to 532 s | `make equiv-synth` |
| routed netlists of the 29 laid-out units, each alone, the ACL scan and stream as laid out for their parent on commits 8628c16 and 6a54ac2 | 10 to 90,303 | proven, each on the commit of its layout row; the five RAM units laid out on the tiles in 4 to 33 s | 2 to 94 s | `make equiv UNITS="..."` |
| routed netlists of the four tiles of S1, commit bff19f2, each alone | 724 to 4,510 | proven, with the registers free at the start, since a tile has no reset | 2 s each | `make equiv UNITS="pnj_ram_tile_s1c pnj_ram_tile_s1c_last pnj_ram_tile_s1w pnj_ram_tile_s1w_last"` |
| routed netlist of S1, commit bff19f2, its 72 tiles compared at their pins | 198,084 and 72 blocks | proven | 11 s | `make equiv UNITS=pnj_trie_stage_s1` |
| routed netlists of the two tiles of the root pool, commit d39c528, each alone | 5,929 and 15,447 | proven, with the registers free at the start | 8 s and 12 s | `make equiv UNITS="pnj_ram_tile_root_last pnj_ram_tile_root"` |
| routed netlist of the shipped root stage, commit d39c528, its 10 tiles compared at their pins | 310,048 and 10 blocks | proven | 22 s | `make equiv UNITS=pnj_trie_root_shipped` |
| routed netlist of `pnj_update_acl`, commits 8628c16, 6a54ac2, cb7d379 and a65f8a5, its scan and stream compared at their pins | 13,515 and 2 blocks | proven | 11 s, 5 s, 9 s and 2 s | `make equiv UNITS=pnj_update_acl` |
| `pnj_acl_matcher` with its fields as modules (commit a183721), synthesized flat with its RAM macros, against the same before the split (commit 8c704aa), register by register | 103,643 and 103,684 | proven, 22,293 registers and 51 macros paired | 49 s | `tools/equiv_split.py`, which no make target runs |
| routed netlists of the six blocks of the ACL matcher, each alone, commit bf52781, RAM macros compared at their pins | 49 to 34,936 | proven | 1 to 13 s | `make equiv UNITS="..."` |
| `pnj_acl_matcher`, synthesized alone with its 9 block instances boxed and compared at their pins, commit bf52781 | 20,748 | proven | 9 s | `make equiv-synth EQUIV_UNITS=pnj_acl_matcher__boxed` |
| routed netlist of `pnj_acl_matcher`, commit 473b6ae, its 9 block instances compared at their pins | 121,390 and 9 blocks | proven | 12 s | `make equiv UNITS=pnj_acl_matcher` |
| routed netlists of the three write-data FIFOs and the port search, commit 1dd8bc7, each alone | 2,593 to 34,158 | proven | 2 to 16 s | `make equiv UNITS="..."` |
| routed netlist of the address search, commit 0de86fe, its nine FIFOs and four RAM macros compared at their pins | 56,380 and 9 blocks | proven | 17 s | `make equiv UNITS=pnj_acl_search_addr` |
| routed netlist of `pnj_acl_classifier`, commit 0de86fe, its four searches compared at their pins | 65,860 and 4 blocks | proven | 9 s | `make equiv UNITS=pnj_acl_classifier` |
| routed netlists of the build and the blocks of the trie updater, laid out as its blocks on commits 8451ef1 and 988b82b | 27,207 and 9,620 | proven | 33 s and 12 s | `make equiv UNITS="pnj_update_build pnj_update_blocks"` |
| routed netlists of the allocator's 19 blocks, each alone, commits 6279d9e and 209c0c2 | 886 to 35,899 | proven | 4 to 79 s | `make equiv UNITS="..."` |
| routed netlists of the allocator's 19 blocks laid out around its hubs, each alone, commit e042dd0 | 890 to 34,639 | proven, all 19 | 2 to 70 s | `make equiv UNITS="..."` |
| routed netlists of the 39 units laid out again with the minimum output delay of -20 ps, each alone, commits b763eed to 08027cb, blocks and macros compared at their pins | 10 to 65,860 | proven, all 39 | 1 to 14 s | `make equiv UNITS="..."` |
| routed netlists of the allocator's lone size class, five of its sub-modules and the classes of the root pool and wide S1 to S10, each alone, commit 1065cbe | 4,113 to 32,263 | proven, all 11 | 6 to 141 s | `make equiv UNITS="..."` |
| routed netlists of the allocator's lone size class and its thirteen classes (commits 8ff4f8a and 6101f3b) and the ECMP updater (c085ce0), each alone | 13,024 to 34,628 | proven, all 15 | 2 to 139 s | `make equiv UNITS="..."` |
| routed netlists of the trie updater's walk, plan, blocks and build, the command decoder and the allocator's release, each alone, commit d867ab0 | 4,081 to 94,653 | proven, all 6 | 5 to 98 s | `make equiv UNITS="..."` |

## Known issues

- Missed target: the first NO_MEMORY under random insert and delete churn comes below 85% of the
  memory that fails. The best figures are 84.9% of compact S2 (`tb/alloc_fill`, seed 1), 68.6% to
  79.3% of wide S1 (`tb/alloc_churn_wide` and its 16-run form) and, in the shipped configuration, a
  42-word array refused in wide S4 at 74.8% in the random one-sided memory case (`make
  figures-full`). The allocator did not change in this version, so these figures stand. Moving live
  arrays together was designed in four revisions (design review DR-92 to DR-94, DR-99 to DR-108 and
  DR-114 to DR-131) and none is built, for the reasons below. The miss is recorded here after those
  attempts.
- Under insert and delete churn in the reduced configuration the first NO_MEMORY, always in compact
  S2, came at 84.9%, 89.5%, 87.8%, 88.6%, 85.2% and 89.6% occupancy with seeds 1 to 6 of
  `tb/alloc_fill` in the simulator of `make figures` (commit 8ff4f8a). Seed 1 misses the 85% target
  by two words: a 24-word request refused with 309 words free, the gap at 14 words, the two longest
  listed blocks 23 words and 22 words off the lists. It is listed in `dv/known_failures.txt`.
- `tb/alloc_churn` adds IPv6 /127s and IPv4 /14s below 24 random /8s in one VRF to 70% of compact S2,
  then adds and deletes them at random until the first NO_MEMORY, four times a run. The first
  NO_MEMORY comes at 89.1% to 89.9% of compact S2, since a request of two words or more splits a
  listed block before it takes the gap (design review DR-74). With the gap taken first it came at
  74.9% to 77.0%. Its 16-run form in `make test-long` (`tb/alloc_churn_16`) gave 88.2% to 91.3% in
  Verilator with seed 1 and passed in the team simulator with seed 2.
- `tb/alloc_churn_wide` adds IPv4 /14s at random /8s of VRFs 3 to 6 to 70% of wide S1, then adds
  and deletes them at random until the first NO_MEMORY, four times a run. A /8 becomes a wide node
  with its second /14, so each of the 16 root chunks keeps a wide array in S1 of up to 64 words that
  grows and shrinks a word at a time. The first NO_MEMORY names wide S1 in every run, but at 72.7% to
  79.3% of its 512 words (commit d867ab0), and every delete completes OK. On commit 269a546 the
  refused request was a chunk's array of 24 to 30 words, with 131 to 157 words free, of which the
  gap held 3 to 26, and no listed block was as long as the request. Sixteen arrays of some 25 words each that grow by copy leave free runs
  shorter than the next growth, and no order of sources joins them. The runs
  of seeds 1 and 2 in both simulators, alike in each, are listed in `dv/known_failures.txt`, as are
  the 16-run form in `make test-long` (`tb/alloc_churn_wide_16`: 68.6% to 75.2% in Verilator, 70.7% to
  79.3% in the team simulator). The wide RAMs of S4 to
  S10 of the shipped configuration have the same 512 words.
  A compactor that slides live arrays down over the free runs was designed, reviewed four times in
  three revisions, and not built (design review DR-92 to DR-94). A copy-on-write move needs a free run
  as long as the array it moves, so a compactor stops where every run is shorter than the array above
  it. `make alloc-model` models one two-bank memory under this churn over 16 seeds: without a
  compactor the first refusal comes at 68.9% to 77.3% of 512 words, and with one that slides the
  arrays down from the lowest free run at 84.4% to 86.5%, two seeds under 85%. With two VRFs, whose
  arrays come near 64 words, it reaches only 62.7% to 75.4%. In 2,048 words it gives 91.8% to 94.4%
  with 16 VRFs and 76.3% to 87.8% with 8. The compactor finds the parents of the arrays it moves by
  reading every live word of the parent memories, which in the shipped result RAM would hold route
  commands for some 0.5 s a pass. None of the designs reviewed meets 85% in a 512-word memory whose
  arrays grow by copy to 40 words or more. A further design gives every child array of two words or more a
  header with its parent's key, so that a compactor can walk to the parent of any block it moves,
  holds route adds to a reserve, and raises the wide RAMs of 512 words to 1,536. It was reviewed in
  three revisions (design review DR-99 to DR-108 and DR-114 to DR-131) and is not built: each review
  showed faults, among them waits of a command for the compactor that never end, staging room kept as
  a count rather than a run, and header words that push four memories of the capacity derivation past
  85%.
- The shipped figure is measured on the allocator alone, not through the command port, because a
  top-level fill of a shipped memory would take days of simulation. `make alloc-fill` runs the
  allocator's unit testbench in the shipped configuration on compact S2, the memory that fails first
  in the reduced churn and one of the three that the capacity cases fill most (84.4%). Each command
  grows a block by one word, shrinks one by one word or adds a block of one or two words, with the
  proportions and sizes that `tb/alloc_fill` printed for compact S2 over seeds 1 to 6 (blocks of 1 to
  34 words), and the freed block is released only once the commit has retired. Whether compact S2 is
  also the memory that fails first in a shipped configuration under top-level churn was not measured.
  With a listed block split before the gap is taken the four seeds gave 96.0%, 95.1%, 95.7% and 96.1%
  (commit 8ff4f8a), each refusing the growth of an array to 24 or 25 words with 4,259 to 5,411 words
  free. With the gap taken first they gave 93.3% to 94.5%.
- A route delete no longer fails NO_MEMORY (design review DR-66). In `tb/fill_delete_compact` and
  `tb/fill_delete_wide` every delete completes OK, and every memory is back at its depth once every
  route is deleted, in both simulators: the deletes of the first part run in place while their
  memory is full, and the words they leave are trimmed off the ends of their arrays, or taken out by
  cleanups, as the rest of the routes are deleted. A canonical delete that leaves a word holding
  nothing inside an array, below one that holds a route, keeps it until a trim or an update reaches
  it.
  `tb/delete_full` completes all its 150 deletes OK in both simulators (commit b6d91fe), and
  `tb/fill_delete_result` (`make test-long`) passed in the team simulator with seeds 1 and 2 on commits
  ac736ef, before the trim, and d867ab0, with it. `make test-long` on commit 34d84f9 passed it in both simulators with seeds 1 and 2, with the
  other long cases but the 16-run wide churn, whose four runs fail as listed.
- The wide node has a `vacant_compact` bit and the lookups of S1 to S10 decode vacant positions
  (architecture, Node formats and Addressing), but the trie updater writes none, so the fault below
  stands. The updater's part was reviewed (design review DR-140 to DR-143, Proposed change: vacant
  positions) and is not built. `tb/delete_depth11_compact_recirc` shows the fault with compact
  depth-11 children (55 cycles and 7,605 stall cycles, as the wide case), and it and
  `tb/vacancy_add_back`, `tb/vacancy_trim`, `tb/vacancy_cleanup` and `tb/vacancy_conflict`, which
  check vacant positions at the top level, are listed in `dv/known_failures.txt`. Review finding
  DR-142 (a wide node left holding only vacant positions) stays open in the proposal, and
  `tb/vacancy_cleanup` expects vacant words to be reclaimed once room comes back, which the proposal
  gives no rule for.
- A word that a delete run in place leaves below a depth-10 node keeps IPv6 lookups into it
  recirculating until a later update removes it (interface, Rate and no-stall envelope), so such words
  can take recirculating traffic past the envelope that the routes alone give (design review DR-69).
  Such words now come only from the shrink of an array that a delete cannot get for lack of room
  (DR-95). `tb/delete_depth11_recirc` builds two depth-10 nodes over 30 wide depth-11 nodes each,
  fills wide S1 and empties eight of the 60: the lookups below them take 55 cycles instead of 34, and
  776 lookups in 1,000 cycles stall for 7,605 of 20,000 cycles (both simulators). It is listed in
  `dv/known_failures.txt`. A node of a wide slot that a delete run in place leaves a tail, leaf or
  chain is now written as a compact form in its own word (architecture, Node formats and Route
  delete), so `tb/delete_tail_collapse_recirc` (DR-96) and `tb/delete_refused_s10_recirc` (DR-98)
  pass, with lookups at 34 cycles and no stall cycle, as do `tb/delete_compact_form_depth1_11`,
  `tb/delete_compact_form_depth5` and `tb/delete_compact_form_depth10`. Keeping room for the shrinks
  was reviewed in four designs (DR-95, DR-97, DR-99 to DR-108 and DR-114 to DR-131), none of which
  is built: a reserve in S1 alone is spent by the first such delete and cannot be kept in 512 words
  together with the 85% target, and the designs that compact the node RAMs so that the reserve always
  holds a free run each left faults open in review (a compactor that waits for itself, stranded staging
  room, header words that the capacity derivation does not hold).
- The size class still holds the rule by which a listed block, or the large list's head and second
  block, holds an ordinary request's reserve. No memory uses it now: the node RAMs, the root pool and
  the member RAM keep no reserve, and the result RAM holds its reserve in the gap alone. The logic is
  constant in every instance and was not removed, to keep the change small.
- The mutation rows on the in-place delete, the trims, the move back, the cleanup queue and the
  result RAM's gap reserve (rows 97 to 106, and row 96, which puts back the old order of sources) are
  all killed by unit testbenches or `tb/alloc_churn`, so no row shows what the top-level delete cases
  catch on their own. The cleanup queue never holds more than one key, so no test reaches its bound
  or the drop of a key that finds it full, and no row was written there.
- The worst route update is derived at 128 slots only while its single words come from the single
  list or the top pointer. A single that splits a multi-word block costs up to 5 slots (2 for a
  two-word block), and with every single of the shape served that way the update could take up to 189
  (design review DR-54). A worst-shape update that fails PARITY at its last copy read undoes its
  allocations after the carrier window has closed and takes up to 132 (DR-59). An ECMP write of 64
  members is derived at 46 slots when its allocation is a pop, 49 when it splits a size-list block and
  50 when it pops the large head, whose refill reads go out alone. The earlier derivation counted a
  release at 9 slots and a split at 3, where the RTL issues up to 11 and 5. `tb/slots_large_list`
  builds both shapes on the large list and measured at most 107 and 43 (`make test`, seeds 1 and 2 in
  both simulators, commit 4ce3a30). In its last four rounds the first worst route update of each round
  pops the large head in all three memories of the shape, and those adds took at most 103 slots.
- The whole block meets 575 MHz by only 4.8 ps by the layout estimate (`make synth` on commit
  a60a14b), in the allocator's release, against 1.6 ps in the trie updater's planner on commit 52af01c. Runs on unchanged logic have moved such paths by 40 ps or more, so the
  margin of the block is smaller than the change that an edit elsewhere makes to the synthesis
  result. The whole block has not been placed.
- S1 at its shipped size misses 575 MHz by 2.2 ns once routed with its RAM tiles as blocks (commit
  a60a14b, see Layout, Results, and 2.8 ns on commit 8c704aa). Laid out flat (438 macros on a die of 1.64 by 1.38 mm), it missed
  by 4.8 ns after placement and was not routed, after two attempts (log excerpt in `tools/logs`). The
  worst paths cross the macro field twice within one cycle. A copy write took the word read in the
  cycle before (the copy forward of the stage) and broadcast it to every macro of the other bank, and
  the lookup read runs from the row select through the mux of a whole bank into the count and add.
  Each crosses some 1.5 mm of wire, which no buffering covers in 1,739 ps, so the synthesis estimate
  (+22.6 ps on the RTL before the removal of constant registers, from which S1 was laid out) does not
  hold. In the first attempt, timing repair after the clock tree ran out of memory
  at -3.4 ns. In the second, with repair skipped, global routing still had 620,505 tracks of overflow
  after 11 of its 30 extra iterations and was stopped, because the macro buses can cross the columns
  on M6 alone. A fix needs at least one more cycle of read latency in the RAM wrapper (the row select
  and a mux level registered beside the macro rows, and a registered address fan-out), and the copy
  write moved at least two slots after its read by the trie updater, since the forward cannot cross a
  register. A third attempt built exactly that for S1 to S3 (a read register after the row and bank
  mux, and copy writes that skip the newest copy read of their stage). It raised the synthesis
  estimate of S1 from +15.1 ps to +57.4 ps and the slack after placement from -4,791.6 ps to
  -3,774.4 ps, with timing repair skipped. The worst path left is the row-enable chain of a bank, some
  200 buffers long, and global routing still had 170,799 tracks of overflow after 13 extra iterations
  when it was stopped. The register also adds six cycles to a recirculated lookup, so that a lookup
  accepted behind one took 67 cycles in `tb/latency` and `tb/rate_burst`, over the 64-cycle target
  (design review DR-43). The change was therefore not kept, so S1 as it stands misses by 4.8 ns
  after placement, and the best figure of any attempt is -3,774.4 ps, not routed. A fix needs a registered row-enable and address fan-out as well,
  which costs a further cycle per stage and pass, and cycles taken out of the path of a recirculated
  lookup elsewhere (at least three for the read register alone), or fewer macros per bank.
  Since then every macro array is built of tiles of four macro rows, each with its own row decode
  and its own registered hit and row select, and the stages and the root add a base by carry select
  (architecture, Field crossings and Tiles), with no cycle added. Synthesized alone, S1 meets the
  clock by 44.1 ps and the root by 5.4 ps (`make synth-stage` on commit d64cbe1), against 35.6 ps
  and 64.7 ps on the commit before. The worst path of S1 now runs from the hit register of a tile of
  the wide RAM through the OR of the tiles, the bank mux and the child count into the output
  register. The worst path of the root is the write of a root word, from the read pointer of its
  write-data FIFO through the parity tree of the 1,000-bit word to the macros, logic that the change
  did not touch, and its count cycle keeps 78.9 ps.
  Copy writes now take the copy register only, in the bank-paired order of the architecture (Copy
  register), which removes the copy forward without a read register and keeps a copy at `n + 2`
  slots.
  S1 was then laid out with the tiles of its RAMs as 72 blocks (see Joining modules). On commit
  bff19f2 it was routed with no DRC violation and missed setup by 3,660.5 ps at WC and 1,383.3 ps at
  BC. On commit 8c704aa, with the compact forms and the same settings, it was routed with no DRC
  violation, met hold and the recovery and removal of `rst_ni`, and missed setup by 2,846.7 ps at WC
  and 890.1 ps at BC (`make pnr`). The worst path of each kind in that layout, at WC after routing, in
  ps (`make stage-paths`):

  | Start of the path | Tile clock | Tile clock to output | Crossing and OR | Node logic | Register clock | Slack |
  |---|---|---|---|---|---|---|
  | `rdata_o` of a compact tile | 1,030.6 | 1,137.4 | 2,918.9, 49 buffers | 947.8 | 1,453.9 | -2,846.7 |
  | `rdata_o` of a wide tile | 1,145.3 | 841.5 | 2,948.4, 56 buffers | 986.3 | 1,453.9 | -2,728.4 |
  | `rparity_o` of a compact tile | 1,027.2 | 1,367.1 | 2,276.8, 31 buffers | 815.5 | 1,453.9 | -2,298.6 |
  | `rparity_o` of a wide tile | 1,145.3 | 1,244.4 | 1,920.4, 30 buffers | 894.7 | 1,461.0 | -1,993.2 |

  The crossing runs from the tile's pin through the OR of the bank's tiles to the first gate that is
  neither a buffer, an inverter nor a plain AND or OR, here the bank mux, and the node logic runs from
  there through the node decode, count and add into `out_slot_q`. The worst output misses by 1,503.5
  ps: `out_slot_q[112]` is clocked at 1,549.7 ps, and its wire to `slot_o[112]` takes 1,250.5 ps after
  its 91.9 ps from the clock. The worst path runs from compact tile 9 of bank 1, whose pins face the
  channel across the middle of the core at x = 2,183 um, through its OR4 in that channel, then 680 um
  down to an OR5 at the bottom edge, along that edge to the middle, up the middle to the bank mux and
  node logic at the centre, and up again to its output register at the top edge, some 3.0 mm of wire
  for 1.6 mm between its ends. The cells of the stage stand in the 97 um middle and the channels
  between the tiles, the only places free of blocks. Of its 243,639 cells some 94,500 are hold
  buffers, 81,584 of them in the middle, because the inputs reach registers whose clock comes 1.5 ns
  after the edge. The clock tree has 42 levels and 2,725 sinks, and its latency after routing is 854
  to 1,265 ps at the tiles and 1,487 to 1,579 ps at the stage's registers. The outputs are budgeted to
  leave by 1,391.2 ps, so a register clocked 1.5 ns after the edge cannot meet them wherever it
  stands. That layout was made from commit 8c704aa with `PNR_THREADS=2`, and its routed netlist was
  not proven equal to the RTL. The positions, cell counts and latencies of this paragraph were read
  from that layout by scripts that were not committed.

  No floorplan of these tiles closes these paths at this cycle structure. `make stage-bound` times the
  netlist of S1 as synthesized against the timing models of its tiles with no wire at all and an ideal
  clock, which leaves +191.9 ps from `rdata_o` of a full wide tile, +78.3 ps from its `rparity_o`,
  +266.7 ps and +291.0 ps from a full compact tile, and more from the last tiles. The same target
  gives the least delay of a wire repeated at even spacing by the best single cell of the slow
  library: 491 ps/mm on M6 and M7, the only layers that cross a tile, and 655 ps/mm on M4 and M5, with
  the cells standing anywhere, over the tiles too. All points within a Manhattan distance r of the
  node logic cover at most 2r² of area, so the farthest of the wide RAM's 114 macros (318,402 um²) is
  at least 399 um from it and the farthest of all 438 macros (1,415,783 um²) at least 841 um, with the
  wide RAM innermost. At the least wire delay the wide parity read then keeps 78.3 - 195.9 = -117.6 ps
  and the compact data read 266.7 - 412.9 = -146.2 ps. With the tiles as laid out (633,272 um² of wide
  tiles, 2,616,856 um² in all) the distances are 563 um and 1,144 um and the slacks -198.1 ps and
  -295.0 ps. These bounds take a clock of no skew, so they hold for any balanced tree. A tree skewed
  on purpose can lend the count cycle what the output path does not use: the tile's clock travels out
  to it and its data back, and the output register stands at the pin, clocked as late as the outputs
  allow. The wire out to the farthest compact macro and back then has 1,391.2 - 91.9 + 266.7 = 1,566.0
  ps. With the node logic, the clock pin and the outputs at one edge and the macros in a half diamond
  around them, that wire is 2.38 mm long for the macros alone (1,168.5 ps, 397.5 ps to spare) and 3.24
  mm for the tiles as laid out (1,588.6 ps, 22.6 ps short), before the delay of the tree's own cells.
  With its tiles as laid out S1 therefore cannot meet 575 MHz at its shipped size in this cycle
  structure, whatever its floorplan and clock tree. The trees that the flow built for it put the tiles
  0.85 to 1.27 ns after the edge and the registers about 1.5 ns after it, later than its outputs
  allow.

  Two trials of the floorplan and flow settings since then did not reach a routed layout, and both
  were taken back. The second had the settings of commit c8637db for S1, on the RTL of commit 8c704aa,
  and the first differed from it only in keeping timing-driven placement. The first put every pin on
  the bottom edge between the innermost compact columns, with the clock pin in the middle, so that no
  read would run to an output register at the far edge. After placement its worst slack was -13,466.2
  ps against -7,699.0 ps at the same step of the layout of commit 8c704aa (the script of `make
  stage-paths STAGE_PATHS_STEP=place`, on a placement that the next trial has since replaced), because
  the placer led the reads back and forth along the channels, and it was stopped in the clock tree.
  The second kept those pins and placed the stage for wire length alone. After the clock tree and its
  repair it missed by 5,520.2 ps (5,575.9 ps in the layout of commit 8c704aa), and global routing
  ended in congestion where 2,822 nets cross the inner end of the channel of bank 0's compact tiles,
  which has 2,156 tracks. Trees built on the placement of commit 8c704aa with other options of the
  router, on settings that were not committed, put the stage's registers at 1,130 to 1,165 ps with the
  tiles' own trees left out of the balance, which the outputs could meet but which takes up to 669 ps
  of a compact tile's own tree out of the count cycle, and at 1,330 to 1,559 ps with up to 900 ps of
  skew allowed for the data paths, with the worst slack before repair no better (-7,705.0 ps against
  -7,576.8 ps).

  The paths call for the crossing in a cycle of its own that the architecture gives for a tiled memory
  (Tiles): a register on the OR of each bank's tiles, at the side of that bank, ahead of the bank mux
  and the node logic. In RTL terms that is a read register in `pnj_stage_mem` per bank after
  `pnj_ram_macro_array`, with the bank select delayed to match and the node decode, slot and copy
  registers of `pnj_trie_stage` moved one cycle later, which adds a cycle to every stage and pass, so
  two to a recirculated lookup at each stage (design review DR-43). An OR split into a register per
  column of tiles before the bank's OR would shorten the wires further at a second cycle. Neither
  takes work out of the crossing without a cycle: the node decode, count and add need the whole word
  of the bank, and a tile that did them would carry the stage's node logic 72 times. The RTL is
  unchanged.
- The root stage at its shipped size (`pnj_trie_root_shipped`, 152 macros in 10 tiles of the root pool)
  misses setup at both corners. Its first layout, on commit bff19f2, stopped at global routing with
  594,236 tracks of overflow, with the 2,047 pins of each tile on 156 um of its top edge. On commit
  1d4d81d, with the pins on two edges of tiles of two macro columns, the core was 1,687.0 by 1,540.1 um,
  the clock tree reached 27 levels with latencies of 1,269 to 2,298 ps, hold repair added some 135,000
  buffers, and the stage missed setup at WC by 6,268.9 ps after global routing. Its detailed routing
  was stopped in its fifth pass with 33,086 violations.
  On commit d39c528 each tile has four macro columns and is 369 um high (see Joining modules), and the
  core is 2,061.9 by 1,060.6 um. The clock tree reached 33 levels, with latencies of 718 to 1,580 ps and
  a skew of 862 ps, and the hold repairs after it added 49,927 and 53,997 buffers. Global routing
  finished with every edge within its free tracks (787 tracks over the platform's derated capacity,
  none over the real one), 15,003,856 um of wire and 273,732 nets, and its repair added 20,680 buffers
  and 26,161 hold buffers. After it the stage missed setup at WC by 2,208.4 ps and met hold at BC by
  0.1 ps. Detailed routing made its first routes with 102,967 violations and cleared them in two
  optimization passes, in 21 minutes. Once routed the stage misses setup by 2,296.2 ps at WC and by
  651.1 ps at BC, and meets hold by 58.2 ps at WC and 24.7 ps at BC.
  Two layouts before it, on the same tiles, stopped at global routing. With channels of 72 and 48 um
  (commit c131d4d) it overflowed by 25,500 tracks, and with channels of 120 and 96 um (commit 25f459f)
  by 23,512, both where the channel between the pairs of the left side met the lone tile of the inner
  column. Their setup slacks at WC after the clock tree were -3,746.5 ps and -2,900.7 ps, against
  -2,049.0 ps on commit d39c528.
- The worst path of the routed root stage runs from the read data of a tile (`gen_tile[5]`,
  `rdata_o[307]`) through the OR of the 10 tiles into a result register (`result_bits3_q[40]`). The
  tile's clock pin sees the clock at 656 ps, its read leaves the tile 1,397 ps later, and the wire to
  the first OR gate takes another 1,839 ps through 18 buffers. The register's clock comes 770 ps after
  the tile's. The tile's own clock tree takes 397 to 659 ps over 20 levels for 19 sinks, and a limit of
  100 um between its buffers (`CTS_BUF_DISTANCE`, tried and not kept) changed nothing. Under its budgets
  the full tile misses setup by 579.2 ps at WC, from its row select through the fan-out to the 4:1 muxes
  and the parity tree to `rparity_o`, which the laid-out netlist takes behind the mux. The paths still
  call for the crossings in cycles of their own that S1 needs: a register on the OR of the tiles ahead
  of the root's node logic, a cycle more of read latency, and one on the write word ahead of the tiles.
  Two changes that keep the cycles were looked at and not made. The write word's parity taken before the
  write-data FIFO would shorten the write path, which was not the worst in these layouts. A chunk select
  inside each tile would not narrow the OR of the tiles, because a walk or a maintenance read returns
  the whole word in the same cycle. The RTL is unchanged, and the root stage keeps the row of its
  reduced configuration (`Reduced = 1`).
- `pnj_update_ecmp` missed hold after routing in its first layout, by 111.7 ps at WC and 61.4 ps at
  BC, because the flow's hold repair stops at a fifth of the unit's cells and the unit takes a register
  input at nearly every one of its ports. With hold repaired once more after the clock tree it passes.
- The ACL matcher does not pass `make pnr`. Laid out with its six field modules as blocks, it misses
  setup at WC by 948.6 ps (`make pnr` on commit 473b6ae, see ACL matcher). Three kinds of path fail. A
  field block delays its inputs by most of its own clock latency to meet hold at the 20 ps minimum delay
  of its budget, which leaves the parent's match-stage registers too little of the period to reach it.
  The class vector leaves a field block up to 920 ps after the clock at its pin and still has to pass
  the AND and an encoder. The action RAM's array drives `action_o`, `hit_o` and `fault_o` in the cycle
  of its read, behind both the parent's balanced tree and its own. A register on the class vector ahead
  of the AND, in each field block, would give the second kind a cycle of its own, and one on the action
  read the third, but each adds a cycle to the ACL's lookup and changes the architecture, and neither
  was reviewed or made. The first kind calls for the block's hold at its inputs to be left to the
  parent, as the ACL classifier item below proposes. Global routing also failed in the first three
  floorplans tried, with 16,504 to 622,052 tracks of overflow where the 6,150 wires of the class vectors
  enter the logic between the fields, and the present floorplan routes only with a middle of 200 um and
  a placement density of 0.35.
- The budgets that `syn/block_ports.py` gives the ports of a block bound a path that runs from one
  block straight into another, but not one that runs through a block and then through the parent's
  logic into another block, whose port budgets add up to more than one period. The ACL rule updater
  meets setup at WC by 32.2 ps on such a path with the blocks of commit 8628c16, and missed by
  171.4 ps with those of commit ec41f93, whose budgets differed only on the nets between the blocks.
  The stream misses its own budget by 95.0 ps at WC, on the head of its return FIFO, which the parent
  absorbs. A layout of the blocks from other RTL or settings may need the budgets set again, and a
  budget derived from the parent's timing of each such path would replace the fixed shares.
- The ACL classifier with its searches as blocks misses setup at WC by 325.5 ps on 440 endpoints
  (`make pnr` on commit 0de86fe), all on paths through its own ports. The return word runs from the valid
  output of an address search through the select of the 149-bit return mux to `ret_word_o` (160
  endpoints with the fault and return flags). Most of the others are paths from the inputs into the
  classifier's table FIFOs (156, from the write data and the sweep), its delay line and the searches.
  The worst runs from `op_i` through the write decode and a search to `pop_o`. Two clock trees lie in
  front of the searches' registers, the classifier's (387.3 ps at their pins) and their own (up to 441.6
  ps in an address search), and the clock tree synthesis balanced the classifier's registers against
  both, to up to 1,063.9 ps. Inputs with 20 ps of minimum delay then needed 40,622 hold buffers, and
  every path from an input or to an output lost that latency. An address search also pads its own inputs
  for hold against its tree (about 1.1 ns of buffers at WC on `read_i`), which its model passes on to
  the parent. In `pnj_acl` the classifier's inputs and `pop_o` meet registers and its return goes to the
  matcher, so a layout of `pnj_acl` with the searches as its blocks would start and end most of these
  paths at registers. Within the method, a block port on a path through the block, or on one that
  reaches the parent's own ports, needs a budget that counts the parent's share, and a block's inputs
  could take a minimum delay near its own clock latency, which leaves their hold to the parent.
  `make pnr UNITS=pnj_acl_classifier` on commit 8c704aa gave the same -325.5 ps to the digit. No
  register path joins the classifier's registers to those inside the searches, so the balance against
  the searches' trees buys nothing and costs every port path its latency. A trial on RTL and settings
  that were not committed decoded each search's first pop and steered the return mux from the
  classifier's own delay line, so that no path ran from an input through a search to an output, and
  built the classifier's tree without the searches' insertion delays: the classifier then missed by
  297.7 ps at WC, routed with hold met, on long wires across its 683 um die from its inputs into the
  searches (-298 ps) and from the searches to `fault_o` (-268 ps) and `ret_word_o` (-249 ps). With
  that RTL the port search, whose pins moved once two of its outputs were left open, ended with 8 to 15
  shorts at the foot of its right edge, so the change was not kept.
- Not every module was laid out (see Layout). Three modules that join units (`pnj_lpm`, `pnj_update`,
  `pnj_acl`) have not been tried with their units as blocks, and the trie updater, the allocator and
  the ACL matcher were tried and do not pass (items above and below). The root stage was laid out at the reduced
  depth, 4 of its 152 macros, as a plain unit, because at full depth its read mux takes it to 44,457
  cells, and at its shipped size with its tiles as blocks it is routed and misses setup (see above).
- The layout scripts keep two ways of standing blocks in several rows (`BLOCK_ROWS` with
  `syn/block_rows.tcl` in the ACL classifier and its address search, and `BLOCK_GRID_ROWS` with
  `syn/block_grid.tcl`, which no parent uses since the allocator stands its blocks around its hubs) and two grids for a block with RAM macros
  (`syn/block_search_pdn.tcl`, `syn/block_macros_pdn.tcl`), written in trials made side by side. Each
  parent's figures come from its own, and one of each pair is to go once the layouts are made again.
- The trie updater is not laid out. With its walk, plan, blocks and build as blocks
  (`make pnr UNITS=pnj_update_trie`, which alone lays the four out as its blocks) the walk failed in
  hold repair or in global routing on M2 to M5 in each of its five trials, the plan failed in global
  routing in its three, and the timing model of the build came to 4.25 GB at WC (see Joining modules).
  Without the trie updater in `UNITS`, `make pnr` lays the four out as plain units, as their rows give.
- The allocator laid out with its 29 blocks misses setup at WC by several nanoseconds, which no budget
  or repair recovers, and its global routing ends with congestion (see The allocator). With the blocks
  in five rows by name (commit 6279d9e) its worst path after the clock tree (-3,732.2 ps) ran from the
  plan result of compact S3's class (`plan_ok_o`) into the plan choice, out as `reserved_o`, through
  the parent's logic into the refill request of the same class, into the slot issue and back out as
  that class's refill grant, crossing the parent four times between blocks up to 750 um apart. The
  classes now stand around the plan choice and the slot issue, whose pins face them on two edges
  (commit e042dd0): that left -2,791.9 ps after the clock tree, on another path through four blocks
  (the undo's wait on a refill, the slot issue's ready for release bursts and the release engine's
  push into a class), and global routing ended with congestion where 8,485 nets must cross the
  channels beside the plan choice and the slot issue, which hold 7,076 tracks. Registering the refill
  grant in the slot issue and the reserve flag in the plan choice was written down and reviewed
  (design review DR-132 to DR-138) and is not built: as written it still leaves paths across two
  channels, a release wait that can hold a command forever, and formal proofs that lose their free
  cycles, and the ready of the release and undo bursts needs a register as well. Only the registered
  acknowledge of the lost-word reports, reviewed with it, is built. The allocator synthesized flat
  meets the clock by 25.6 ps on the layout estimate, which places its cells together.
- `make equiv-synth` now proves the size classes with all five of the allocator's parameters, and has
  not been run with them.
- The ACL cases are still among the longest of `make test`. A rule write or delete issues a
  maintenance slot in every cycle that the scheduler gives it while a step streams, and waits about 27
  cycles, the round trip of a read, where a step needs the returns of the one before. With lookups
  offered at 60% of cycles in `tb/acl_update_slots`, these waits take 5% of the cycles left to the
  updater at 128 boundaries per field and under 2% at 508. Loading takes 2.58 million cycles for the
  1,024 rules of `tb/acl_random_scan` (about 2,500 a rule, at about 2,000 slots each, 539 s in
  Verilator) and 896,615 cycles for the 255 rules of `tb/acl_table_full`. `make test` still runs
  `tb/acl_random_scan` with 256 rules and `tb/acl_update_slots` with 64, and the full counts are left
  to `make test-long`.
- A class-vector word that goes bad makes every later ACL write and delete complete PARITY at its scan
  until reset, because only a column pass would rewrite the word and no command reaches one (design
  review DR-26).
- Both capacity cases leave several memories a little over the occupancy of the capacity derivation,
  so both end with TEST FAILED. Both ran at full count on commit 8ff4f8a, and again on commit bf0a209, after the trims, with every figure below the same but the run times (7,117 s and 6,370 s of CPU for case A, 6,700 s and 6,119 s for case B on bf0a209), in the shipped configuration (`make figures-full JOBS=4 FULL_SIMULATOR=verilator VERILATOR_OPT=-O2
  FULL_THREADS=1 FULL_RUNS="capacity_single_vrf capacity_spread_vrf"`, one thread each), each loading 262,144 IPv4 prefixes and then 65,536 IPv6 prefixes through the
  command port and then offering three lookups a prefix (the prefix's own address, a random address
  and an address one bit past an edge of the prefix), 983,040 in all, each checked against the model.

  | Figure | Case A, one VRF | Case B, 4,096 VRFs |
  |---|---|---|
  | Adds completed OK | 327,680 of 327,680 | 327,680 of 327,680 |
  | Cycles of the load, cycles an add | 101,024,222, 308 | 98,862,386, 302 |
  | Trie and result bits per IPv4 prefix after the IPv4 prefixes (target at most 96 for case A) | 62.5 | 82.5 |
  | Lookups answered as the model gives | 983,040 of 983,040 | 983,040 of 983,040 |
  | Run time, wall and CPU | 7,446 s, 6,154 s | 7,785 s, 6,404 s |

  On commit ef1aad0, when the gap was taken before a listed block was split, the IPv6 add of command 325,884 of
  case A (a /64) completed NO_MEMORY in wide S3 at 81.7%, and its lookup was the one wrong answer.

  The end occupancy of every memory that holds more than the reserve, with its reserve, against the
  occupancy that the derivation gives for the same case (rounded to 0.1, over which a memory fails):

  | Memory | Case A | Derived | Case B | Derived |
  |---|---|---|---|---|
  | root pool | 0.0% | 0.0% | 84.2% | 84.2% |
  | wide S1 | 1.2% | 1.2% | 83.6% | 84.0% |
  | wide S2 | 84.0% | 84.0% | 2.1% (over) | 2.0% |
  | wide S3 | 81.7% | 82.0% | 0.7% | 0.7% |
  | wide S4 | 37.3% (over) | 35.0% | 12.9% | 12.9% |
  | wide S5 | 13.9% (over) | 13.1% | 12.9% | 12.9% |
  | compact S1 | 1.0% | 1.0% | 84.4% (84.44, over) | 84.4% |
  | compact S2 | 2.9% | 3.0% | 84.3% | 84.5% |
  | compact S3 | 84.4% (84.44, over) | 84.4% | 16.3% | 16.3% |
  | compact S4 | 81.4% (over) | 81.3% | 72.3% | 72.3% |
  | compact S5 | 68.7% | 68.8% | 67.9% (over) | 67.8% |
  | compact S6 | 63.9% (over) | 63.4% | 64.3% (over) | 64.2% |
  | compact S7 | 58.3% (over) | 58.1% | 58.8% (over) | 58.6% |
  | compact S8 to S10 | 79.4% | 80.9% | 81.5% (over) | 81.2% |
  | result RAM | 73.7% | 74.2% | 0.2% | 0.3% |

  The large memories exceed the derivation by 0.04 to 0.3 points, and wide S4 and S5 of case A hold
  12 and 4 words more than derived. Where the derivation undercounts was not traced. The derivation
  and the memory table were not changed to fit these results.
- The ACL rule updater, the host updater, the route update planner, the allocator and the top level
  were split into sub-modules, so that no RTL file is over 600 lines of logic. The equivalence checker
  proved the host split and the top-level split equivalent to the single modules, the latter with every
  unit below the top compared at its pins. The planner was synthesized alone before and after its split,
  and the two netlists were proven equivalent register by register, while a check of the new netlist
  against the old RTL gave no answer within 15 minutes. For the ACL split the checker gave no answer
  after an hour's budget on a shared machine, nor did a sequential check by ABC, and for the allocator
  split it gave no answer within its budget, so only the tests show these two unchanged from the single
  modules. Their netlists are now proven equal to their own RTL (see Gate level and equivalence), which
  shows synthesis right but says nothing of the split.
- The allocator meets 575 MHz by only 25.6 ps when synthesized alone (`make build/synth/pnj_alloc.log`
  on commit 35a90a2), on the path from the request size through the plan of every memory, and by
  18.8 ps on that path in the whole block (commit ef1aad0).
- Line coverage in Verilator adds about 64% to the run time of a top-level case (measured on a short
  ACL case), which still costs less than a second build with its own runs of the cases.
- The formal proofs are bounded where the order of a queue or register file is checked. The
  allocator's exclusive ownership is proved only to a bound, in one memory of 32 words with blocks
  of at most 4 words, for 14 free cycles after each of two fixed command runs that leave a block on
  every list. Its answer bound of 24 cycles is checked by a third task for one request of any size
  made after the first fixed run, with only the slot issuer and the memory free, and only up to cycle
  290, 33 cycles after that run ends, so an answer held back by more than a few cycles of waiting on
  the slot issuer or the memory is not reached. The allocator sharing of the trie and ECMP updaters and the response bound at the
  block's ports are not proved. Each of these is checked by a concurrent assertion in every
  top-level case as well (see the verification plan, section Formal properties).
- The two allocator proofs took about 90 s of CPU each, but failed on the 600 s wall-clock limit of
  `make formal` once, at a load average of 60 to 70. The third, `alloc/answer`, took 679 s of wall
  time at a load average of about 20 with 60 s of CPU, so it is the proof nearest that limit.
- The allocator's netlist was proven in parts, each synthesized alone. The flat netlist of the whole
  allocator was not proven, because the checker ran out of memory on it, with a budget of 6 GB and,
  in an earlier run, at 9 GB. The whole-block synthesis and `make equiv-synth` were not repeated after
  the change of the allocator's reserve rule, but the routed netlists of the allocator's parts were
  laid out and proven again on it (see Layout).
- Only one short gate-level case has been run, on one seed. The gate-level run checks lookups and
  completions against the model but not the assertions and checkers of the RTL (see the verification
  plan, Gate-level test). No equivalence check of the whole block's netlist has been run. The
  routed netlist of every unit was proven equal to its RTL, S1 with its tiles at their pins, but the six
  units with macro arrays were proven on the wrapper before the tiles and not again.
- The trie root and stage testbenches repeat their record types, output checks, write-data pushes
  and reset, which work on each testbench's own model, and the testbenches of units with the same
  ports repeat the declarations and connections of those ports. The rest of the scaffolding that the
  unit testbenches had in common is in `dv/common` (see the verification plan, Unit testbenches).
- Every top-level case holds each answer to the leading-part rule, but the rule is skipped for a lookup
  while an update in flight may still fail, and for a lookup that read a bad word. `tb/cmd_recirc_train`
  runs host and route commands of one IPv6 address below a depth-10 node back to back under
  recirculated lookups of that address, and passed in both simulators in `make test` on commit
  14cd1cc. Verilator judged 330 recirculated lookups, and the team simulator 959, while a host command
  of their address and a route update past bit 67 on their path were both in flight. A recirculated
  lookup reads the host table at admission and the deep stages some 28 to 48 cycles later. The ports do
  not show whether the engine ever commits a host change and a later deep route change within that
  time, so the pass does not show that this window was reached.
- The worst latency of a lookup that is not recirculated inside the no-stall envelope is 64 cycles, the
  target itself, and it comes from a search in the cycle model, not from a closed-form derivation
  (interface specification, Queueing). The search covers windows of 240 cycles from an idle block, two
  seeds and 13.4 million patterns, so a pattern that it did not reach could take longer. The merge owes an
  idle slot only when the idle slots on their way cannot empty the merge FIFO. With the rule before it,
  which owed one for every recirculation that kept a slot from S1, a maintenance stream starting right
  after the pause before the longest burst took 65 cycles in `tb/worst_queueing` and the search found 10
  cycles of queueing. The search's worst case needs a maintenance slot waiting in every cycle, as the ACL
  rule updater offers during a long scan. `tb/worst_queueing` builds its requests with the member writes
  of an ECMP write instead, which do not wait in every cycle, and measured 62 (design review DR-63). A
  cycle added to any of S1 to S10 adds two to a recirculated lookup and would take the bound over the
  target, so such a change needs cycles won elsewhere and a new search (DR-50).
- `tb/cmd_order_window` sends pairs of commands of two updaters back to back, where a lookup reads
  the table of the first late and that of the second early, or the reverse, and holds every answer to
  the leading-part rule. It passed, but the two completions of a pair were at least 1,206 cycles apart
  when the second command was an ACL delete and 281 when it was a route change past bit 67 (seeds 1
  to 3, both simulators, commit 75bdc64), against 34 to 55 cycles between a lookup's first and last
  table read. The commits are not visible at the ports, so the pass does not show that any lookup
  read one table before the first commit and the other after the second.
- No case checks that a counter saturates at 0xFFFFFFFF, because that needs 2^32 events at the
  ports, and none makes the rule-valid vector (memory 77) bad for a lookup, because the testbench's
  backdoor does not reach that RAM. The host update's bound of 71 slots and `86 + 5R` cycles is
  checked in the host fill testbench only, not at the top level (verification plan, Interface audit).
- A second block of the large list holds the allocator's reserve before its own first word has been
  read. If that word has bad parity when the block becomes head, the large list goes to LOST_WORDS with
  the reserve in it, and a later route delete can fail NO_MEMORY (design review DR-44). No case makes
  this sequence.
- The team simulator gave different scenario counts for the same unit testbench, seed and sources at
  two times of this version (seed 2 of `unit/alloc`, `unit/nexthop` and `unit/regs`, for example
  64,284 and 61,525 slots in the next-hop bench). Both runs passed. The cause was not found, so two runs
  of that simulator cannot show that a change left a bench's behaviour as it was.
- `unit/sched` with seed 3, which CI does not run, failed in both simulators on the queueing budget of
  its envelope phase, 5 cycles, with a lookup that waited 6. The interface now derives 8 cycles of
  waiting in the input FIFO inside the envelope, the bench's budget follows it, and seeds 1 to 5 pass
  in both simulators.
- Fixed in this version: before commit d989ea7, four of the ten memory cases at 32,768 prefixes in one
  VRF lost adds to NO_MEMORY (run on commit ad1659b), among them the /24-concentrated random-step case
  of the capacity derivation. Each was first refused in a wide RAM that was at most a quarter full,
  with most of its free words on the large list:

  | Case | Memory | First failed add | Words in use then | Free words then | Refused request | Adds failed | Words in use after the load |
  |---|---|---|---|---|---|---|---|
  | random, one-sided | wide S4 (5), 512 words | 3,276 | 78 (15.2%) | 434: gap 51, large list 372 in 2 blocks (head 96), 11 in 1 block | 50 words, mark 49, reserve 51 | 771 | 445 (86.9%), full with its reserve of 54 |
  | constant, random step | wide S2 (3), 22,016 words | 15,111 | 5,036 (22.9%) | 16,980: gap 52, large list 16,714 in 21 blocks (head 78), 179 in 22 blocks, 35 off the lists | 41 words, mark 51, reserve 53 | 1,804 | 9,765 (44.4%) |
  | /24-concentrated, random step | wide S2 (3) | 15,640 | 4,705 (21.4%) | 17,311: gap 48, large list 16,947 in 25 blocks (head 78), 282 in 23 blocks, 34 off the lists | 47 words, mark 46, reserve 48 | 250 | 9,731 (44.2%) |
  | random, random step | wide S2 (3) | 30,103 | 4,900 (22.3%) | 17,116: gap 45, large list 15,778 in 108 blocks (head 78), 1,277 in 76 blocks, 16 off the lists | 31 words, mark 44, reserve 46 | 202 | 5,563 (25.3%) |

  The free space was read from the allocator's registers through the backdoor when the first NO_MEMORY
  completed, and again, with the same figures, at the refusal itself by the memstats run of each case
  alone on commit 2ebbc3c, stopped after its first NO_MEMORY (the binary of `make figures-full` in the
  default configuration, run with `+case=NAME +count=32768 +max_cycles=N`). Each refused request was
  ordinary, and the gap held no more than the reserve (the high-water mark plus 2). An ordinary request
  must leave a free block that holds the reserve, and of the large list only the head counts, because
  only the head is split. The heads of 78 and 96 words would have kept too few words after the split, so
  the requests were refused while blocks of hundreds or thousands of words lay behind the head. The gap
  had come down to the reserve because a growing array takes the bump pointer before any larger list, so
  each growth moved an array to fresh words at the top of the region and left the old one behind, where
  it merged with its free neighbours. The RTL follows the allocator's rules as the architecture gives
  them, so the fault lay in those rules. Commit d989ea7 lets a second block of the large list hold the
  reserve (architecture, Reserve, failure and lost words; design review DR-44 to DR-47). Run again on
  it, the three random-step cases load all 32,768 prefixes.
  The random one-sided case still loses adds in wide S4: 784 from add 14,323 with 369 of its 512
  words in use and a reserve of 54 on commit ef1aad0, and 696 from add 14,867 with 383 words in use
  (74.8%) and no reserve on commit bf0a209, where a 42-word request was refused with 129 words free,
  a gap of 30 and no listed block longer than 41: that memory is one macro row per bank, sized for the 113 words of
  capacity case A, and the case is not one that the memories are sized for. How many words the whole
  case needs there was not measured.
- 465 register bits are constant in every configuration and are still in the RTL (Synthesis, Constant
  register bits). Synthesis removes them, so they cost no cells, but they hide that the logic never
  sets them. The largest are `parity_inc_q` of the registers and the two unused slots of the
  allocator's bursts.
