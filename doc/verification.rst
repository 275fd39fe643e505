Verification plan
=================

The block is verified against one transaction-level reference model, written
in C from the interface specification by engineers who do not read the RTL.
Where the model and the RTL disagree, the interface specification decides
which one is fixed. The top-level testbench drives every port of
``pnj_lpm``, and the hardest units have testbenches of their own. Expected
values come from the model or from an independent computation in the
testbench, never from the design.

Every testbench runs in Verilator 5.052 (``--binary --timing --assert``),
which also gives line and branch coverage, and in the team simulator. The
commands are in ``tools/``. RAM and flop contents start random in both.
Tests are self-checking, use fixed seeds, and end with one line
``N passed, M failed``.

Reference model
---------------

The model is C, linked over DPI. It keeps:

* routes per VRF and family in one hash table per prefix length, with the
  longest match found by binary search on prefix lengths, as in "Data plane
  algorithms in routers" (binary search on prefix lengths). Each level of the
  search holds real prefixes and markers, and a marker carries the longest
  real prefix that contains it, recomputed for the markers under a prefix
  when that prefix is added or deleted. The /0 route is the VRF default.
* host routes in a hash map keyed by VRF, family and address.
* the 1,024 ACL rules in an array, matched by a linear scan for the first
  valid match.
* ECMP groups with their members, resolved with the specified hash.

The model decodes every command beat and predicts its completion (status,
reason, detail) and its effect. The three outcomes that depend on memory
layout are accepted under these rules, and the model then leaves its tables
unchanged:

================= ===========================================================
Completion        Accepted when
================= ===========================================================
NO_MEMORY         the test fills memory on purpose (reduced configuration);
                  an error in every other test
TABLE_FULL (host) the host table holds at least 80% of its entries (16,384 in
                  the default configuration, 819 in the reduced one)
PARITY            the test injected a parity error in a word the command
                  reads
================= ===========================================================

ACL TABLE_FULL is predicted exactly, from the distinct boundaries of the
valid rules per field.

Lookup answers are judged by the rule of the interface specification: each
update in flight may be applied or not, chosen independently per update.
The scoreboard keeps the table versions of the updates in flight at each
lookup and enumerates their combinations. At most four updates are in
flight at once in practice, because commands are serialized. A response with
``parity_error`` set is checked for tag, order and the flag itself. Its route
and ACL fields are checked only where the test knows which word was bad.

Every top-level case also holds each answer to the ordering section's
statement that updates are applied in command order. The answer must then be
that of the table with a leading part of the updates in flight applied, one
part for the route and the ACL answer together. This judgement is skipped for
a lookup while an update in flight may still end in an outcome that the model
accepts but cannot predict (NO_MEMORY, host TABLE_FULL, PARITY), and for a
lookup that read a word with bad parity. The model first tries the whole
window applied, which is the answer of nearly every lookup, and undoes the
window one update at a time only when that fails. Each case prints the
number of answers judged and the CPU seconds spent in the judgement.

A backdoor walker reads the trie memories through hierarchical references.
It checks that no block is reachable twice, that every node has the canonical
shape, that the words reachable and the free words add up to each OCCUPANCY count,
and it reports words per memory and bits per prefix. In place of the
canonical format it accepts the words that a route delete run in place leaves
(a wide node, a leaf with fewer than two prefixes, a chain without a prefix of
its own) and every node above one of them, and counts each such node by kind.
A vacant position of a wide node is taken as a position without a child. Its
word is counted in the array that ``vacant_compact`` names, at the index the
node format gives, and is never read. The walker counts vacant positions per
depth and array, and fails a root word with a vacant position, a node below
the last depth with one, and a node with ``vacant_compact`` set and none.

Table generator
---------------

The C table generator follows the test data of "IP Routing Lookups
Algorithms Evaluation" (section Test data, artificially generated tables). It is seeded and writes command files under
``dv/tests/cases/``. Duplicates after masking to the prefix length are
dropped and generation continues until the requested count is reached or
the space is exhausted, and the count reached is printed.

IPv4 length distributions:

================= ===========================================================
Name              Lengths
================= ===========================================================
constant          all /24
/24-concentrated  /8 to /15 0.125% each, /16 1.5%, /17 1%, /18 1.5%, /19 3%,
                  /20 4%, /21 4.5%, /22 7.5%, /23 8%, /24 68%
random            uniform over /1 to /32
================= ===========================================================

IPv4 value distributions, for ``N`` prefixes:

================= ===========================================================
Name              Values
================= ===========================================================
one-sided         the k-th prefix is ``k`` in units of its own length,
                  ``k << (32 - length)``, packed from address 0
constant 2^i      address ``k * 2^i``, masked to the length, by default
                  ``i = 32 - log2(N)`` (14 for 256k), and the test sweeps
                  ``i``
random            address of the previous entry plus a step uniform over
                  ``1 .. 2 * 2^32 / N - 1``, from a random start, wrapping
================= ===========================================================

The nine IPv4 cases are the three length distributions against the three
value distributions, 256k prefixes each.

IPv6 case: lengths /48 45%, /32 12%, /44 8%, /40 6%, /36 4%, /29 4%, /46 3%,
/47 3%, /28 2%, /56 4%, /64 4%, /96 1%, /112 1%, /120 1%, /127 2%. Values
take random steps over the top 64 address bits inside ``2000::/3``, mean step
``2^61 / N`` in units of ``2^64``, with random low 64 bits for lengths past
64. A second IPv6 case with every length from /1 to /127 uniform exercises
both passes evenly.

Capacity cases:

* A: one VRF, 256k IPv4 prefixes of the /24-concentrated random case and 64k
  of the IPv6 case, seed 1.
* B: the same totals over 4,096 VRFs, 64 IPv4 and 16 IPv6 prefixes per VRF,
  each VRF drawn from the same distributions with the step scaled to its own
  count, seed 1.

Lookup addresses are drawn from three sources in equal parts: each prefix's
own value, uniform random addresses, and the addresses one past each end of
a prefix (its first address minus one and its last address plus one).
Other request fields are random, with ports and protocols biased towards
the ACL rules' boundaries.

Unit testbenches
----------------

============== ==============================================================
Unit           Checks
============== ==============================================================
trie stage     every node format at every position and heap index, tails of
               every length, compact and wide children, parity on every read
               with the word treated as empty, copies in the order of the
               architecture, back to back and with lookups between their
               slots, inserts and removes at both ends of 8- and 64-word
               arrays, poisoned copies, one read and one write per slot in
               different banks, returns, and child and result bases whose
               low six bits carry into the upper bits
trie root      every position of random root words in both families, child
               and result counts in every chunk, parity, maintenance reads
               and writes beside other memories, resets, and bases whose low
               six bits carry into the upper bits
RAM wrapper    flops and each macro kind against a model, with bits flipped
               inside the macros; arrays of several tiles with a short last
               tile: random reads and writes, reads of every tile back to
               back, a write between two reads of different tiles, the hit
               and row-select copy of every tile in every cycle, and zeros
               after a cycle without a read
trie updater   the copy order for every array of 1 to 65 words, every rank
               and both banks of a one-word block against the bank and
               register rules, and every copy of the route commands checked
               for its slots, its spacing and the memory of its copy words;
               trims under a wide node and under a root chunk, whose reads
               stay in the chunk's array, a trim stopped by a word above the
               stop node, a trim read with bad parity, a root emptied in
               place and committed by its VRF entry, cleanups refused in
               canonical shape that run in place, and a wide node below the
               top of its root chunk's array emptied by three deletes in
               place, left as a wide word that holds nothing and then
               removed by its cleanup. Every delete run in place must
               allocate in the result RAM alone
next-hop       member choice against the C hash, empty and unwritten groups,
               group rewrite while lookups use it, parity, response
               backpressure, ``mretire_o`` order
allocator      pops and refills, bump pointers, splits and one-word
               remainders, release with every neighbour combination and
               between two neighbours that follow each other deep in one
               list, merges onto the large list, growth in place of a lower
               large neighbour, an upper large neighbour merged as head and
               left when deeper, the two-read refill of the large list and a
               bad length of its second block, two pops of the single list
               before a refill returns, splits of the large head in
               place, with a fragment word above and to a size list,
               release hold and allocation hold, the reserve from the
               high-water mark and a raise of it from a list, a delete after
               a refused raise, two deletes back to back after an ordinary
               request was refused, a result array rebuilt at its own size at
               an odd bump pointer, a listed block too short to hold the
               reserve, a one-word release below the multi-word bump pointer
               with one write and at the bump pointer with none, broken
               lists and LOST_WORDS, OCCUPANCY;
               random churn against a bitmap of owned words, with no word
               owned twice
scheduler and  priority, admission from the port, owed idle slots, merge
recirculation  FIFO, forced maintenance, credits, order of sequence numbers,
               queueing bound
command decode every malformed case of the interface specification alone and
               in pairs for the reason priority, early and late TLAST,
               completion order, completion backpressure
reorder        in-order retire with any arrival order of trie results,
               credits, host and ACL FIFO alignment
host updater   against a model of both ways and the stash: the fewest moves
               of every add (up to four), every key of a displacement chain
               looked up after every write, deletes from the stash,
               TABLE_FULL with nothing written, parity errors in a home, the
               stash, a candidate or a path bucket read again, reset after
               the first write of a path, fill to the first TABLE_FULL
host fill      the updater, slot issuer and host table with a stand-in
               scheduler: random adds to the first TABLE_FULL, which must
               come after 80% of the bucket entries are held, with lookups
               of every key written while its chain moves and of every key
               held at the end
ACL            lookups against a model of every table and against a first-
               match scan of the rules, maintenance reads and writes of every
               memory that takes them, copy reads and copy and bit writes of
               the class vectors with the copy read two or more slots ahead
               of its write and lookups between, poisoned copies, parity on every read,
               bad words in the first and a deeper level of one field on one
               lookup's path (the lower memory is reported), the sweep from
               random contents
ACL updater    the updater, slot issuer and ACL with a stand-in scheduler:
               random writes and deletes against a model of the boundaries,
               classes and columns, TABLE_FULL, and parity errors before the
               check, in a boundary move, in a column pass, in a delete's
               release and in a delete's column clear, and a second error in
               an undo
============== ==============================================================

The unit testbenches take the pieces below from ``dv/common``. Each
``tb.f`` reads ``dv/common/unit.f``, which gives the include path of the
clock and trie driver, the package and the watchdog, and the two testbenches
with the slot issuer stand-in list ``pnj_unit_slots.sv`` as well.

====================== =======================================================
Piece                  Use
====================== =======================================================
``pnj_unit_clock``     the clock, with a period of 10 time units, included in
                       the testbench module itself, because started from a
                       submodule it changed the first cycle of the trie root
                       testbench in Verilator
``pnj_unit_watchdog``  fails the run ``Cycles`` clock periods after time 0
``run_seed``           the seed of ``+seed=N``, 1 when none is given
``random_stream``      xorshift numbers from a 64-bit state, the same stream
                       in both simulators, taken from bits 47:16 of the state
                       or, in the ACL updater testbench, bits 31:0
``mixed_seed``         the start state of a stream for a seed
``urandom_chance``     a percentage drawn from ``$urandom``
``finish_test``        the verdict, ``TEST PASSED`` or ``TEST FAILED:`` and
                       the reason, as the last line of the log
``pnj_unit_slots``     the slot issuer between one updater and one memory
                       unit, with the other requesters quiet, used by the host
                       fill and ACL updater testbenches
``idle_slot``          an idle slot, for the scheduler and the VRF and result
                       testbenches
host table helpers     the entry layout and the bucket hashes of the interface
                       specification, for the host table, host updater and
                       host fill testbenches
