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

## Features

Built and tested at the top level:

- Lookup pipeline: scheduler with reorder credits, admission from the port when no lookup waits and a
  forced maintenance share, VRF table, stride-8 root with per-chunk bases, ten stride-6 stages (wide,
  compact leaf, chain and tail nodes, two cycles each), IPv6 recirculation merged at S1, result stage,
  128-entry reorder buffer, ECMP resolver.
- Route add and delete through the command port, IPv4 and IPv6, in a canonical trie shape, with
  copy-on-write commit, parity barrier, deferred free on retirement of the commit slot, and a coalescing
  allocator per memory with a reserve for deletes. Allocator refill reads ride in the trie updater's
  write-only slots.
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
  they were.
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
make test-long           # the long ACL cases at their full counts, both simulators (outside CI)
make figures             # the measurement cases of the top-level testbench, FIGURE lines
make figures-full        # the 200,000-cycle rate runs and the memory runs at 262,144 prefixes (outside CI)
make host-fill           # the host table filled at full size, four seeds (outside CI)
make model               # Murphi models of the slot protocol (outside CI)
make synth-stage         # one trie stage and the root, alone, at 575 MHz
make synth-units         # the scheduler and the next-hop resolver, each alone, at 575 MHz
make synth               # the whole block at full size, with its macros per RAM (outside CI)
```

The top-level cases run in the reduced configuration, except `tb/full/full_size`, which runs the
shipped one. `make test` runs `tb/acl_random_scan` with 256 rules and `tb/acl_update_slots` with 64,
and `make test-long` runs them at the counts of `dv/tb/long.txt` (1,024 and 254 rules). Tests listed
in `dv/known_failures.txt` are run and reported but do not fail `make test`. Each top-level case prints
a count of every scenario it claims to reach and fails when one stays at 0. Every random top-level case
resets the block once in the middle of its traffic, rebuilds its tables and carries on against the
reference model.

`make test` runs each case once in each simulator, seed 1 in Verilator and seed 2 in the team
simulator, and `make test SEEDS="1 2"` runs both seeds in both. Every job prints its wall and CPU
seconds, and `.ci/run` ends with `make times`, which sums them per target.

`make coverage` reads the coverage data that the Verilator runs of the top-level cases write in
`make test`, and fails under 90% of the line or of the branch points of `rtl/`, on a cover point of the
test plan that no case reaches, and on a waiver of `dv/coverage_waivers.tsv` whose line is gone. The
table's format is given in the verification plan (Coverage).

## Measured results

Simulation figures come from the reduced test configuration, seed 1, in the team simulator. The
`make figures` lines are from the cases `latency`, `rate_share`, `rate_burst`, `memstats`, `alloc_fill`,
`ecmp_groups` and `slots_worst_shape` of `dv/tb/tests.txt`. The host table figures come from the host
fill testbench (host updater, slot issuer and host table with a stand-in scheduler) at full size, with
random keys, IPv4 and IPv6 mixed, in one VRF or spread over 4,096 VRFs. Synthesis figures are the
layout-estimate slack at the ASAP7 slow corner.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Request stall cycles at 77.6% offered load with 500,000 route updates/s, largest recirculated share | 0 over 200,000 cycles | 0 over 200,000 cycles | `make figures-full` (rate_share) |
| Request stall cycles, longest recirculating burst | 0 over 200,000 cycles | 0 over 200,000 cycles | `make figures-full` (rate_burst) |
| Latency of a lookup not recirculated, largest recirculated share | at most 64 cycles | 58 (also over 200,000 cycles) | `make figures`, `make figures-full` (rate_share) |
| Latency of a lookup not recirculated, longest recirculating burst | at most 64 cycles | 62 (also over 200,000 cycles) | `make figures`, `make figures-full` (latency, rate_burst) |
| Maintenance slots of one route update, most seen in the rate runs | at most 128 | 42 (40 under the burst) | `make figures-full` (rate_share, rate_burst) |
| Maintenance slots of the worst route update shape (122 derived) | at most 128 | 94 | `make figures` (slots_worst_shape) |
| Maintenance slots of one ECMP write of 64 members, most seen over 24 rewrites | at most 46 | 38 | `make figures` (ecmp_groups) |
| Maintenance slots of one ACL rule write and delete at 508 boundaries per field | none set (derived: 17,311 and 17,294) | 17,279 and 17,262 | `make test-long` (tb/acl_update_slots) |
| Occupancy of the failing memory at the first NO_MEMORY under insert and delete churn | at least 85% | 84.9% (missed; seed 2 of `make test`: 85.7%) | `make figures` (alloc_fill) |
| Trie and result bits per IPv4 prefix, /24-concentrated random-step case | at most 96 at 256k prefixes | 62.5 at 262,144 prefixes in the shipped configuration, Verilator (98.9 at 200 prefixes in `make figures`) | `make figures-full FULL_SIMULATOR=verilator FULL_RUNS=memstats_concentrated_random_step` |
| Host routes held at the first TABLE_FULL, full size (20,480 entries), seeds 1 to 4, one VRF and spread | at least 16,384 | 17,219 to 17,406 (84.1% to 85.0%) | `make host-fill` |
| Host routes held at the first TABLE_FULL, reduced size (1,024 entries), seeds 1 and 2 | at least 820 | 900 to 932 | `make test` (unit/host_fill) |
| Maintenance slots of one host update, most seen at full size | none set (derived: 71) | 71 | `make host-fill` |
| Cycles of one host update, every slot taken at once (read latency 6 cycles) | none set (derived: 116) | 116 | `make host-fill` (every_slot) |
| Setup slack of the whole block (full size) at 575 MHz | 0 or more | +7.1 ps (see Synthesis) | `make synth` |
| Setup slack of one stride-6 stage (S1, full size) at 575 MHz | 0 or more | +15.1 ps | `make synth-stage` |
| Setup slack of the root stage (full size) at 575 MHz | 0 or more | +42.0 ps | `make synth-stage` |
| Setup slack of the scheduler at 575 MHz | 0 or more | +4.9 ps | `make synth-units` |
| Setup slack of the next-hop resolver (full size) at 575 MHz | 0 or more | +18.8 ps | `make synth-units` |
| Setup slack of the trie updater at 575 MHz | 0 or more | +19.5 ps | `make build/synth/pnj_update_trie.log` |
| Setup slack of the host updater at 575 MHz | 0 or more | +13.3 ps | `make build/synth/pnj_update_host.log` |
| Setup slack of the ACL rule updater at 575 MHz | 0 or more | +78.8 ps | `make build/synth/pnj_update_acl.log` |
| Setup slack of the ECMP group updater at 575 MHz | 0 or more | +19.3 ps | `make build/synth/pnj_update_ecmp.log` |
| Setup slack of the allocator (full size) at 575 MHz | 0 or more | +7.9 ps | `make build/synth/pnj_alloc.log` |

The memory-per-prefix line of every one of the nine IPv4 cases and of the IPv6 cases is printed by the
same run, at 200 prefixes each. `make figures-full FULL_COUNT=4096` gives the nine IPv4 cases at 4,096
prefixes in the default configuration (run before the route update and ECMP merges of this version,
which do not change the trie shape of a table without allocation failures):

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

The last run was made before this version took out the member copy path of the next-hop resolver, the
read enable of the register file and the constant bits of the return, parity-event, completion and slot
op registers. It has not been repeated since, and the units that changed were synthesized alone instead
(see the table above). The synthesis tool's own self-check of the netlist ended open, not as a proof,
and no equivalence check of the whole netlist was run.

| Figure | Value |
|---|---|
| Cells | 1,298,692, of which 249,436 are registers |
| Standard-cell area | 193,858 um2 |
| Macros | 1,414 (944 x 2048x39, 462 x 256x256, 8 x 128x64 register file) |
| Macro area | 4,439,613 um2 |
| Total cell area | 4,633,470 um2 |
| Macro bits | 105.7 Mbit, which hold the 78.3 Mbit of stored words of the macro map |
| Worst setup slack, layout estimate | +7.1 ps |
| Worst setup slack, netlist before buffer repair | -3,400.3 ps |

The worst path by the layout estimate runs in the allocator, from the address register of the release
unit to the known flag of one size class's list. The next is the wide RAM read path of S1, from the
row select register of the read mux through the bitmap count and the child address add into the stage
output register (+12.0 ps). On the netlist before repair the worst paths run over nets that fan out to
the macro rows of a bank, which placement buffers.

## Known issues

- Under insert and delete churn the first NO_MEMORY came at 84.9% occupancy with seed 1 of
  `tb/alloc_fill`, under the 85% target, after two attempts at the allocator's placement. Seed 2 gives
  85.7%, and seeds 3 to 6, run by hand, gave 89.9%, 84.7%, 84.4% and 86.3%.
- The whole block meets 575 MHz by only 7.1 ps by the layout estimate. Placement has not been run to
  confirm it.
- The ACL cases are the longest of `make test`. Loading takes 10.1 million cycles for the 1,024 rules
  of `tb/acl_random_scan` (about 9,900 a rule, at about 2,000 slots each) and 3.6 million for the 255
  rules of `tb/acl_table_full`. A write stays within its slot figure but takes three to five cycles a
  slot (17,279 slots in 53,056 cycles at 510 boundaries per field in `tb/acl_update_slots`), because
  the updater keeps at most eight reads, and four class vectors, in flight against the round trip of a
  read through the pipeline. With 1,024 rules `tb/acl_random_scan` took up to 1,100 s in Verilator and
  once ran past the 1,200 s test time-out, so `make test` runs it with 256 rules and
  `tb/acl_update_slots` with 64. The full counts are left to `make test-long`, whose time-out is two
  hours.
- The ECMP member RAM is built as two banks of 5,120 words, three 2048x39 macros each, where the macro
  map has one bank of five macros. The reorder buffer's side RAM has a word wider than 64 bits and takes
  two 128x64 register files, where the map has one.
- Of the nine 262,144-prefix memory runs of `make figures-full`, only the /24-concentrated random-step
  case has been made. It loaded 262,144 prefixes through the command port in 12,481 s in Verilator
  (about 310 cycles a prefix), on the RTL as it stood before this version's splits and timing changes,
  and was not repeated on the final RTL.
- The ACL rule updater, the host updater, the route update planner, the allocator and the top level
  were split into sub-modules, so that no RTL file is over 600 lines of logic. The equivalence checker
  proved the host split and the top-level split equivalent to the single modules, the latter with every
  unit below the top compared at its pins. The planner was synthesized alone before and after its split,
  and the two netlists were proven equivalent register by register, while a check of the new netlist
  against the old RTL gave no answer within 15 minutes. For the ACL split the checker gave no answer
  after an hour's budget on a shared machine, nor did a sequential check by ABC, and for the allocator
  split it gave no answer within its budget, so only the tests show these two unchanged.
- The allocator meets 575 MHz by only 7.9 ps when synthesized alone, on the path from the request
  size through the plan of every memory. The same logic before the split missed by 24.9 ps on that
  path.
- CI must end within 120 minutes on two cores, and aims at 30 minutes and at most 200 CPU minutes on
  eight. Neither aim has been shown. The run before the changes here took 44.7 minutes on eight cores
  and 345 CPU minutes. Since then each case runs once in each simulator instead of twice, a mutant stops
  at the first seed that kills it, and the mutants' build check elaborates only the mutated module in
  Verilator (the whole testbench took 489 s of CPU time for each ACL updater row). Measured on an
  eight-core machine shared with other runs (load average 20 to 90), from the status lines and `make
  times`: lint took 0.9 CPU minutes, elab 0.1, the seven proofs 3.1 and the 64 mutation rows 12.0 (with
  two jobs, before the mutant fixes below). The Verilator builds of the top-level testbench took 9.7 to
  12.7 CPU minutes with coverage and 7.5 to 11.6 at full size, and most unit builds about half a minute.
  The build of the ACL updater's unit testbench took 22.8 CPU minutes, the most of any job. Verilator
  spends 8 of them converting that testbench into 64 MB of C++, and the rest goes into compiling it,
  while the updater alone elaborates in about a second. A whole `.ci/run` with eight jobs on a fresh
  clone was stopped from outside after 64 minutes, before the top-level runs had started, so the totals
  of `make test` and of the run are still to be measured.
- `make mutants` fails on four rows, which earlier runs counted as killed. The team simulator refuses
  to compile the mutants of rows 10, 24 and 59 (a value assigned to an enum without a cast), which
  Verilator accepts, so these rows killed nothing and must be redrawn. Row 44 was killed only because
  the mutant's tree lacked `sw/`, so that the testbench's C sources did not compile. With `sw/` it
  survives `tb/route_edges`, `unit/update_trie`, `tb/route_churn`, `tb/last_prefix_shrink` and
  `tb/mixed_churn`, and it needs a case that replaces the result of a prefix held in a compact leaf
  and looks it up.
- An earlier run of `.ci/run`, on a fresh clone of the commit before the last test, mutation-table
  and coverage-table fixes, took 57.2 minutes on a machine that was also running a whole-block
  synthesis and a 262,144-prefix memory run. In it lint and elab were clean, the proofs passed (7 of
  7), `make test` gave 358 runs passed and 4 failed, the mutants 56 killed, 2 waived and 6 not killed,
  and coverage reached 99.1% of lines and 98.1% of branches but failed on an exclusion whose line had
  gone.
- The four failed runs were one seed each of `tb/add_delete_back_to_back` and `tb/host_reset_mid_move`
  in both simulators, because a scenario they claim depended on chance: a commit landing between two
  lookups, and a reset landing inside a host add. Both cases now keep going until the scenario is
  reached and pass both seeds in both simulators. The six mutation rows had lines moved or gone after a
  late timing change; they were realigned or redrawn and each was rerun and killed. The stale exclusion
  was removed and the coverage check passes on that run's data. These were rerun alone, not in a full
  CI run.
- Line coverage in Verilator adds about 64% to the run time of a top-level case (measured on a short
  ACL case), which still costs less than a second build with its own runs of the cases.
- The formal proofs are bounded where the order of a queue or register file is checked, and the
  allocator's exclusive ownership, the allocator sharing of the trie and ECMP updaters and the
  response bound at the block's ports are not proved. Each of these is checked by a concurrent
  assertion in every top-level case instead (see the verification plan, section Formal properties).
- Not run on the final RTL: place and route, equivalence checking of the whole netlist and a
  gate-level test. The testbench repeats some scaffolding between the unit testbenches that a shared
  package would remove.