trie stimulus          random slots, maintenance slots, keys and child maps of
                       the root and stage testbenches
``pnj_trie_drive``     the driver loop of the trie root and stage testbenches,
                       included in both, each of which gives its own
                       maintenance read for the first cycle out of reset
====================== =======================================================

The trie updater testbench starts its stream from the seed itself, without
the mixing of ``mixed_seed``, and the allocator testbench keeps its own
watchdog, which its fill run turns off. The testbenches that check progress
(command decode, ECMP updater and slot issuer) keep their own limit on
cycles without progress.

The host fill testbench runs in the reduced configuration in ``make test``,
and at full size through ``make host-fill``, outside CI.

The allocator testbench drives the slot port with a behavioural memory that
answers reads a random number of cycles later, and checks that a pop never
returns a block that is owned or lies inside a free block.

With ``+fill=M`` the allocator testbench runs only a fill of memory ``M``
instead. Each command grows a live block by one word, shrinks one by one word
or adds a block of one or two words, in the proportions and with the sizes
that ``tb/alloc_fill`` printed for compact S2, and frees the old block after
its commit retires. The case ends at the first refused request and prints the
occupancy of the memory. ``make alloc-fill`` runs it in the shipped
configuration on compact S2 (110,592 words) with four seeds, outside CI.

Top-level testbench
-------------------

The top-level testbench has a driver and a monitor on each stream and on
APB, the model over DPI, the scoreboard and the backdoor walker. Requests
come at a programmable rate, up to one per cycle, and both output streams
see random backpressure unless a measurement needs it off. The command
driver can leave ``cmd_tvalid_i`` low between beats, at random or for a set
number of cycles after a given beat. The completion monitor fails a case when
a completion is first presented in or before the cycle in which the last beat
of its command was taken, in every top-level case. The churn cases
and the other cases of random route, host, ACL and ECMP traffic reset the
block once in the middle of it, at a cycle drawn from the seed and for 1 to
20 cycles, with lookups, commands and an APB read in flight. The scoreboard
drops all of them, fails on any response or completion that arrives for them
afterwards, and resets the model, because every table is empty after reset.
A lookup, a route delete and a read of ID are presented in the first cycle
after reset. The read must complete without wait states, the lookup and the
delete must be accepted when the sweep ends, and the delete, of a route held
before the reset where there was one, must complete NOT_FOUND. The testbench
then rebuilds the tables through the command port with one command per key
completed before the reset, sends again every command it did not see
complete, and the case goes on with its own traffic against the model. The
rate and latency cases run with ``+no_mid_reset``, so that their figures are
not disturbed.

The cases of ``dv/tb/tests.txt`` run in the reduced configuration
(``Reduced = 1``), whose small memories let a test fill them in a few
thousand commands. The case ``full_size`` in ``dv/tb/full`` builds the same
testbench in the shipped configuration and runs in a few minutes. After the
sweep it adds a route of each family in VRFs spread over the whole VRF range,
so that the root pool holds more words than the reduced one can, every prefix
length on one path in VRF 4095 with deep IPv6 routes that recirculate, and
capacity case B cut to 512 prefixes. It then adds 200 host routes, deletes a
third of the hosts and a third of the routes, and writes ECMP groups and ACL
rules at both ends of their index ranges with routes and lookups that use
them. The walker runs after each step, and the model checks every lookup.
A deep IPv6 route of length 86 or less on the path in VRF 4095 is the same
prefix as the path's own route of that length, so the route list can hold a
prefix twice. The second delete of such a prefix must complete NOT_FOUND.

Tests
-----

Corner cases of the requirements:

======================== ====================================================
Test                     Case
======================== ====================================================
default_delete_traffic   the default route is deleted under traffic; an
                         address covered by another route never misses
last_prefix_shrink       deleting a node's last prefix shrinks its parent's
                         child array, at every rank
exhaustion_mid_insert    a memory runs out in the middle of an insert; the
                         command completes NO_MEMORY and every table and
                         OCCUPANCY count is unchanged
recirc_subtree_update    a /100 update while a recirculated lookup is inside
                         that subtree
acl_port_class_split     a rule splits an existing port class
host_and_trie_32         a host route and a trie /32 for one address, each
                         added and deleted in both orders
======================== ====================================================

Interface behaviour:

======================== ====================================================
Test                     Case
======================== ====================================================
malformed_commands       every reason, each beat count, reason priority
malformed_beat_gaps      malformed commands whose fault is in the header or
                         in a beat ahead of the last, with ``cmd_tvalid_i``
                         held low for 1 to 40 cycles after the faulty beat,
                         alone and back to back with random gaps and held
                         completions
completion_order         mixed commands, one completion each, in order
add_delete_back_to_back  add and delete of one prefix with lookups between
route_delete_twice       every IPv6 length on one path in VRF 4095 and deep
                         prefixes of the path added again, each deleted twice
                         back to back, with NOT_FOUND for the second delete
route_replace            add of an existing prefix under traffic
route_replace_leaf       two prefixes of one stride alone in a node, each
                         result replaced in turn, both looked up after each
acl_in_use               write to a valid rule index
acl_delete_rewrite       delete, repeated delete and rewrite of one index, and
                         a delete and a write of it back to back under traffic
acl_table_full           an address and a port field at 511 boundaries, then
                         writes that need one more
acl_mapped               IPv4 rules against mapped IPv6 requests, and IPv6
                         rules in ``::ffff:0:0/96`` against IPv4 requests
acl_overlap              rules that all match one packet, written and deleted
                         in random index order
acl_random_scan          1,024 random rules against the linear scan of the
                         model, then deletes and rewrites under traffic
acl_rate                 ACL writes and deletes under lookups at 77.6% of
                         cycles, with no request stall
acl_reset                reset in the middle of an ACL write, and a write
                         presented in the first cycle after reset
acl_update_slots         a write and a delete that shift every rank of the
                         four range fields, slots against the derived worst
                         case
ecmp_rewrite_traffic     group rewrites and empties while lookups use it
hash_worked_example      the worked example of the interface specification
response_backpressure    long ``rsp_ready_i`` low periods, no loss
lookup_parity_inject     bad words in every memory a lookup reads, the flag,
                         counters, capture and interrupt
lookup_parity_node       bad wide and compact node words of S1, the flag,
                         counters and capture
lookup_parity_acl        bad protocol and DSCP table words, class vectors and
                         an action word met by lookups, with and without a
                         matching rule
maint_starved            route, host, ECMP and ACL commands under lookups at
                         every cycle, with ``MAINT_SHARE`` at 0 and at 1
reset_mid_traffic        reset at random points, sweep, first-cycle APB
register_access          every register, reset values, W1C, write-clear,
                         saturation, unmapped addresses
random_churn             route, host, ACL and ECMP commands under traffic on
                         each of the nine IPv4 cases and the IPv6 cases
lookup_latency           lookups alone and back to back on an idle block:
                         34 cycles to the response, 55 for a recirculated
                         lookup and for every lookup accepted right behind
                         one
envelope_edges           bursts of up to 13 requests back to back after a
                         pause, within ``0.776 n + 3``, four recirculated
                         lookups at the head of a burst as far as the
                         envelope allows, route updates at 500,000 a second
                         and ``MAINT_SHARE`` changed among 0, 16, 17, 40 and
                         255: no request stall and at most 64 cycles
worst_queueing           the longest burst after a pause of the interface
                         specification (Queueing), requests on fixed cycles,
                         once with the update engine idle and once with an
                         ECMP write whose member writes start after the
                         pause, then the requests of the search's worst case
                         with the member writes of an ECMP write waiting
                         through most of the run: each worst lookup must take
                         the latency that the cycle model gives for the run,
                         and at most 64 cycles
recirc_backpressure      most lookups recirculated, held responses, deep
                         route updates and ``MAINT_SHARE`` changed at random
                         from 16 to 255; then plain lookups with gaps under
                         every command kind with ``MAINT_SHARE`` at any
                         value, changed every 1 to 200 cycles
port_handshake           random and repeated tags under backpressure, 151 or
                         152 lookups accepted back to back with the responses
                         held, and ``ENGINE_BUSY`` over a command stopped
                         after its first beat and over a held completion
valid_withdraw           ``req_valid_i`` and ``cmd_tvalid_i`` lowered while
                         ready is low, and raised again later
hash_seed_timing         ``HASH_SEED`` written while accepted lookups wait in
                         the input FIFO behind held responses, then at random
                         under backpressure
counter_rules            every write-clear counter cleared by any data at any
                         byte of its word, and under traffic;
                         ``MAX_UPDATE_SLOTS`` against ``LAST_UPDATE_SLOTS``;
                         ``RECIRCULATIONS`` after update walks that
                         recirculate
irq_capture              ``irq_o`` under every enable mask, a command's parity
                         error neither captured nor counted, the lower memory
                         id captured for errors of one cycle, the capture
                         kept while ``LOOKUP_PARITY`` is set and rearmed by
                         its clear, an action word read only on a match
lookup_parity_pass2      a bad depth-11 node read in the second pass of
                         recirculated lookups, with plain lookups of the same
                         /64 between them: the flag, the match above the
                         node, counter and capture
reset_first_cycle        a reset alone in mid-traffic with held responses and
                         completions, then reset values and swept words; a
                         lookup and a command valid through a reset and the
                         sweep, with an APB write in the first cycle after
                         reset and writes during the sweep kept
apb_held_reset           an APB write and an APB read in their access phase
                         through a reset, complete in the second cycle after
                         it
root_chunk_switch        three IPv4 VRFs whose root words are neighbours,
                         each with a default and in every chunk a /5, /6 and
                         /7, a /8, a /16 tail and a wide child, looked up in
                         bursts that turn the chunk at every request within
                         one root word, across the three words and at
                         random. One bit of the middle word is flipped
                         through the backdoor, in the chunk the lookups read,
                         in a chunk they do not read, or the parity bit
                         alone: every lookup of that VRF must be flagged and
                         answered by its default, the lookups of its
                         neighbours between them must not be flagged, and
                         ``PARITY_COUNT[1]`` and the capture must be exact.
                         Root words written by route adds and deletes under
                         lookups of every chunk must then read back with
                         good parity. A word just written is given a bad bit
                         in the chunk its write changed and then in another
                         one: lookups of both chunks are flagged, and a route
                         add that walks the word completes PARITY (detail 1)
======================== ====================================================

Commands that meet on one resource, sent back to back in trains of three to
eight while lookups of every key of the train run, with random response and
completion backpressure:

========================== ==================================================
Test                       Case
========================== ==================================================
cmd_prefix_train           one prefix at lengths around the stride edges,
                           /0 and the longest, under a covering route half
                           the time, added, replaced and deleted
cmd_covering_train         a prefix and a route covering it from the same
                           stride, the stage above or /0, with a longer
                           prefix inside now and then
cmd_host_trie_train        a host route, a trie /32 or /127 for its address
                           and a covering route, with results in ECMP groups
                           that the same trains rewrite and empty, one of
                           them unwritten at first
cmd_acl_class_train        rules of one field at a time whose prefixes or
                           port ranges share a boundary, touch end to end,
                           nest or repeat (IPv4 prefixes and their mapped
                           IPv6 twins), written and deleted at eight indices,
                           then every rule deleted and every column clear
cmd_failed_unchanged       an entry in every table, then malformed commands
                           of every reason that name those entries or a free
                           rule, deletes that find nothing and a write to a
                           valid rule, alone and back to back: lookups,
                           OCCUPANCY, the walk, CMD_COUNT and IRQ_STATUS as
                           before, LAST_UPDATE_SLOTS 0 after each malformed
                           command, and STATUS.ENGINE_BUSY set while a
                           completion waits for ``cpl_tready_i``
cmd_no_memory_train        the member memory filled again before each train,
                           then group writes of up to 64 members that fail
                           NO_MEMORY among writes, empties and routes of the
                           same groups; OCCUPANCY of the member memory and
                           LOST_WORDS 0 once every group is empty
cmd_recirc_train           host adds and deletes of an IPv6 address and adds
                           and deletes of routes of /40 to /127 containing
                           it, under recirculated lookups of the address and
                           its neighbours, in the subtree of a depth-10 node
                           that keeps a /110 and in one whose routes past bit
                           67 come and go with the trains
========================== ==================================================

Crossings of keys, command kinds, ports and registers, each case checking every
response and completion against the model:

========================== ==================================================
Test                       Case
========================== ==================================================
ready_no_valid_path        lookups, commands of every kind and malformed
                           commands under response and completion
                           backpressure, with ``req_valid_i`` or
                           ``cmd_tvalid_i`` lowered, or ``rsp_ready_i`` or
                           ``cpl_tready_i`` inverted, between two clock edges
                           in a third of the cycles: ``req_ready_o`` and
                           ``cmd_tready_o`` must reach the next edge with the
                           value they had before the change, with the ready
                           output low and high, and a reset in the first
                           quarter
apb_traffic                APB accesses 0 to 12 idle cycles apart for
                           40,000 cycles, with a reset in the first eighth,
                           while lookups run at 80% of cycles, recirculated
                           ones among them, and commands of every kind run
                           back to back with idle spells: no wait state, no
                           slave error on a mapped address and one on every
                           unmapped one, reserved bits 0, ``CTRL``,
                           ``HASH_SEED`` and ``IRQ_ENABLE`` as written, no
                           parity count, capture or ``LOST_WORDS``, read-only
                           writes ignored, ``STATUS.ENGINE_BUSY`` against the
                           command stream, ``irq_o`` high while an enabled
                           status bit reads set and equal to their AND at
                           the end, and counters read while they count
                           exact at the end, ``RECIRCULATIONS`` included
key_aliasing               one IPv4 address as an IPv4 key and as the low,
                           the mapped and the top bits of an IPv6 key, in
                           VRFs 0, 1, 2047, 2048, 4094 and 4095: routes,
                           defaults of one family, host routes beside a trie
                           /32, results at next hops 0 and 16,383 and in
                           groups 0, 1,022 and 1,023, IPv4 requests whose
                           upper address bits hold each IPv6 form; deletes of
                           every twin key complete NOT_FOUND, then every key
                           is deleted in turn under lookups of every form
cmd_kinds_train            trains of four to nine commands of every kind on
                           one address (its route, a /32 or /127, the VRF
                           default, its host route, the group of their
                           results, and two ACL rules of the same fields at
                           indices 0 and 1, 511 and 512, 1,022 and 1,023, or
                           3 and 900), with malformed commands on the same
                           keys, in VRF 21 and 4095, with a reset in the
                           middle; lookups of the address are held to the
                           leading-part rule
ecmp_limit_train           groups 0 and 1,023 rewritten in trains of three
                           to six writes of 64, 1, 0, 63 and 2 members sent
                           back to back, the route of a group switched to
                           next hop 0 or 16,383 and back in the same trains,
                           ``HASH_SEED`` written between trains and a reset
                           in the middle; at the end both groups emptied and
                           ``OCCUPANCY`` of the member RAM 0
reset_in_sweep             a reset with bad VRF entries, then a second reset
                           at 1 to 3 cycles before the ports become ready, in
                           that cycle, 1 and 2 cycles after it and at random
                           cycles of the sweep, with a lookup and a command
                           held for its end and registers written during
                           it: the next sweep as long as one after a single
                           reset, registers and counters at their reset
                           values, no response or completion for what was
                           held, empty tables without a parity error, and
                           the same tables loaded again
ecmp_member_parity         groups of 5, 1, 64, 2 and 63 members, each with
                           its first, a middle or its last member word bad:
                           a lookup whose hash chooses a member of that word
                           is flagged and misses, the others answer, with
                           ``PARITY_COUNT[24]`` and the capture exact; then
                           a rewrite of the group with lookups in flight,
                           and lookups of the new members unflagged
field_limits_acl           rules at indices 0, 1, 2, 512, 1,021, 1,022 and
                           1,023 with actions 0 and 255, /128, /32, /96 and
                           /0 prefixes of all zeros and all ones, protocol 0
                           and 255, DSCP 0 and 63, ports 0 and 65,535,
                           written from the highest index down and deleted
                           from the lowest up under probes at the limits of
                           every rule and one past each
cmd_order_window           60 pairs of commands of two updaters sent back to
                           back, the first read late and the second early by
                           a lookup or the reverse: a host or root route
                           change then an ACL delete, an ACL delete then a
                           route change past bit 67, and a host change then
                           such a route change, under lookups of the keys at
                           every cycle that maintenance leaves, half of them
                           recirculated, with ``MAINT_SHARE`` at 1; the
                           cycles between the two completions of each kind
                           are printed
parity_acl_fields          the root level of each range search (memories
                           32, 41, 50 and 59) and every class vector of each
                           range field (70 to 73) bad, one at a time and two
                           at once, with no rule and with a rule that every
                           lookup matches: each lookup flagged with an ACL
                           miss, counted once in the lower memory, and
                           captured
========================== ==================================================

ECMP and host table:

========================== ==================================================
Test                       Case
========================== ==================================================
ecmp_rewrite_inflight      groups rewritten, some back to back, while lookups
                           of their routes run; member values never repeat,
                           so a lookup that mixes two versions is caught
ecmp_route_before_group    a route and a host route to groups never written
                           miss without falling back, then the groups are
                           written, emptied and written again
ecmp_member_exhaustion     group write churn in the member memory past the
                           first NO_MEMORY, with OCCUPANCY unchanged by each
                           failed write
ecmp_group_sizes           groups of 1, 2, 63 and 64 members, the extreme
                           member values and group 1,023
ecmp_empty_traffic         a group emptied and written again under traffic
ecmp_write_slots           slots of writes of 1 to 64 members, new and
                           rewritten, against the 46 derived for 64
host_chain_move            lookups of every key of a two-move displacement
                           chain while the newcomer moves it
host_stash_delete          a stash entry deleted under traffic, then every
                           stash entry
host_table_full            TABLE_FULL with both buckets and the stash full,
                           with nothing changed
host_reset_mid_move        reset in the middle of a displacement chain
host_update_parity         host commands that read a bad home bucket in each
                           way, a bad stash entry or a bad bucket of the
                           search, each completing PARITY with nothing
                           changed, then the same commands after the repair
host_parity_way0_stash     lookups of the keys of one bucket pair (two in
                           each way, two in stash entries 0 and 1, one not
                           held) with the way-0 bucket and stash entry 1 bad,
                           then the way-1 bucket and stash entry 3 bad as
                           well, then the buckets repaired: each answer
                           against the entries still good, the flag, one
                           count per lookup and way, and the capture at the
                           way-0 bucket, or at stash entry 1 once the buckets
                           are good
reset_random_point         reset at a random cycle of traffic and of route
                           and host commands of each kind
reset_random_point_tables  the same for ECMP and ACL commands
========================== ==================================================

The host cases choose keys by their buckets, which the model computes with
the CRCs of the architecture document, so a chain or a full bucket pair is
built from a dozen keys in the reduced configuration.

Design review (see the design review table):

========================== ==================================================
Test                       Case
========================== ==================================================
root_chunk_full            every root chunk at 64 children and full results,
                           add and delete under traffic, slots per update
sweep_random_init          random RAM contents, reset, first lookups and rule
update_parity_copy         bad word in an array a route add copies
acl_parity_late            a class vector gone bad after the check of a write,
                           met by its column pass: the write completes PARITY
                           and the rule's bit is clear in every class in use;
                           a boundary gone bad in a delete's release, and a
                           class vector gone bad before a delete's column
                           clear, which goes on past it: the delete completes
                           OK with ``UPDATE_PARITY`` raised and the rule's bit
                           clear in every class in use
update_parity_walk         bad result word copied by a route add, then a bad
                           root word and a bad VRF entry read by the walk of
                           a route add; each add completes PARITY
alloc_link_parity          bad free-list links in the member RAM, then
                           allocations of that size; ``LOST_WORDS`` grows and
                           later writes are served from other sources
exhaustion_delete_all      fill to the first NO_MEMORY, then delete every
                           route; each delete completes OK
slots_worst_shape          an IPv6 /127 added below a depth-1 chain whose root
                           chunk holds 64 children, and deleted again, each
                           within 128 slots
alloc_release_pop_race     frees and allocations of one size class while a
                           recirculated lookup delays the commit
copy_every_rank            insert and delete at every rank of 1 to 64-word
                           arrays, slots against ``n + 2``
wdata_fifo_burst           member writes and array copies while recirculated
                           lookups hold the reorder head
alloc_fill_churn           random insert and delete churn to the first failure
capacity_single_vrf        capacity case A loaded through the command port
capacity_spread_vrf        capacity case B loaded through the command port
latency_behind_recirc      lookups right behind bursts of recirculated ones
target_envelope            the target run at the largest recirculated share and
                           at the longest burst
alloc_release_during_build a neighbour's release while a popped block waits
                           for its build writes
acl_parity_shift           parity error in the middle of a boundary shift, and
                           during a delete before and after its commit
delete_compact_full        delete that would turn a wide node compact with the
                           compact RAM full
alloc_one_word_remainder   splits leaving one word, then a release beside it
update_slot_worst          the worst shape of every row of the slot table
========================== ==================================================

Allocator in full memories and on the large list:

============================== ==================================================
Test                           Case
============================== ==================================================
fill_delete_root               two root prefixes in each VRF and family, added to
                               the first NO_MEMORY of the root pool, then every
                               route deleted, the first prefix of each root first
fill_delete_wide               depth-1 wide nodes of two /16 children, 64 and 58
                               to a root chunk in turn, added to the first
                               NO_MEMORY of wide S1, then every route deleted
fill_delete_compact            /16 tails below depth-1 wide nodes, 64 and 58 to a
                               node in turn, to the first NO_MEMORY of compact
                               S2, then every route deleted
fill_delete_result             root prefixes, 64 results (63 in chunks 0 and 3)
                               and 58 to a root chunk in turn, to the first
                               NO_MEMORY of the result RAM, then every route
                               deleted
fill_delete_member             groups of 64 and 6 members in turn to the first
                               NO_MEMORY of the member RAM, then every group
                               emptied and every route deleted
slots_large_list               three 64-member rewrites back to back in a member
                               RAM laid out with three large free blocks, the
                               first from the large head and the second with its
                               old block between two large free blocks; then the
                               worst route update shape of
                               ``slots_worst_shape`` in two VRFs beside helper
                               arrays that leave a block on the large list of
                               wide S1, compact S1 and compact S2 and no
                               size-list block that the shape's array there
                               would take first, added and deleted in pairs for
                               eight rounds, compact S2 split in place in the
                               first four and its head popped in the last four:
                               ``MAX_UPDATE_SLOTS`` against 128 and 46
alloc_churn                    four runs, each after a reset: 24 random IPv4 /8s
                               in VRF 3, then adds of IPv6 /127s at random
                               addresses and IPv4 /14s below the /8s in equal
                               parts, alone until compact S2 holds 70% of its
                               words and then with a delete of a held /127 or
                               /14 in 32% of the commands, to the first
                               NO_MEMORY. It must name compact S2 (memory 13)
                               and find at least 85% of its depth in use, and
                               every delete must complete OK
alloc_churn_wide               as ``alloc_churn`` for wide S1 (memory 2), with
                               IPv4 /14s at random /8s of VRFs 3 to 6 and no /8
                               routes. A /8 with one /14 is a tail in compact
                               S1, and one with two or more is a wide node, so
                               the wide arrays of the 16 root chunks grow and
                               shrink
alloc_churn_16,                ``alloc_churn`` and ``alloc_churn_wide`` with 16
alloc_churn_wide_16            runs (``+runs``, 4 by default), in ``make
                               test-long`` only
delete_full                    the adds of ``alloc_churn`` below ten /8s to the
                               sixth NO_MEMORY, then 150 deletes of a /14 below
                               the /8 with the most /14s and below the second in
                               turn, each followed by an add. Every delete must
                               complete OK, and its prefix is looked up
slots_release_count            a 64-member ECMP write of group 100, a rewrite of
                               it alone, then the rewrite again with the first
                               write of group 101 accepted right behind its
                               completion. The two ``LAST_UPDATE_SLOTS`` counts
                               must add up to the slots seen, and the second
                               must exceed that of the first write alone,
                               because the rewrite's release runs in it
delete_in_place_words          IPv4 and IPv6 tails below wide depth-1 nodes, a
                               depth-2 wide node of four prefixes and the nodes
                               of ``fill_delete_compact`` to its first NO_MEMORY,
                               then pairs of /19s that take the last single words
                               of compact S2. A delete whose walk meets a tail
                               word with bad parity must complete PARITY (detail
                               13) with the word and OCCUPANCY unchanged. Deletes
                               of tails and of two prefixes of the depth-2 wide
                               node must complete OK with OCCUPANCY of compact S2
                               and wide S2 unchanged (the first of the two keeps
                               the node wide with its result array rebuilt, the
                               second leaves it a leaf form and gives its
                               two-word result array back), deletes of routes
                               below the words left complete NOT_FOUND, and adds
                               into and
                               below the empty leaves (a tail, and an IPv6 /64
                               that needs a chain) complete OK without a word of
                               compact S2. Once two-word arrays have been freed,
                               the delete of a node's last tail beside an empty
                               leaf must remove the node and its array. Each
                               changed prefix is looked up at both edges and one
                               address outside each
delete_move_back               wide nodes of 63 results in pass 1 and pass 2,
                               then root prefixes to the first NO_MEMORY of the
                               result RAM, then 16 rounds of a delete from each
                               wide node and from two 64-result root chunks,
                               with lookups in half the cycles. Every delete
                               must complete OK, with ``LAST_UPDATE_SLOTS`` at
                               most 111 for a wide node and for a root
                               chunk, OCCUPANCY of the result RAM less by the
                               words the array lost, and the gap holding the
                               reserve once the block is idle. Then a word of a
                               root chunk's array is given bad parity, and a
                               delete from it must complete PARITY (detail 22)
                               with OCCUPANCY and the gap unchanged, and after
                               the repair the same delete must complete OK
delete_trim_end                a covering /2 and a root chunk of 64 IPv4 /16
                               tails in VRF 40, then helper root chunks of
                               tails in ten VRFs, grown in turn to the first
                               NO_MEMORY of compact S1, which must leave no
                               block of 63 words. The 63 tails below the top one
                               are deleted in a random order, each completing
                               OK in place with OCCUPANCY of compact S1
                               unchanged, and the walker must then find 63
                               empty leaves. The delete of the top tail must
                               complete OK within ``1 + 63 + 1 + 11 = 76``
                               slots (walk, trim reads, commit and the release
                               of the block), clear the chunk's children and
                               compact base, and lower OCCUPANCY by 64. During
                               the deletes, lookups in a fifth of the cycles use
                               only the chunk's addresses, and every removed
                               prefix is looked up at its edges and inside
delete_depth11_recirc          two random IPv6 /62s in VRF 9, each with a /70, a
                               /71 and a /72 at random in 30 of its 64 /68s, so
                               that each /62 is a wide depth-10 node over 30
                               wide depth-11 nodes. Then the /14s of
                               ``alloc_churn_wide``, one at a time, to the sixth
                               NO_MEMORY, and the three routes of the 6th, 13th,
                               20th and 27th /68 of each /62 deleted, all OK.
                               With the block idle, one lookup below an emptied
                               /68 every 80 cycles, 32 in all, must take 34
                               cycles, and the same lookups in 776 of every
                               1,000 cycles for 20,000 cycles must leave
                               ``STALL_CYCLES`` unchanged. The add count and
                               OCCUPANCY of wide S1 at the sixth NO_MEMORY are
                               printed as figures
delete_tail_collapse_recirc    a random IPv6 /62 in VRF 9 with a /75 and an /80
                               below two of its /68s, the /75 in the higher one,
                               and the /60 above the /62. The /62 is then a wide
                               depth-10 node over two tails, and the /60 keeps
                               its depth-9 parent a chain, which the /80 alone
                               (24 bits past offset 56) would make a tail in
                               place. In VRF 10, wide depth-9 nodes over arrays
                               of /64 tails are grown in turn to the first
                               NO_MEMORY of compact S10, and a /64 is then added
                               below each /56 tail of VRFs 10 to 18, one word of
                               compact S10 each, until three in a row are
                               refused and that allocator has neither gap nor
                               listed block. The delete of the /75 must complete
                               OK. Its canonical shape makes the /62 a tail of
                               18 bits in compact S10, so lookups below the /68
                               of the /80, offered as in
                               ``delete_depth11_recirc``, must take 34 cycles
                               and leave ``STALL_CYCLES`` unchanged. The count
                               of single words is printed as a figure
delete_refused_s10_recirc      a random IPv6 /62 in VRF 9 holding a /64, with a
                               /100 and an /80 below two of its /68s, the /100
                               in the lower one, so that the /62 is a wide
                               depth-10 node over a chain and a tail. Compact
                               S10 is filled as in
                               ``delete_tail_collapse_recirc``, and the delete
                               of the /100 must complete OK. Its canonical shape
                               makes the /62 a chain in compact S10, so lookups
                               below the /68 of the /100 are judged as in
                               ``delete_depth11_recirc``
delete_compact_form_depth10    below a random IPv6 /56 in VRF 9, four depth-10
                               nodes made wide by three routes each (one to be
                               left a tail, one a leaf, and two a chain whose
                               kept child lies below and above the removed one
                               in a shared two-word array), a tail below a
                               depth-9 chain and a depth-20 node of three
                               prefixes. Compact S10 is filled as in
                               ``delete_tail_collapse_recirc``. Each delete
                               must complete OK and leave its node in its own
                               word as a compact form of the expected kind, with
                               the OCCUPANCY of its stage's RAMs unchanged, its
                               children's compact RAM lower by the words
                               released and the result RAM lower by its old
                               array. Every route is then looked up at both
                               edges, one bit past each, inside and at random,
                               lookups one every 80 cycles must take 34 cycles
                               (55 only where the routes make them recirculate)
                               and 776 in 1,000 cycles for 20,000 cycles must
                               leave ``STALL_CYCLES`` unchanged. Adds into each
                               form follow (a result replaced and a tail grown
                               into a chain, both left compact forms, then one
                               that makes the node wide in the same word), with
                               the lookups and the walker run again
delete_compact_form_depth5     as ``delete_compact_form_depth10`` at depth 5
                               (four nodes below a wide depth-4 IPv6 node and a
                               tail below a depth-4 chain), with compact S5 full
delete_compact_form_depth1_11  as ``delete_compact_form_depth10`` with compact
                               S1 full: four IPv4 depth-1 nodes in root chunk 1
                               beside two compact children, an IPv6 depth-1
                               tail, and four depth-11 nodes (pass 2) below a
                               wide depth-10 node
delete_depth11_compact_recirc  as ``delete_depth11_recirc`` with a single /70
                               below each of the 30 /68s of each /62, so that the
                               depth-11 nodes are tails in compact S1. Compact S1
                               is filled as in ``delete_compact_form_depth1_11``
                               until it can serve no word, and the /70s of the
                               6th, 13th, 20th and 27th /68 of each /62 are
                               deleted, each completing OK with OCCUPANCY of
                               compact S1 unchanged. The walker must find each of
                               the eight positions vacant in the compact array
                               and no other vacant position in the two /62s, and
                               lookups below them are judged as in
                               ``delete_depth11_recirc``
vacancy_add_back               a /62 in VRF 9 with 30 wide depth-11 children and
                               a /62 with 8 tails of a /70. Wide S1 is filled as
                               in ``delete_depth11_recirc`` and the 2nd and 4th
                               wide children are emptied, then compact S1 is
                               filled as in ``delete_compact_form_depth1_11`` and
                               the 3rd and 6th tails are emptied, and the walker
                               must find each position vacant in its own array.
                               With S1 full, the /70 added back at the 3rd tail
                               must complete OK, and the routes of the 2nd wide
                               child, added back in order, may complete
                               NO_MEMORY, which ends them. Wide S1 is then given
                               room by emptying the top wide children of the
                               first /62, and compact S1 by deleting tails from
                               the top of the largest array of the fill, until
                               each can serve a copy of the array concerned with
                               one more word. Every add at the other two
                               positions and at what is left of the first must
                               then complete OK. After the adds at each position
                               the walker must find it vacant as before when its
                               first add was refused, and otherwise not vacant,
                               with a wide word of wide S1 once a wide child has
                               its three routes back and a tail of compact S1 for
                               a tail. Every route of both /62s is looked up at
                               both edges, one bit past each and inside
vacancy_trim                   a /62 in VRF 9 with 30 wide depth-11 children,
                               wide S1 filled as in ``delete_depth11_recirc``,
                               and the 28th and 29th children emptied, which the
                               walker must find vacant. Emptying the 30th must
                               then cut it and the two vacant words below it: no
                               vacant position is left, the wide array of the /62
                               keeps its base and is 3 words shorter, and
                               OCCUPANCY of wide S1 is lower by 3
vacancy_cleanup                a /62 in VRF 9 with 12 tails of a /70. Compact S1
                               is filled as in ``delete_compact_form_depth1_11``
                               and the 4th and 7th tails are emptied, which the
                               walker must find vacant in the compact array.
                               Tails are then deleted from the top of the largest
                               array of the fill until compact S1 can serve a
                               copy of the /62's compact array with one more
                               word, and the 10th tail is deleted. Once the block
                               is idle after the cleanups, no vacant position may
                               be left in the /62, its compact array must hold
                               its 9 tails alone, and OCCUPANCY of compact S1
                               must read the words the walker finds less its
                               vacant words
vacancy_conflict               a /62 in VRF 9 with 30 wide depth-11 children and
                               4 tails of a /70. With wide S1 filled as in
                               ``delete_depth11_recirc`` the 6th wide child is
                               emptied, and its position must be left vacant in
                               the wide array. Compact S1 is then filled as in
                               ``delete_compact_form_depth1_11`` and the 2nd tail
                               is emptied. The node must keep its vacant
                               position, and the tail's position must keep its
                               word as the empty leaf in the compact array,
                               because the node already holds a vacant position
                               of the other array. With the block idle, 32
                               lookups one every 80 cycles below the vacant
                               position must take 34 cycles, and 32 below the
                               empty leaf must recirculate and take 55
lost_words_close               helper VRFs leave three or more blocks on the
                               size-2 lists of wide S1, compact S1 and compact
                               S2 and on the lists of four and three words of
                               the member RAM, and lone /127s leave single
                               words on the lists of every compact RAM. Every
                               free word of these memories is then given bad
                               parity through the backdoor, and four steps pop
                               the lists: a route add that turns a depth-1 tail
                               wide (the three size-2 lists), two ECMP writes
                               back to back (the member RAM twice in a row), a
                               /127 in an empty root chunk (a single list in
                               each compact RAM, twice in S1 to S7), and two
                               64-member writes that split the member RAM's
                               large head of three 96-word blocks until it
                               leaves the list, whose refill reads a bad length
                               and a bad link of the block behind it. A size
                               list of ``c`` blocks of ``s`` words must lose
                               ``(c - 2) s`` words, a single list popped once
                               ``c - 3`` (its second word is held in a register
                               too), the large list the 96 words behind its new
                               head once, with ``c`` read through the backdoor
                               before the pop. The single lists popped twice
                               are taken as the allocator counted them.
                               ``LOST_WORDS`` must read the sum of every step,
                               and while it is polled it must never fall nor
                               pass the sum, and must hold it from 20 cycles
                               after the last loss. ``IRQ_STATUS.LOST_WORDS``
                               and ``irq_o`` must rise within 16 cycles of a
                               step's first loss and fall when the bit is
                               cleared. Losses of two memories 2 cycles apart
                               are reached, and none in the same or the next
                               cycle (see the README, Known issues)
alloc_refill_release           root chunk 1 of ``slots_worst_shape`` with 32
                               children, then 12 rounds sent back to back, each
                               a /127 that parts from the chain at depth 1, an
                               IPv4 /16 tail in root chunk 0 of another VRF, two
                               ECMP rewrites of 16 to 64 members and from the
                               fourth round the delete of the oldest /127, with
                               a tail deleted every third round, under lookups
                               in 60% of cycles, the /127s looked up at their
                               starts. Each /127 takes two words in compact S2
                               to S7, so its second allocation there waits for
                               the refill of its first. Every answer is held to
                               the model and the leading-part rule,
                               ``MAX_UPDATE_SLOTS`` must stay within 128, and
                               the walk, ``OCCUPANCY`` and the free words of
                               every allocator must agree at the end. Through
                               the backdoor's free-word counts, with
                               completions taken at once, the case must see a
                               command allocate twice in one memory and
                               allocate in a memory after a release there
                               deferred from the command ahead. A route update
                               must not allocate in a memory while such a
                               release is still to come, because it starts
                               only once the deferred releases are done
============================== ==================================================

In the five fill cases every route delete and every empty must complete OK.
Deletes are sent one at a time while lookups are offered in a fifth of the
cycles, and their order fragments the free space: every other route of the
list comes first, and that first part takes a route of a big array and of a
medium one in turn. In a wide or compact RAM the deletes of the first part
find no block for their shorter arrays and run in place, and in the result
RAM they draw on the reserve and move their arrays back. The walker checks
the tables once the first part is deleted. The rest of the routes follow, with
the trims and cleanups that empty the arrays. At the end ``OCCUPANCY``
reads 0 for every allocatable memory, the
free words of each allocator equal its depth, ``LOST_WORDS`` is 0 and the
walker finds no word in use. A delete that fails is added back and sent again
once the others are done, so that the case also shows whether the memory
empties. The result RAM takes about 7,600 adds of root prefixes to its first
NO_MEMORY, some 3 million cycles, so ``fill_delete_result`` runs in ``make
test-long`` only. The large lists of ``slots_large_list`` are watched through
the backdoor every cycle, and a case in which a split, a pop of the head or a
release never touches them fails on its cover points. The case also fails
when, before a round, one of the three memories has no block on the large
list or a listed block from the shape's request there (33, 31 and 2 words) up
to 64 words.

The commands of ``alloc_churn``, ``alloc_churn_wide`` and ``delete_full`` are
sent back to back with lookups of the held routes in a fifth of the cycles, and
``CTRL`` at its reset value. A delete is drawn only from routes whose add has
completed OK, and the /8s are never deleted. The OCCUPANCY count of the memory
named by the first NO_MEMORY is read as that completion arrives.
``slots_release_count`` offers an IPv4 lookup in every cycle with
``rsp_ready_i`` high and MAINT_SHARE at 16.
No lookup recirculates, so no idle slot is owed, and the input FIFO holds a
request from the first maintenance slot on. Each maintenance slot then leaves
exactly one cycle without a response, which the case checks over 2,000 cycles
without a command and on the first write, whose count holds no release. The
rewrite's count in the train is taken from the rewrite alone, and a later
rewrite from a freed block must count the same.

Array copies in the trie and result stages, with lookups of every entry of
the arrays and of the addresses one bit outside each entry's prefix running
throughout, and in the first two cases lookups of deep IPv6 routes that
recirculate through S1 and S2 while the copies run there:

========================== ==================================================
Test                       Case
========================== ==================================================
copy_back_to_back          trains of twelve route updates sent at once, each
                           adding or removing a child of one of two depth-1
                           nodes whose child arrays are in compact S2, a
                           third of them at rank 0 or at the last rank, with
                           a reset in the middle
copy_two_stages            a child of root chunk 0 and a child of a depth-1
                           node turned wide and back, each update copying
                           its parent's compact and wide arrays, and the
                           child that turns wide writing its new result
                           array beside them, then trains that copy in S1,
                           S2 and the result RAM in turn
copy_array_ends            inserts and removes at rank 0 and at the last rank
                           of compact and wide child arrays and of result
                           arrays of 8 and 64 entries, at ranks 1 and 2 of
                           the child arrays of 8, and inserts into one-entry
                           arrays held in single words of both banks, each
                           update alone with its ``LAST_UPDATE_SLOTS``
                           against the slot table
copy_parity                a bad word in a compact child array, a wide child
                           array and a result array, each met by an update
                           that completes PARITY with ``OCCUPANCY``, the root
                           word, every word of its arrays and every lookup as
                           before, lookups that read the word flagged and
                           counted, then the walk and the same update passing
                           once the word is rewritten
========================== ==================================================

The slots of an update are held between two sums of the slot table. The lower
one is a walk slot, exactly ``n + 2`` for each node array copy of ``n`` new
words, the other reads and the words written from the write-data FIFO, and the
commit. The upper one adds a second walk slot and, for each new block and each
old one, the most that an allocation (6) and a release (13) can take with the
large list. A change to a result array reads the old array back and writes the
new one from the FIFO, one slot a word each. The allocator's share depends on
its lists, so a single update does not show the copy slots alone. A block of
two words or more starts on the even bank, so the bank of an array's old block
can only be chosen for a one-entry array, which is a single word.
``copy_array_ends`` builds those first, while the single words of the fresh
memories alternate in bank, and counts the old block's bank of every insert.
The first three cases end with ``MAX_UPDATE_SLOTS`` held to the 128 slots of
the interface.

No top-level case reads the tiles of a memory back to back. In the reduced
configuration every stage memory is a single macro row a bank (the wide RAMs
hold 256 words a bank, the compact RAMs 1,024, the result RAM 2,048 and the
root pool 64). In both configurations the top-level testbench builds its RAMs
as flop arrays, which the backdoor reads, and the macro arrays with their tiles
are part of the synthesis build alone. The tile decode, the hit and the
row-select copy of each tile are covered by the RAM wrapper's unit testbench.

Each counterexample found by the protocol models becomes a directed test.

Interface audit
---------------

Every numbered rule, command, status, reason, register and ordering case of
the interface specification was read against the top-level cases of
``dv/tb/tests.txt`` and the checks they make against the model or an
independent computation. A rule counts as checked
only where a case compares the result, and a case that runs the stimulus but
compares nothing is weak. The table lists the rules that no case checked or
that were checked only weakly, and the case that now closes each.

======================== ============================== =======================
Rule                     Before                         Closed by
======================== ============================== =======================
``req_ready_o`` and      no case changed an input       ``ready_no_valid_path``
``cmd_tready_o`` depend  between two clock edges, so a
on internal state only   path from a valid input to a
(Top-level ports)        ready output could not show
APB transfers complete   wait states checked on an      ``apb_traffic``
without wait states      idle block and in the first
                         cycle after reset only
Reserved bits read 0     checked on the registers       ``apb_traffic``
                         written with all ones, never
                         on ``STATUS``, ``IRQ_STATUS``,
                         ``ERR_MEM`` and ``ERR_ADDR``
                         under traffic
``STATUS.ENGINE_BUSY``   one command paused after its   ``apb_traffic``
                         first beat and one held
                         completion; never between or
                         during back-to-back commands
Counters exact, and      counters read on a quiet       ``apb_traffic``
cleared only by a write  block only
Routes per VRF and       VRFs and families drawn at     ``key_aliasing``
family, host key of VRF, random; no case gave one
family and address,      address to both families, to
IPv4 upper bits ignored  VRFs that differ in bit 11, or
by the host table        an IPv4 host lookup the upper
                         bits of an IPv6 host key
NOT_FOUND for a delete   deletes of absent keys had no  ``key_aliasing``
                         twin of the same bits in the
                         other family or VRF
Commands one at a time,  route, host and ECMP commands  ``cmd_kinds_train``,
in arrival order, judged trained together, ACL           ``cmd_order_window``
together (Ordering)      commands alone; in
                         ``mixed_churn`` the lookups
                         seldom meet the rule and the
                         route of one window
ACL first match by       rules of the same fields       ``cmd_kinds_train``
lowest index, under      written one at a time
traffic                  (``acl_overlap``), never back
                         to back with route commands
Reset in mid-traffic     no case reset the block during ``reset_in_sweep``
gives the state of a     its sweep or in the cycle the
reset at power-up        sweep ends
(Reset)
ECMP old or new members, counts drawn from 1 to 64      ``ecmp_limit_train``
never a mix              (``ecmp_rewrite_inflight``)
                         and empties alone
                         (``ecmp_empty_traffic``); no
                         train of rewrites of one
                         group between 0, 1 and 64
                         members
A bad ECMP member word   lookup parity checked in the   ``ecmp_member_parity``
read by a lookup: route  group table only
miss, flag, count and    (``ecmp_parity``); no case
capture (Parity errors)  made a member word bad for a
                         lookup
A bad ACL word read by a checked in the protocol and    ``parity_acl_fields``
lookup: ACL miss, one    DSCP tables, their class
count in the lowest      vectors and the action word
memory id                (``lookup_parity_acl``); no
                         boundary level or class
                         vector of an address or port
                         field at the top level
Rule-valid vector        no case, because the backdoor  open
(memory 77) bad for a    does not reach that RAM
lookup
ACL fields at the ends   values drawn at random; no     ``field_limits_acl``
of their ranges, and a   rule at every limit, and no
match whose action is 0  check of a match with action
                         0
Counters saturate at     not checked, because it needs  open
0xFFFFFFFF               2^32 events at the ports
``MAX_UPDATE_SLOTS``     no case sees a release counted ``slots_release_count``
counts a deferred        in a command
release in its command
Host update within 71    checked at full size in the    open, unit level only
slots and ``86 + 5R``    host fill testbench, not at
cycles                   the top level
======================== ============================== =======================

The tables above name cases that ``dv/tb/tests.txt`` does not hold under
those names: ``completion_order``, ``route_replace``,
``ecmp_rewrite_traffic``, ``random_churn``, ``sweep_random_init``,
``alloc_release_pop_race``, ``copy_every_rank``, ``wdata_fifo_burst``,
``alloc_fill_churn``, ``latency_behind_recirc``, ``target_envelope``,
``alloc_release_during_build``, ``delete_compact_full``,
``alloc_one_word_remainder`` and ``update_slot_worst``. Some run under other
names (``ecmp_rewrite_inflight``, ``route_churn``, ``alloc_fill``,
``rate_share`` and ``rate_burst``), and the allocator's are in its unit
testbench. They were not traced one by one, so a rule that rests on one of
them alone may be missing from the table.

Each new case ran with seeds 1, 2 and 3 in both simulators. The results are
given in the README, and a case that fails is listed in
``dv/known_failures.txt``.

Protocol models
---------------

The slot protocol (maintenance slots, write-data FIFOs, copy register,
commit after the parity barrier, recirculation, reorder retirement, deferred
free, and the allocator's refill, hold and release) is model-checked in
Murphi before the commit, free and allocator logic is written. One model
covers the messages between update engine, allocator and pipeline, where a
message a state does not expect is an error. A second covers the pipeline
cycle by cycle, with its tables and only the stalls and bypasses of the
architecture. Both check ownership of every block, data, order and deadlock,
at the smallest size where requests collide. ``make model`` runs them outside
CI. Any abstraction they make is listed beside the models.

Queueing model
--------------

The queueing bound of the interface specification (Figures, Queueing) is
searched in a cycle model in C (``dv/model/pnj_queue.c``). It holds the
scheduler, the merge FIFO with its rule for owed idle slots, the
recirculation loop and retirement in admission order, and takes every other
unit as its fixed cycles. The top-level testbench writes a trace of one run
with ``+queue_trace=FILE`` (``dv/model/pnj_queue_trace.sv``), and the model
replays it and must give the first valid cycle of every response exactly.
``make queue-model`` builds the model, replays traces of ``tb/latency`` and
``tb/worst_queueing`` in Verilator, runs the requests of ``tb/worst_queueing``
and then the search with two seeds, outside CI. It fails on a replay that differs and on
a lookup that is not recirculated over 64 cycles. The model must follow every
change of a cycle count or of the merge rule between the scheduler and the
exit of S10.

Measurements
------------

Measured values are reported in the README, never in this plan.

============================== ================= ===========================
Measurement                    Target            Make target
============================== ================= ===========================
request stall cycles at 77.6%  0 over 200,000    ``make figures``
load, 500,000 updates/s        cycles
latency, lookups not           at most 64 cycles ``make figures``
recirculated
queueing after acceptance      at most 9 cycles  ``make figures``
slots per route update         at most 128       ``make figures``
slots of the worst route       at most 128 and   ``make figures``
update and of a 64-member      46                (``slots_large_list``)
ECMP write on the large list
bits per IPv4 prefix, /24-     at most 96        ``make figures``
concentrated random case
bits per prefix, all nine      printed           ``make figures``
IPv4 cases and IPv6 cases
occupancy at first allocation  at least 85%      ``make figures``, seeds 1
failure, reduced configuration                     to 6
occupancy at first allocation  at least 85%      ``make alloc-fill``, seeds
failure, compact S2 at its                         1 to 4
shipped depth
capacity cases A and B         every prefix      ``make figures-full``
                               loaded, every     (``capacity_single_vrf``,
                               lookup right,     ``capacity_spread_vrf``),
                               occupancy within  not yet run to the end
                               the derivation
line and branch coverage       90%               ``make coverage``
============================== ================= ===========================

``make test`` loads capacity cases A and B at 256 prefixes in the reduced
configuration (``capacity_single_vrf``, ``capacity_spread_vrf``), and
``full_size`` loads case B cut to 512 prefixes in the shipped configuration.

``make figures-full`` runs the long versions outside CI: both rate runs over
200,000 cycles, memory per prefix of the nine IPv4 cases and the IPv6 case at
``FULL_COUNT`` prefixes each (262,144 unless set), and capacity cases A and B
at ``FULL_CAPACITY`` IPv4 prefixes (262,144 unless set, with a quarter as many
IPv6 prefixes), all in the default configuration and loaded through the
command port. A memory case that meets NO_MEMORY fails. At its first NO_MEMORY
and again after the load it prints the memory named in the completion and, for
every allocatable memory, the OCCUPANCY count against the depth and the
current reserve, the free words in the gap, on each list and off the lists,
and the high-water mark, with the first refused allocation (memory, size,
privilege and the free space it met) and the refusals per memory. The free
space comes from the allocator's registers through the backdoor. A capacity
case loads every IPv4 prefix first and prints the trie and result bits per
IPv4 prefix at that point. It prints the occupancy of every memory against the
capacity derivation of the architecture at 16,384 prefixes and at each
doubling, and at the end, where a memory past the derivation's occupancy by
more than its rounding (0.05%) fails the case. It then looks up three
addresses per prefix against the model and walks the tables.

Formal properties
-----------------

The proofs run in SymbiYosys on Yosys's SystemVerilog reader, one harness per
proof in ``dv/formal/NAME``. A harness instantiates the unit at a small size,
constrains its inputs with assumptions, and keeps shadow state (counters,
expected sequence numbers, queues of frees) against which it checks the unit
with immediate assertions. The RTL's own concurrent assertions are compiled
out (``SYNTHESIS``), because the reader does not take implications or
sequences. ``make formal`` runs every proof and prints one line each, with its
depth. A proof that fails, finds no answer or runs past ten minutes fails the
target.

The scheduler and reorder proofs read the package with ``SeqWidth = 2``, so
the reorder buffer has four entries and the scheduler four credits. The
allocator proof reads the package with ``MaxBlock = 4``, ``NumAlloc = 2`` and
every reduced memory 32 words deep. Both packages are written into the build
folder by ``make formal``.

================= ================================ ============ =============
Proof             Property                         Method       Depth
================= ================================ ============ =============
``defer``         a deferred free leaves the queue k-induction  5
                  only after the commit slot of
                  its command retired, once and in
                  push order; an abort drops only
                  the frees since the last commit;
                  no group opens while every group
                  is taken
``wdata/credit``  a write-data FIFO is never       PDR          unbounded
                  pushed full and never popped
                  empty
``wdata/data``    the word a write slot pops is    BMC          13
                  the one pushed for that slot
``sched/credit``  each lookup admitted once, none  k-induction  8
                  held past the input queue,
                  sequence numbers in issue
                  order, never more slots out
                  than reorder entries
``sched/order``   lookups admitted in acceptance   BMC          28
                  order
``sched/bound``   an accepted lookup is admitted   BMC          24
                  within 16 cycles
``reorder``       retirement in admission order,   BMC          20
                  each slot once with its own
                  trie, host and ACL results, one
                  credit per retirement, and a
                  complete head retired within 3
                  cycles while the resolver has
                  room
``alloc/lists``   no word handed out while it is   BMC after a  271
                  owned; tag writes only into      fixed start
                  words the allocator holds; a
                  release starts only on a whole
                  block freed by a command whose
                  commit slot has retired; words
                  go back on a list or to a bump
                  pointer only while the
                  allocator holds them; every
                  request answered within 24
                  cycles of its own
``alloc/release`` the same                         BMC after a  292
                                                   fixed start
``alloc/answer``  the same, for one request of any BMC after a  290
                  size made at the end of the      fixed start
                  fixed start
================= ================================ ============ =============

The sizes and environments are:

* ``defer``: ``pnj_alloc_defer`` with 4 entries and 2 groups. Commit tags are
  distinct, and commit slots retire in commit order among other retirements.
  The allocator pops only a valid head.
* ``wdata``: ``pnj_update_slots`` with two requesters writing two memories
  (the root, FIFO depth 2, and the result RAM, depth 3), each with its own
  ``pnj_fifo``. Taken slots reach their memory in order after any number of
  cycles, through a queue of four, and a pop returns its credit a cycle
  later, as in the RAM units. Rider reads and slot counting are left out.
* ``sched``: ``pnj_sched`` with an input queue of 2. Request fields other
  than the tag are zero. The bound assumes credits back within 4 cycles, no
  bubble in two cycles running and CTRL.MAINT_SHARE fixed at 0 or at 16 or
  more, as in the rate envelope of the interface specification. Outside it
  lookups can starve: with a share of 2 and a bubble every other cycle, every
  slot not owed to a bubble goes to a waiting maintenance slot.
* ``reorder``: ``pnj_reorder`` with 4 entries. Slots are admitted while a
  credit is free. Trie results come once per slot in any order, host and ACL
  results in admission order, each at least two cycles after admission.
* ``alloc``: ``pnj_alloc`` with two allocatable memories (the root pool and the
  wide RAM of S1) of 32 words each, blocks of at most 4 words, so that blocks
  of 5 words or more go on the large list, and the wide RAM takes its reserve
  from its high-water mark, two words over the largest block handed out (at
  most 6), with the rule for listed blocks that hold it, a relist log of 4 and
  a deferred-free queue of 4. Only the wide RAM, with
  its two banks, is used. Its free-block tags are a 32-word RAM in the
  harness, which the allocator reads and writes through its own slots,
  carrier slots and returns, and whose words start with any value. A shadow
  of every word holds it free, given to the open command, live, freed by the
  open command, freed and committed, retired or being released.

  The updater runs one command at a time, started while ``busy_o`` is low. It
  frees whole live blocks and asks for 1 to 4 words, one at a time, commits
  only once a build slot has written every word it was given (free mark 0)
  and never after a refusal, and aborts only with no request open. The slot
  issuer takes one slot a cycle, for the allocator, a build write, a carrier
  slot with a rider, or the commit. Slots reach the memory in issue order
  after any number of cycles through a queue of four, a commit slot retires
  as it leaves, and a return may carry a parity error.

  Both tasks start from reset with a fixed run of commands, with every slot
  taken at once and every memory access a cycle later. It leaves blocks on
  the lists between live blocks and words in both regions: [0,1], [4,5] and
  [8,9] on the two-word list, so that a pop needs a refill, [21,23] on the
  three-word list (a pair and the lead word below it, so its head is odd),
  [12,17] on the large list (first on the four-word list, then merged with
  [16,17]) and word 31 on the single list, with the gap at [26,29]. It ends
  in cycle 257 with the allocator idle. ``alloc/release`` then frees [2,3]
  and [10,11], which merge with list blocks on both sides, and ends in cycle
  278, once the first of the two releases has unlinked its lower neighbour.
  From there on every input is free for 14 cycles. These cycle numbers were
  measured before the large list became singly linked, which takes one write
  fewer to push [12,17], and were not measured again.

No two reorder entries hold one sequence number because ``sched/credit``
keeps the slots out within the four entries with consecutive sequence
numbers, and ``reorder`` returns exactly one credit per retirement. The
checker ``admit_unique_a`` asserts it directly in simulation.

Order in ``sched/order``, ``wdata/data`` and ``reorder`` needs the contents of
the queues and register files, and neither k-induction without invariants on
those arrays nor PDR closed within ten minutes, so these are bounded.

The allocator proof is bounded as well, and its free part is short. An
inductive proof would need invariants that tie each list's head, next and
count registers to the links held in the harness RAM, and these have not been
written, so neither k-induction nor PDR was run on it. Bounded checking from
reset with every input free reached 27 cycles in six minutes on an earlier
version of the harness. That is short of the first release, which needs one
command to take a block and a second to free it and have its commit slot
retire, and which comes in cycle 140 of the fixed start. The fixed start moves
the free cycles to states where the lists hold blocks. The properties are
checked in every cycle of the fixed start too, but on that one trace only. The
answer bound is longer than the 14 free cycles of ``alloc/lists``, so that
task does not establish it.

``alloc/answer`` checks the answer bound. After the fixed start of
``alloc/lists`` it opens one command and makes one request of any size from 1
to 4, in the first cycles in which the harness allows them, and leaves only
the slot issuer, the carrier slots, the memory's timing and its parity free.
The fixed start ends in cycle 257, so the 33 cycles to the depth of 290
reach an answer later than 24 cycles of its own only where the request is
accepted soon after and waits on the slot issuer or the memory for a few
cycles at most. A copy of the harness that
asserts the request is never answered fails in cycle 277, so the request is
answered within the depth. Past 290 cycles each further cycle took about half
as long again as the one before, and a depth of 300 did not finish in ten
minutes.

The cases that the free cycles reach were found by random simulation of the
harness, 3,000 runs per task, each with the fixed start followed by random
inputs for 14 cycles. The table gives the number of runs in which each case
was seen. It was measured before the split of the large head moved to its high
end, and was not measured again.

========================================== =============== =================
Case in the free cycles                    ``alloc/lists`` ``alloc/release``
========================================== =============== =================
allocation answered                        1,683           0
allocation from its own list               943             0
allocation by a split, remainder pushed    920             0
refill read sent                           308             0
refill read riding in a carrier slot       7               0
refill return taken                        6               0
abort undone from the allocation log       34              0
release started                            69              2,403
release unlinking the next block of a list 0               2,928
release pushing the merged block           0               2,520
========================================== =============== =================

Allocation from a bump pointer, a refused allocation, a return with a parity
error, a list cut short by a bad link, an unlink from the middle of a list
and an answer taking over 10 cycles of its own were not seen in the free
cycles of either task.

Four properties are not proved:

* The trie and ECMP updaters driving the allocator request in one cycle. The
  exclusion comes from the decoder running one command at a time, and a
  harness would need both updaters whole.
* The response bound at the block's ports. The next-hop resolver is not in
  any proof. ``sched/bound`` and the bound of ``reorder`` cover the two
  queues in front of it.
* A maintenance slot reading and writing one bank. The banks are chosen by
  the update planner, which is in no proof, and the stage memory's own
  assertion ``one_bank_access_a`` checks the rule in every simulation.
* The two rules of the ACL class-vector copy registers (the copy read not
  directly ahead of its write, and for a bit write one of the two latest copy
  reads). The order comes from the ACL updater's column stream, which is in
  no proof, and the matcher's own assertions ``copy_ahead_a`` and
  ``copy_found_a`` check the rules in every simulation.

Every property is also a concurrent assertion in ``dv/checkers``, bound into
the unit by ``bind`` and compiled into the top-level testbench, so it runs in
both simulators in every top-level case:

===================== ====================== ==================================
Checker               Bound into             Assertions
===================== ====================== ==================================
scheduler             ``pnj_sched``          ``admit_order_a``,
                                             ``admit_seq_a``,
                                             ``queue_bound_a``,
                                             ``credit_bound_a``
reorder               ``pnj_reorder``        ``admit_unique_a``,
                                             ``entry_once_a``,
                                             ``retire_order_a``
response              ``pnj_lpm``            ``rsp_order_a``, ``rsp_bound_a``
write data            every write-data FIFO  ``push_room_a``, ``pop_word_a``
deferred free         ``pnj_alloc_defer``    ``release_after_retire_a``
allocator             ``pnj_alloc``          ``owned_once_a``,
                                             ``release_retired_a``,
                                             ``write_unowned_a``,
                                             ``answer_bound_a``
allocator sharing     ``pnj_update``         ``one_requester_a``,
                                             ``answer_owner_a``
===================== ====================== ==================================

``rsp_bound_a`` allows 512 cycles from acceptance to response while
``rsp_ready_i`` stays high and ``CTRL.MAINT_SHARE`` stays at 0 or at 16 or
more. A share of 1 to 15 lets maintenance take every slot while it waits,
which is outside the no-stall envelope, and the interface gives no bound
there. The 512 cycles cover 152 lookups outstanding drained at one
a cycle, a recirculated lookup's two passes and the input queue.

The allocator checker holds a block owned from its allocation until the
release of the free that names it starts, or until its own command aborts. A
release must name a block freed by a command whose commit slot has retired.
The answer bound counts the cycles between a request's acceptance and its
answer in which no allocator slot waits for the slot issuer, no allocator read
is in flight and no refill of another memory is under way. ``answer_bound_a``
and the proof both allow 24 such cycles.

Cover points
------------

* every node kind read by a lookup in every stage, and a tail match in each
* a lookup ending in pass 1 on a tail past bit 67
* recirculation with the merge FIFO at each depth 0 to 4
* forced maintenance slot taken ahead of a waiting lookup
* reorder buffer full, and a recirculation while it is full
* copy at every rank, with insert and with delete, in node and result RAMs
* insert and remove at rank 0 and at the last rank of compact, wide and result
  arrays of 8 and 64 entries
* insert into a one-entry compact and result array whose word is on each bank
* one update copying a node's compact and wide arrays, in S1 and in S2
* route updates back to back copying in one stage, and switching between S1,
  S2 and the result RAM
* a copied word with bad parity in a compact, a wide and a result array
* result copy with every half-word source
* allocation from list, bump and split, each size class
* release merging below, above, both, and onto the large list
* one-word remainder absorbed by a release
* release held by a build, allocation held by a release
* result RAM reserve drawn by a delete and its array moved back
* words left by an in-place delete (a wide node in place of a compact one,
  the empty leaf, a one-prefix leaf, a chain without a prefix), their trim
  and their cleanup
* vacant positions of the wide and of the compact array, adds at them with
  S1 full and with room, their trim and their cleanup
* every status but UNSUPPORTED, and every malformed reason
* parity error in every memory, by a lookup and by an update
* ECMP member at index 0 and at count-1, count 1 and 64
* host hit from each way and from the stash, displacement path of four moves
* ACL match by the lowest and the highest rule index, port at lo and hi
* reset during every command kind
* a route delete in every allocatable memory at its first NO_MEMORY, and one
  that draws on the result RAM's reserve
* a split of the large head and a release onto the large list, in a route
  update and in an ECMP write

The top-level testbench counts the scenarios it can see at its ports and in
the model, and prints one ``COVER`` line per count when a case ends. Each case
names the scenarios it is written to reach, and a case fails when one of them
was never reached. The counts are:

============================ ================================================
Count                        Scenario
============================ ================================================
rsp_backpressure             cycles with a response held by ``rsp_ready_i``
cpl_backpressure             cycles with a completion held by
                             ``cpl_tready_i``
req_stall                    cycles with a request held by ``req_ready_o``
                             after the sweep (input FIFO full)
lookups_outstanding_full     lookups accepted and not answered reaching 151,
                             where held responses can stop requests
recirculated_lookup          a response to a lookup that recirculates
recirc_in_update             a recirculated lookup with a route update past
                             bit 67 in flight on its first 68 bits
commit_between_lookups       two lookups of one address and one hash answered
                             differently
ordered_in_flight            a lookup held to the leading-part rule with an
                             update in flight
recirc_ordered_in_flight     a recirculated lookup held to the leading-part
                             rule with an update in flight
recirc_host_route_in_flight  the same, with a host command of its address and
                             a route update past bit 67 on its first 68 bits
                             both in flight
delete_removes_node          a route delete that leaves no route at or below
                             a node offset on its path
status_S, malformed_reason_R every completion status and malformed reason
malformed_early_fault_gap    a malformed command with its fault ahead of its
                             last beat and ``cmd_tvalid_i`` low after its
                             first beat
lookup_parity_C              lookup parity errors counted in a memory class
reset_in_traffic,            reset with lookups outstanding, or during a
reset_during_K               command of kind K
ecmp_inflight_old, _new,     a lookup in flight of a rewrite of its group
_empty                       answered with the old or the new members
ecmp_mix_visible             the same, where the old base with the new count
                             (or the reverse) would give a third answer
ecmp_count_1, _64,           a settled group of 1 or 64 members, member 0 or
ecmp_member_first, _last     the last one chosen
ecmp_every_member_of_64      every member of a 64-member group chosen
ecmp_unwritten_miss,         a miss on a group never written or emptied,
ecmp_empty_miss,             a hit once written, a write that succeeds after
ecmp_hit_after_write,        a NO_MEMORY
ecmp_write_after_no_memory
host_hit_W                   a host hit from way 0, way 1 or the stash
host_two_move_chain          an add that moved two keys (10 slots or more)
host_lookup_during_move      a lookup of a chain key while its chain moves
host_stash_delete            a stash entry deleted
update_parity_C              PARITY completions naming a memory of class C
acl_match_lowest_rule,       an ACL match by rule 0 or by rule 1,023
acl_match_highest_rule
acl_port_at_lo,              an ACL match with a port at the low or the high
acl_port_at_hi               end of the rule's range
lost_words                   ``LOST_WORDS`` grown by a broken free list
wide_for_compact             the walker finds a wide node in place of a
                             compact one
in_place_words               the walker finds another word left by an
                             in-place delete
walk_empty_leaf,             the walker finds the empty leaf, a leaf of one
walk_one_prefix_leaf,        prefix or a chain without a prefix of its own
walk_chain_without_prefix    where the canonical shape has none
in_place_empty_leaf,         a route delete in a full compact S2 that leaves
in_place_ipv6,               the empty leaf (IPv4 or IPv6) or keeps a wide
in_place_wide_kept           node, with no word of compact S2 taken
in_place_not_found           a delete of a route below such a word
walk_compact_form            the walker finds a compact form in a wide slot
walk_vacant_wide,            the walker finds a vacant position whose word is
walk_vacant_compact          in the wide or in the compact array
add_vacant_K_full,           a route add at a vacant position of array K
add_vacant_K_room            (``wide`` or ``compact``) with S1 full, or after
                             room was made, judged by the walk after it
add_vacant_tail,             such adds leaving a tail of compact S1, or a wide
add_vacant_wide_node         word of wide S1, at the position
trim_vacant_words            a trim that cuts the top child of an array with
                             the vacant words below it
vacancy_cleaned              no vacant word left after a delete under its node
                             and the cleanups, once the memory had room
vacancy_conflict_kept        a tail emptied in place below a node with vacant
                             positions of the wide array, kept as the empty
                             leaf
in_place_compact_form_tail,  a route delete run in place that leaves a node
in_place_compact_form_leaf,  of a wide slot as a compact form of that kind
in_place_compact_form_chain
compact_form_kept_child      a chain form whose kept child keeps its word and
                             the rest of its array released
add_compact_form_stays,      an add into a compact form that leaves it a
add_compact_form_wide        compact form, or makes it a wide node in place
add_into_empty_leaf,         an add into the empty leaf, or below it as a
add_below_empty_leaf,        tail or as a chain, in a full compact S2
add_chain_below_empty_leaf
sibling_empty_leaf           a delete whose sibling read finds the empty leaf
                             and that removes the node
depth11_emptied              every route below the /68 of a depth-11 node
                             deleted OK
depth10_tail_refused,        a route delete that makes a wide depth-10 node
depth10_chain_refused        a tail or a chain in canonical shape, completing
                             OK with an allocation of compact S10 refused
move_back_K                  a route delete from an array of kind K
                             (``root_chunk``, ``root_chunk_ipv6``,
                             ``wide_node``, ``wide_node_pass2``) that draws
                             on the result RAM's reserve and moves its array
                             back
lookup_during_move           a lookup accepted while the gap is below the
                             reserve
move_parity_unchanged,       a delete failing PARITY in the full result RAM
delete_after_parity,         with the gap unchanged, and the same delete
move_back_after_parity       completing OK after the repair, moving back or
                             not
full_delete_K,               a route delete completing OK in a memory of
full_empty_ecmp              class K filled to its first NO_MEMORY (first
                             part of the deletes), or a group emptied in the
                             full member RAM
reserve_drawn_K              such a delete leaving the gap of the result
                             RAM below the reserve
large_list_split_R,          a split of the large list, a pop of its head or a
large_head_pop_R,            release onto it while a worst-shape route update
large_list_release_R         (R ``route``) or a 64-member ECMP write (R
                             ``ecmp``) runs
copy_back_to_back            a route update of a copy case that starts within
                             8 cycles of the completion of the one before
copy_S_after_T               the same, copying in S (``s1``, ``s2`` or
                             ``result``) right after one copying in T
copy_insert_first, _last,    an update of ``copy_back_to_back`` at rank 0 or
copy_remove_first, _last     at the last rank of its array
copy_K_N_M                   move M (``insert_first``, ``insert_last``,
                             ``remove_first``, ``remove_last``) of an array of
                             kind K and N entries, its entries counted after
copy_single_K_B              an insert into a one-entry compact or result
                             array whose word is on bank B
copy_order_leadL_insert,     an insert or remove in a node array whose new
copy_order_leadL_remove      words ahead of the first shifted one number L
                             modulo 4
copy_both_arrays_s1, _s2     a child moved between its parent's compact and
                             wide arrays in S1 or S2
copy_edge_lookup,            a lookup one bit outside a prefix of a copy case
copy_edge_in_update          answered, and answered with an update of the case
                             in flight
copy_parity_retry            an update that met a bad copied word, completed
                             OK once the word was rewritten
ready_probe_req_low,         ``req_valid_i`` lowered between two edges with
ready_probe_req_high         ``req_ready_o`` low or high
ready_probe_cmd_low,         the same for ``cmd_tvalid_i`` and
ready_probe_cmd_high         ``cmd_tready_o``
busy_read_set,               ``STATUS`` read while the command stream was
busy_read_clear              busy, or idle, over the whole access and the 8
                             cycles before it
apb_write_in_traffic,        a write of ``CTRL``, and an access to an unmapped
apb_unmapped_in_traffic      address, with lookups and commands running
irq_read_enabled             ``IRQ_STATUS`` read under traffic with an enabled
                             bit set
kinds_in_flight              a lookup held to the leading-part rule with an
                             ACL command and a route, host or ECMP command
                             in flight
acl_tie_flip                 two lookups in turn answered by different rules
                             of the two ACL indices of one train
reset_in_sweep,              a second reset during the sweep of the first, or
reset_at_sweep_end           within a cycle of its end
acl_action_0                 an ACL match whose action is 0
lost_words_adjacent,         words lost in two memories within one cycle or
lost_words_two_cycles        within two cycles of each other, seen through the
                             backdoor
lost_words_one_memory_twice  two losses in a row in the member RAM
lost_words_large_refill      one loss from a large-list refill whose two
                             reads both met bad parity
alloc_twice_one_memory       two allocations in one memory by one command
release_meets_allocation     an allocation in a memory after a release there
                             deferred from the command ahead, within one
                             command
root_chunk_switch            lookups of one root word accepted in adjacent
                             cycles, in different chunks
root_neighbour_switch        lookups of root words at neighbouring addresses
                             accepted in adjacent cycles
============================ ================================================

Regression runs
---------------

CI runs ``make lint test elab formal mutants coverage`` on a fresh clone.
``make test`` runs the unit and top-level tests, ``make lint`` and ``make
elab`` the static checks, ``make formal`` the proofs, ``make mutants`` the
mutation table and ``make coverage`` the coverage check below. ``make synth``
synthesizes the whole block outside CI. Place and route has no make target
yet.

Every case of ``make test`` runs once in each simulator, with seed 1 in
Verilator, whose runs give the coverage data, and seed 2 in the team
simulator. Each case therefore sees both seeds and both simulators in two
runs. ``SEEDS`` overrides the split: ``make test SEEDS="1 2"`` runs both
seeds in both simulators, as ``make test-long`` does.

Within ``make test`` the longest random and load cases run with smaller
counts. ``make test-long`` runs the same cases outside CI at the counts of
``dv/tb/long.txt``, in both simulators:

=================== ======================== ==============================
Case                ``make test``            ``make test-long``
=================== ======================== ==============================
acl_random_scan     256 rules, 20 updates    1,024 rules, 20 updates
acl_update_slots    64 rules (130 boundaries 254 rules (508 boundaries per
                    per field)               field), slots against the
                                             derived worst case
fill_delete_result  not run                  the result RAM filled to its
                                             first NO_MEMORY and emptied
alloc_churn_16      not run (4 runs in       16 runs of ``alloc_churn``
                    ``alloc_churn``)
alloc_churn_wide_16 not run (4 runs in       16 runs of
                    ``alloc_churn_wide``)    ``alloc_churn_wide``
=================== ======================== ==============================

Every run is a job of its own, and the slowest runs are started first, so
that no long run is left alone at the end. Each testbench is built once for
Verilator and the build is shared by all its cases, while the team simulator
compiles each run on its own (see ``tools/``).

Every job prints its wall and CPU seconds on its status line and leaves them
in a ``.time`` file beside its log. ``make times`` sums them per target of the
last run, and ``.ci/run`` prints that table at the end.

Mutation table
--------------

Each row of ``dv/mutants/mutants.tsv`` is one design slip, written as a
replacement of one line of a file in ``rtl/``. ``make mutants`` applies every
row to a copy of the tree of its own, checks that the copy builds, and runs
the row's test in the team simulator with seed 1, and with seed 2 only when
seed 1 does not kill the mutant. A mutant is killed when its test fails a
check or is ended by its cycle watchdog. A build error or a wall-clock
time-out is never a kill. The target fails on every row that is not killed
and has no waiver, and on more than two waivers.

The table has a header line and seven columns separated by tabs:

====== ===============================================================
Column Content
====== ===============================================================
unit   the testbench folder of ``dv/unit`` that the row belongs to
file   the mutated file
line   the line number in that file
old    the text of the line with its leading blanks removed
new    the text that replaces it
test   the test that kills the row (``unit/NAME`` or ``tb/CASE``), the
       fastest one found
waiver the reason a row cannot be killed, empty on every other row
====== ===============================================================

``dv/mutants/draw`` adds rows for lines of a unit drawn at random, each with
one of a fixed set of operator changes, half of them in control logic. Rows
are also written by hand, from a reading of the RTL for places where a slip
would corrupt data, lose a response or hang: an off-by-one, an inverted or
dropped condition, a swapped index, a missing hold, a wrong reset value or a
wrong priority, on logic that a test reaches and that no coverage waiver
names. A mutant that survives every test shows a check that the testbenches lack,
which is then written from the specification. A survivor that is equivalent
to the design is left out of the table. Both waivers are of equivalent
mutants, with the reason in the row.

The table has 106 rows. Compact forms changed lines of the trie stage and
the trie updater: rows whose text moved now name its new line, and three rows
whose lines left their files or changed were removed (the depth of a prefix
length in ``pnj_update_plan``, whose function moved to the package, the
blocks' next state after a release and the in-place decision of
``pnj_update_shape``, rows 69, 103 and 107 as they were), so the rows after
them moved up. ``make mutants`` on commit b317259 ran the 80 rows
it had then: 78 were killed and 2 waived, in 8.97 CPU minutes summed over the
``.time`` files of the rows. The 62 rows of commit 2f57196 took 6.30 CPU
minutes in a run beside it, one job each, at a load average of 16 to 22 on
eight cores, so the 18 rows added since cost 2.7 CPU minutes, and the checks
added to the unit testbenches for them cost no measurable time in the older
rows.

Rows 97 to 106 are on the in-place delete, the trims, the move back of the
result RAM, the cleanup queue and the result RAM's gap reserve. Nine were
drawn by ``dv/mutants/draw`` from the lines of that logic alone, given as
copies of the files with every other line blank, so that the rows keep the
real line numbers. Three were written by hand, one of them in place of a
drawn row that did not build. On commit c52a8d2 each was run alone as its
target ``build/mutants/N.status``, with two jobs: all 12 were killed, in 1.68
CPU minutes. The row that dropped the stop node from the in-place decision of
``pnj_update_shape`` (removed since) survived the trie updater testbench
until the testbench gained the emptied wide node and the check on the
allocations of a delete run in place. The 13 older rows of that testbench were run again with it: 12
are still killed, and the waived one survives as before.

Gate-level test
---------------

``make gate`` runs outside CI. It synthesizes ``pnj_lpm`` whole in the test
configuration (``Reduced = 1``) with its RAM macros, and runs one case of the
top-level testbench on the netlist with the ASAP7 RVT cell models and the
macro models of ``dv/models``. The run has no timing, and nothing is given a
start value, so every flop and macro word starts unknown. The case is
``mixed_churn`` with 20 prefixes and 24 updates by default (``GATE_CASE``,
``GATE_ARGS``). It loads the prefixes, then adds and deletes routes, host
routes, ACL rules and ECMP groups through the command port among lookups,
with a reset in the middle, and checks every lookup and completion against
the reference model. The target fails unless the case passes and at least
one route add, host add, ACL rule write and ECMP group write has completed
OK.

The gate-level file list ``dv/gate/tb.f`` defines ``PNJ_GATE``. The
testbench top then instantiates the netlist without the ``Reduced``
parameter and leaves out the backdoor and the checkers, which reach into the
RTL hierarchy. These checks do not run at gate level:

=============================== =============================================
Check                           Reason
=============================== =============================================
assertions inside RTL modules   synthesis drops them
checkers of ``dv/checkers``     bound to RTL modules and signals that the
(scheduler order, reorder,      flat netlist does not have
write-data FIFOs, deferred
free, allocator ownership and
sharing)
response order and response     bound to ``pnj_lpm`` through its RTL ports;
bound                           the scoreboard still matches every response
                                to its lookup by tag, but the 512-cycle bound
                                is not checked
backdoor reads, walks and       no RTL hierarchy; a case that uses the
parity injection                backdoor fails
line and branch coverage        counted in Verilator only
=============================== =============================================

At the first release of the reset the testbench prints how many bits of the
response, completion and APB read data are still unknown, which shows that
the netlist did start unknown. From then on, every cycle out of reset checks
that the control outputs are known: ``req_ready_o``, ``rsp_valid_o``,
``cmd_tready_o``, ``cpl_tvalid_o``, ``apb_pready_o``, ``apb_pslverr_o`` and
``irq_o``. The check runs again at every later release of the reset, and the
case fails if no cycle was checked.

Equivalence
-----------

Synthesized and routed netlists are proven equal to their RTL outside CI,
with every RAM macro compared at its pins. The proof starts from a reset held
for one cycle. Where the RTL leaves a value open, such as a read past the end
of an array or an assigned x, the netlist may hold any value. Only a proof
passes, and a run that ends without an answer fails.

``make equiv-synth`` synthesizes each unit of ``EQUIV_UNITS`` alone and
proves its netlist. The default list is the ACL rule updater and the
allocator in parts. The allocator is too large to prove whole, so its own
logic is proven with every sub-module left a black box, and each sub-module
is proven alone, the size class once for each of its 13 sets of parameters.
``make equiv UNITS="..."`` proves the routed netlists of the layout units,
with the parameters that each unit takes in the block.

Coverage
--------

The top-level testbench is built for Verilator with line coverage, which
gives both line and branch points, and each Verilator run of a case of
``dv/tb/tests.txt`` in ``make test`` writes its own coverage data. ``make
coverage`` merges the data of every case, counts each point of
``rtl/`` once per source position over all instances, and fails when fewer
than 90% of the line points or of the branch points are hit. It also sums the
``COVER`` counts of the same runs and fails on any count of the list above
that stays at 0. The families of that list are taken in full: the seven
statuses other than the reserved UNSUPPORTED, the malformed reasons 1 to 8,
the memory classes ``vrf``, ``root``, ``wide_node``, ``compact_node``,
``result``, ``ecmp``, ``host`` and ``acl``, and the seven command kinds. The
full-size case is not measured.

Exclusions are listed in ``dv/coverage_waivers.tsv``, one per line after a
header line, in three columns separated by tabs:

======== ================================================================
Column   Content
======== ================================================================
file     the source file (``rtl/pnj_NAME.sv``), or ``cover`` for a count
line     the text of the source line with its leading blanks removed, or
         the name of the count
reason   why the line is never reached, or why the count stays at 0
======== ================================================================

A waiver excludes every point whose own line, or a line of whose block, has
that text, so an edit elsewhere in the file does not move it. The summary
prints every waiver with the number of points it excluded and its reason.
A waiver whose line is no longer in the file, or whose count is reached,
fails the check.
