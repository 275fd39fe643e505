Architecture
============

The block is a pipeline of table lookups that never stalls once a slot has
been admitted. Every position in it is a slot: a lookup, a maintenance slot of
the update engine, or idle. The update engine changes the tables only through
maintenance slots, which travel the pipeline in admission order with the
lookups, so a lookup sees exactly the writes of the slots admitted ahead of
it. Routes are kept in a tree bitmap trie with a stride-8 root and stride-6
stages, changed by copy-on-write and committed by one in-place word write.
Host routes, the ACL and ECMP resolution run beside the trie on the same slot.
The ports, registers and every externally visible rule are defined in the
interface specification, and this document covers the inside.

Units
-----

================== ===========================================================
Unit               Function
================== ===========================================================
pnj_sched          input FIFO, slot issue, sequence numbers, reorder credits,
                   ECMP hash, owed idle slots
pnj_vrf_table      root pointer and default result per VRF and family
pnj_trie_root      S0, the stride-8 root node
pnj_recirc         merge of recirculations at S1 with the idle slots owed for
                   them, split at S10 exit
pnj_trie_stage     S1 to S10, stride-6 nodes in a wide RAM and a compact RAM
pnj_result_stage   result RAM read for the best trie match
pnj_host_table     exact match of /32 and /128, two-way cuckoo with stash
pnj_acl_classifier class of each ACL field
pnj_acl_matcher    class vectors, rule-valid mask, first-match encoder, action
pnj_reorder        trie results by sequence number, joined in order with
                   host and ACL results
pnj_nexthop        ECMP group and member reads, response output
pnj_update         decoder, updaters, slot issuer and allocator, with
                   the allocator shared by the trie and ECMP updaters
pnj_update_decode  command decode and checks, completions
pnj_update_trie    route walk, build and commit
pnj_update_acl     ACL rule write and delete
pnj_update_ecmp    ECMP group write
pnj_update_slots   maintenance slot issue, write-data bus, return routing
pnj_alloc          free-space manager of every allocatable memory
pnj_regs           APB registers, counters, error capture, interrupt
================== ===========================================================

The host, ACL and ECMP updaters are further requesters of ``pnj_update_slots``
with the same port shape as the trie updater.

Pipeline
--------

A slot takes the cycles below from one unit's input to the next unit's
input. The recirculation split at S10 exit is a demultiplexer on the S10
output register and adds no cycle to a slot that goes on to the result stage.

=============================== ============== ==========================
Step                            Cycles         Lookup leaves at cycle
=============================== ============== ==========================
input FIFO and scheduler        1              1
VRF table                       2              3
S0 root                         3              6
merge into S1                   1              7
S1 to S10, pass 1               2 each, 20     27
recirculation into S1           1              (28)
S1 to S10, pass 2               20             (48)
result stage                    2              29 (50)
reorder and join                1              30 (51)
next-hop resolver               3              33 (54)
output register                 1              34 (55)
=============================== ============== ==========================

Figures in parentheses are for a recirculated lookup. A stride-6 stage spends
one cycle on the RAM read and one on the bitmap count and address add. The
root stage spends one on the read, one on selecting the chunk of the lookup's
position and one on the count and add.

The host table and the ACL read in parallel with the trie and hand their
results to in-order FIFOs in ``pnj_reorder`` at most 24 cycles after
admission, ahead of the trie result at cycle 27.

Field crossings
~~~~~~~~~~~~~~~

The larger stage memories are fields of macros as large as the units around
them. S1 holds 438 macros on about 1.6 by 1.4 mm, S3 holds 362 and the root
pool 152 macros of a 1,001-bit word, and a wire across such a field takes a
good part of a cycle. A cycle of a stage therefore crosses its field at most
once, and carries little logic ahead of that crossing:

* In the read cycle the address and the request go out to the tiles of both
  banks (see `Tiles`_), and each tile decodes its own row enables as the
  address arrives. The address leaves the output register of the unit before
  through the stage's choice of lookup, read or write address and of bank,
  and never through an adder. A write sends its address and word out in the
  same way in its own cycle. Its word comes from the write-data FIFO or from
  the copy register and never from a read of the cycle before, so a copy read
  runs at least two slots ahead of the write that takes its word (see `Copy
  register`_).
* In the count cycle each tile muxes its own rows under its own copy of the
  row select, registered with the read. The tile outputs are combined on the
  way to the node logic, which decodes the node, counts and adds, and the
  next address is written to the stage's output register. In the root this is
  the chunk select cycle, and its count and add run from registers in the
  third cycle.

The masks below the lookup's position are decoded from its own address bits
while the read is in flight. Every count of a stage or of the root runs over
the positions or heap indices below the lookup's own within one 64-bit node
or chunk, so it is at most 63, and only the low six bits of a base take a
real add. Beside the popcount, the upper bits of the base and the upper bits
plus one are formed from the node word, and the carry out of the six-bit add
picks one of them:

.. code-block:: text

   low  = base[5:0] + count          7 bits
   next = {low[6] ? base[W-1:6] + 1 : base[W-1:6], low[5:0]}

``W`` is 19 for a child address and 20 for a result index. The count reaches
the six-bit add in carry-save form. None of this adds a cycle to the figures
above.

Scheduler
~~~~~~~~~

Each cycle the scheduler issues one slot. An owed idle slot comes first, then
a forced maintenance slot (see ``CTRL.MAINT_SHARE``), then the oldest waiting
lookup, then a waiting maintenance slot, otherwise idle. A request accepted
while the input FIFO is empty counts as waiting in its own cycle. If it wins
the slot it is admitted from the port and never enters the FIFO, so the input
FIFO and scheduler take one cycle in the table above. A slot other than
idle needs a reorder credit (128 in all, one returned per retired entry) and
takes the next 7-bit sequence number, which is its reorder index. The ECMP
hash is computed here and travels in ``admit_t``.

A recirculation that needs an idle slot makes the merge pulse ``bubble_o``
(see Recirculation), and the scheduler then owes one idle slot. The slot from
S0 displaced by the recirculation waits in the merge FIFO, and an idle slot
that reaches the merge lets it catch up, because the merge drops the idle
slot instead of queueing it. The queue depths and the envelope within which
no request stalls are given in the interface specification.

Recirculation
~~~~~~~~~~~~~

At S10 exit a lookup or walk with ``pass2 = 0``, family IPv6 and a next node
other than ``FmtNone`` is sent back with ``pass2 = 1``, carrying its
sequence number, key, next node, best match and parity flag. The S10 output
register is its only queue: it takes S1 in the next cycle, ahead of any slot
from S0, which then waits in the merge FIFO. It re-enters at S1, where depths
11 to 20 sit in the same stage memories as depths 1 to 10. It reaches the
result stage once, at the end of pass 2. It keeps its reorder entry, so a
full reorder buffer never blocks it.

Every idle slot that reaches the merge in a cycle without a recirculation
pops one slot from a merge FIFO that holds one, whether the scheduler owed it
or issued it for want of work. The merge therefore counts the idle slots on
their way from the scheduler. In a cycle with a recirculation the FIFO will
hold its count plus one when S0 delivers a slot, and its count when S0
delivers an idle slot, which the recirculation takes. The merge raises
``bubble_o`` in that cycle when this number is larger than the idle slots on
their way, which are:

* the scheduler's output slot of this cycle (``issue_idle_i``, the kind of
  ``pnj_sched``'s ``slot_o``) and of the four cycles before, held in a
  history register, which cover the VRF table's two cycles and the root
  stage's three,
* the slot owed in the cycle before, from a register of ``bubble_o``. The
  scheduler registers ``bubble_o``, issues the idle slot in the next cycle and
  shows it on ``slot_o`` in the cycle after that, so the slot is counted by
  this register in the first cycle after ``bubble_o`` and by the history
  from the second.

Reset sets the history to idle and the register of ``bubble_o`` to 0, which
is the state of the empty pipeline. A fifth bit of the history, the slot
issued six cycles before, is checked against the kind of the slot that S0
delivers, and the merge FIFO's count is checked against the idle slots on
their way, S0's idle slot included.

The FIFO thus never holds more slots than the idle slots on their way to it,
at most seven, and the merge FIFO of eight entries cannot overflow, inside
the envelope or out of it. A recirculation that fills an idle position with
the FIFO empty owes nothing. An idle slot counted for one recirculation can be
taken by a later one, which then finds the FIFO's count above the idle slots
left and owes one itself.

Trie
----

Geometry
~~~~~~~~

Let ``abit(k)`` be bit ``k`` of the address counted from its most significant
bit (``addr[31-k]`` for IPv4, ``addr[127-k]`` for IPv6). Depth 0 is the root
in S0 and uses ``abit(0..7)``. Depth ``d >= 1`` starts at offset
``off(d) = 8 + 6(d-1)``, holds prefixes of lengths ``off(d)`` to
``off(d)+5``, and indexes its children with the 6-bit chunk
``abit(off(d) .. off(d)+5)``, the first bit being the chunk's most
significant. Depth ``d`` sits in stage ``d`` for ``d <= 10`` and in stage
``d - 10`` for ``d >= 11``.

========== ============ =================== ===================================
Family     Depths       Stages              Prefix lengths
========== ============ =================== ===================================
IPv4       0 to 5       S0 to S5            /1 to /32 (depth 5 holds only /32)
IPv6       0 to 10      S0 to S10, pass 1   /1 to /67
IPv6       11 to 20     S1 to S10, pass 2   /68 to /127
========== ============ =================== ===================================

The /0 route lives in the VRF entry. A prefix of length ``l`` within a stride
(``l`` from 0 to 5, or 1 to 7 in the root) with value ``v``, the top ``l``
bits of the chunk, has heap index ``h = (1 << l) + v``.

Node formats
~~~~~~~~~~~~

Every allocatable word is stored as ``{parity, free_mark, data}``, with the
data in the low bits, so a stored word is two bits wider than its format. The
free mark is 0 in every word written by a build and 1 only in the boundary
words of a free block (see `Allocator`_).

Root node, 999 bits, in the S0 root pool:

=================== ========== ==============================================
Field               Bits       Content
=================== ========== ==============================================
child_map           998:743    bit ``p`` set when position ``p`` has a child
compact_map         742:487    bit ``p`` set when that child is compact
internal_map        486:232    bit ``h-1`` for heap index ``h`` (2 to 255);
                               bit 0 unused
wide_base[3]        231:213    wide-child base of chunk 3
wide_base[2]        212:194
wide_base[1]        193:175
wide_base[0]        174:156
compact_base[3]     155:137    compact-child base of chunk 3
compact_base[2]     136:118
compact_base[1]     117:99
compact_base[0]     98:80
result_base[3]      79:60      result index base of chunk 3
result_base[2]      59:40
result_base[1]      39:20
result_base[0]      19:0
=================== ========== ==============================================

Positions ``p`` of the child maps run from 0 to 255, chunk ``c = p >> 6``.
Heap index ``h`` belongs to chunk ``(h-1) >> 6``. Each chunk has its own
arrays, so no root array holds more than 64 entries. Chunk 0 holds heap
indices 2 to 64 (63 results) and chunk 3 holds 193 to 255 (63 results).
Chunks 1 and 2 hold 64 each.

Wide node, 251 bits, in the wide RAM of S1 to S10:

=================== ========== ==============================================
Field               Bits       Content
=================== ========== ==============================================
compact_form        250        0 (see below)
vacant_compact      249        vacant positions hold words of the compact
                               array (1) or of the wide array (0)
child_map           248:185    bit ``p`` set when chunk value ``p`` has a child
compact_map         184:121    bit ``p`` set when that child is compact, or
                               when ``p`` is vacant
internal_map        120:58     bit ``h-1`` for heap index ``h`` (1 to 63)
wide_base           57:39      address of the wide-child array, next stage
compact_base        38:20      address of the compact-child array, next stage
result_base         19:0       result index of the first result
=================== ========== ==============================================

Compact words are 49 bits, in the compact RAM of S1 to S10, with the kind in
bits 48:47 (0 leaf, 1 chain, 2 tail).

Leaf, two prefixes within the stride and no children:

=========== ======= ==========================================
Field       Bits    Content
=========== ======= ==========================================
kind        48:47   0
pos0        46:41   heap index of the first prefix, 0 none
result0     40:26   its result
pos1        25:20   heap index of the second prefix, 0 none
result1     19:5    its result
pad         4:0     0
=========== ======= ==========================================

Chain, one child and at most one prefix within the stride:

============= ======= ==================================================
Field         Bits    Content
============= ======= ==================================================
kind          48:47   1
child_pos     46:41   chunk value of the only child
child_compact 40      child is in the next stage's compact RAM
child_ptr     39:21   child address in the next stage
pos           20:15   heap index of the prefix, 0 none
result        14:0    its result
============= ======= ==================================================

Tail, the only prefix of its subtree:

=========== ======= ==================================================
Field       Bits    Content
=========== ======= ==================================================
kind        48:47   2
tail_len    46:42   bits of the prefix past the node's offset, 0 to 24
tail_bits   41:18   those bits, most significant first, from bit 41
result      17:3    its result
pad         2:0     0
=========== ======= ==================================================

A tail matches when ``abit(off .. off+tail_len-1)`` equals
``tail_bits[23 -: tail_len]``, with match length ``off + tail_len``. A tail
may reach past bit 67, so an IPv6 lookup can end in pass 1 on a prefix longer
than /67. A tail ends the walk.

A word of the wide RAM with ``compact_form`` set is a compact form: bits
48:0 hold a compact word (leaf, chain or tail) and bits 249:49 are 0. Only a
route delete run in place writes one (see `Route delete`_). A stage decodes
it exactly as the same word read from its compact RAM, while the parent's
maps count it as a wide child.

Addressing
~~~~~~~~~~

In a wide node a child at position ``p`` is compact when
``compact_map[p]`` is set. A position with ``child_map[p]`` clear and
``compact_map[p]`` set is vacant. It has no child, so a lookup ends its walk
there, but it keeps a word in the array that ``vacant_compact`` names, and
that word counts in the index of every child above it in that array. With
``v = ~child_map & compact_map``, ``k = vacant_compact`` and
``below = (1<<p)-1``, a compact child is at
``compact_base + popcount(((child_map & compact_map) | (k ? v : 0)) & below)``
in the next stage's compact RAM, and a wide child at
``wide_base + popcount(((child_map & ~compact_map) | (k ? 0 : v)) & below)``
in its wide RAM. The root never has a vacant position. The trie updater
writes none yet: every wide word that it writes has ``compact_map`` within
``child_map`` and ``vacant_compact`` 0, so the lookups of S1 to S10 decode
vacant positions that no update makes (see the design review, Proposed
change: vacant positions). The prefix with heap index ``h`` has result index
``result_base + popcount(internal_map & ((1<<(h-1))-1))``. In the root the
counts run only over the bits of chunk ``c`` below the position, from the
chunk's own bases.

The next stage of S10 in pass 1 is S1 in pass 2. Depth-5 IPv4 nodes and
depth-20 nodes have no children.

A stage passes on the best match so far (``best_t``: length and either an
inline result or a result index) and the next node. The longest matching
prefix of a node wins over the best match from above.

Canonical shape
~~~~~~~~~~~~~~~

For a node at depth ``d >= 1`` let ``P`` be the prefixes of its subtree of
length at least ``off(d)``, ``I`` those inside its stride and ``C`` the child
positions that hold prefixes:

============================================ ================
Condition                                    Format
============================================ ================
``P`` empty                                  no node
``|P| = 1`` and length - ``off(d)`` <= 24    tail
``|C| = 0`` and ``|I| = 2``                  leaf
``|C| = 1`` and ``|I| <= 1``                 chain
otherwise                                    wide
============================================ ================

A VRF and family with any prefix of length 1 or more has a root word. Every
update leaves the nodes it rebuilds in canonical shape, except a route delete
run in the in-place form (see `Route delete`_) and a wide node whose children
a trim cuts (see `Trims`_). These leave words that hold fewer prefixes than
their format needs, compact forms in wide slots, and the empty leaf, a leaf word with both heap indices 0
(the all-zero compact word), which holds nothing.

Result, VRF, group and member words
-----------------------------------

A result is 15 bits: ``ecmp`` in bit 14, then the next-hop index in 13:0, or
the group in 9:0.

The result RAM holds two results per word: result index ``i`` is in word
``i >> 1``, even indices in bits 14:0 and odd in 29:15. The free mark is bit
30. Arrays start at an even index.

Inserting or removing a result shifts the array by half a word, so a result
RAM write from the write-data FIFO takes each half of the new word from a
selectable source. The FIFO entry is:

=========== ======= =========================================================
Field       Bits    Content
=========== ======= =========================================================
odd_src     36:34   source of bits 29:15
even_src    33:31   source of bits 14:0
free_mark   30      free mark of the new word
data        29:0    new results
=========== ======= =========================================================

======= ===============================================
Source  Half written
======= ===============================================
0       the matching half of ``data``
1       even half of the newest copy word
2       odd half of the newest copy word
3       even half of the second newest copy word
4       odd half of the second newest copy word
======= ===============================================

The free mark is at the same bit in the entry as in the stored word, so the
allocator's tag writes use sources 0 and 0 and keep the layout of every
other memory. Build writes give a free mark of 0. A plain copy uses
``WsrcCopyLast`` or ``WsrcCopyPrev`` as in the node RAMs and carries the free
mark and parity state of the word it copies. A word with either half taken
from a copy word with bad parity is written with bad parity. Lookups ignore
the free mark. The FIFO is 16 entries deep, because every word of a shifted
copy from the change on passes through it.

A shifted copy keeps the new array at the bank parity of the old one and takes
two slots per old word, because a word that takes halves of two old words
needs both of them in the copy register (see `Copy register`_). Every second
slot carries no copy read of the result RAM, so that the newest copy word has
been filled when the next write takes it. An insert runs upward: slot ``2t``
reads old word ``t``, if there is one, and writes new word ``t - 1``. New
words below the inserted result are plain copies of the newest copy word. From
the inserted result on, new word ``k`` takes the inserted result from ``data``
and its other halves from old words ``k - 1`` and ``k``, the second newest and
newest copy words (old word ``k - 1`` is the newest when the old array ends
before word ``k``). A removal runs downward, because its new word ``k`` needs
old words ``k`` and ``k + 1``. Slot ``2t`` reads old word ``m - t``, with
``m`` the top old word, and writes new word ``m - t + 1`` if the new array has
that word. From the top down to the removed result, new word ``k`` takes its
halves from old words ``k`` and ``k + 1``, the newest and second newest copy
words, and the words below are plain copies of the newest. A half past the end
of the new array is written as 0 from ``data``. A shifted copy takes
``2w + 1`` slots, with ``w`` the words of the longer of the two arrays, and the
odd slots carry nothing for the result RAM. No updater copies result arrays.
While it plans, the trie updater reads every word of the old result array back
(one read per word, returned to the updater), and the build writes the new
array from the FIFO (see `Slot cost of a route update`_).

VRF entry, 32 bits, at index ``{vrf, family}``:

=============== ======= ===================================================
Field           Bits    Content
=============== ======= ===================================================
root_valid      31      a root word exists
root_ptr        30:17   root pool address
default_valid   16      the /0 route exists
default_result  15:1    its result
pad             0       0
=============== ======= ===================================================

ECMP group word, 23 bits: ``valid`` 22, ``count`` 21:15 (1 to 64), member
``base`` 14:0. ``valid = 0`` is an empty group. Member ``i`` of a group is at
member index ``base + i``, word ``(base + i) >> 1``, even in bits 13:0 and odd
in 27:14. Member blocks start at an even index.

Host table
----------

Each of the two ways is a RAM of 5,120 buckets of two entries. An entry is
157 bits: ``valid`` 156, ``family`` 155, ``vrf`` 154:143, ``address``
142:15 and ``result`` 14:0. Entry 0 of a bucket is in bits 156:0 and entry 1
in 313:157. An eight-entry stash in flops is compared in parallel, and each
stash entry carries its own parity bit.

The bucket of way ``w`` is ``(crc_w * 5120) >> 16``, where ``crc_w`` is a
CRC-16 without reflection or final XOR, initial value 0xFFFF, over the 19
bytes ``{4'b0, vrf[11:8]}``, ``vrf[7:0]``, ``{7'b0, family}`` and the 16
address bytes, most significant first. Way 0 uses polynomial 0x1021 and way 1
polynomial 0x8BB7. The upper 96 address bits of an IPv4 key are taken as 0,
both in the hash and in the compare, and IPv4 entries hold them as 0.

Lookup
~~~~~~

A lookup compares VRF, family and address with both entries of its two
buckets and with every stash entry, and a hit gives the entry's result. A key
held in two places during a move has the same result in both, so the order in
which hits are taken (way 0, way 1, stash) makes no difference. The unit is a
fixed pipeline on ``admit_t``:

===== ==================================================================
Cycle Step
===== ==================================================================
0     both CRCs of the key, decode of the maintenance operation
1     bucket indices (the multiply), write word taken from its FIFO
2     RAM access, stash compare, stash write
3     bucket compare, return registered
4     bucket and stash results joined
===== ==================================================================

Every slot other than idle gives one result on ``host_valid_o`` five cycles
after its admission, a maintenance slot with hit 0. A return leaves ``ret_o``
four cycles after admission. A bucket read with bad parity holds no entry for
the lookup, and a stash entry with bad parity never matches. Either sets the
result's ``perr``. Every lookup reads the whole stash, so a bad stash entry
marks every lookup until it is rewritten. ``perr_o`` carries one event per way
(memory ids 25 and 26), and way 0 reports its bucket ahead of the stash, so a
lookup counts at most once per memory.

Maintenance slots
~~~~~~~~~~~~~~~~~

Memory ids 25 (way 0) and 26 (way 1) address the buckets from 0. The stash
takes the way 0 addresses just past the buckets, one entry per address
(5,120 to 5,127, or 256 to 263 in the reduced configuration). A write pops the
write-data FIFO of its way (four words of 314 bits) and writes the whole
bucket, or for the stash the entry in bits 156:0 of the word. A read of a
bucket returns the bucket word. A read of a stash address returns a status
word, for which the stash is compared with the slot's key:

========= ========= ======================================================
Field     Bits      Content
========= ========= ======================================================
bad       180:173   bit ``i`` set when stash entry ``i`` has bad parity
match     172:165   entry ``i`` is valid, has good parity and holds the key
valid     164:157   valid bit of entry ``i`` as stored
entry     156:0     the entry at the address read
========= ========= ======================================================

The return has ``perr`` set when any stash entry has bad parity. A slot may
read one way and write the other, but never reads and writes way 0 (stash
included) together. Walk slots are not host lookups and give hit 0 and no
return.

After reset the unit clears its write word registers in one cycle, then
writes an empty bucket to both ways per cycle and clears the stash.
``sweep_done_o`` rises 5,121 cycles after reset (257 in the reduced
configuration).

Updates
~~~~~~~

``pnj_update_host`` runs host add and delete as a requester of
``pnj_update_slots``. Every command starts with three reads: the key's bucket
in way 0, its bucket in way 1 and the stash, whose status word tells whether
the key is there and which entries are free. The key is then replaced in
place, deleted by writing its entry as 0 (NOT_FOUND when absent), or added to
the first free entry of its two buckets, way 0 first. Each of these is one
write, which is the commit.

With both buckets full the add searches breadth first for a bucket with a free
entry, up to four levels deep. Level one holds the other buckets of the four
entries just read. Each later level holds the other buckets of the two entries
of every bucket read on the level above, so the levels have 4, 8, 16 and 32
candidates, 60 in all. A candidate is numbered ``c``: one of level one is the
other bucket of entry ``c % 2`` of home way ``c / 2``, and the children of
candidate ``p`` are ``4 + 2p`` and ``5 + 2p``. A candidate equal to a home
bucket or to a bucket already read is skipped together with its children,
because everything below it has already been searched at the same or a
smaller depth.

The words of the candidates are not kept. When a word returns, the CRCs of
both its entries in the other way are taken at once and kept for its two
children, 16 bits each. The command key is hashed by CRC units of its own. Candidates then leave a three-stage pipeline one per
cycle: the CRC of the candidate taken from that store, the bucket index (the
multiply), and the compare with the buckets already read. Each read is issued
as soon as its parent's word has returned, so the reads of a level run back to
back and several are in flight at once. The first candidate in this order
whose bucket has a free entry ends the search. It is also the shallowest, so
the path it closes has the fewest moves and never passes through one bucket
twice.

The buckets between the homes and the free bucket (up to three) are then read
again, top level first, so that the updater keeps only six words in flops:
the two homes, these three and the free bucket. The host updater is the only
writer of the host table and commands run one at a time, so the second read
returns the word that the search saw. The path is traced from the free end,
one move a cycle. The writes run from the free end as well. The entry above
moves into the free entry, the entry above that into the place just left, and
the new key goes into its own home bucket last, which is the commit. Each
write copies a key before the next write erases it, so every key on the path
is found by every lookup at every cycle. Without a path the key goes into the
lowest free stash entry, and with the stash full the command completes
TABLE_FULL with nothing written.

No write is issued before every read has returned, the second reads of the
path included. A read with bad parity makes the command complete PARITY with
nothing written, with the memory id of the first such read in ``detail``.

============================= ===========================================
Item                          Worst case
============================= ===========================================
probe reads                   3
search reads                  60
second reads of the path      3
writes                        5 (four moves and the commit)
slots of one command          71
cycles from acceptance to     ``86 + 5R`` for ``R`` up to 12, and
completion                    ``74 + 6R`` above
============================= ===========================================

Here ``R`` is the number of cycles from a read leaving the updater to its
return, and every slot is taken in the cycle it is offered. A level of the
search then starts ``R + 4`` cycles after the first read of the level above,
so up to ``R = 12`` the 60 reads run almost without a gap. ``R`` is 6 in the
unit testbench, which measured 116 cycles. At the top level a maintenance
slot may wait behind lookups, and every wait adds to the figure.

Four levels are used because three were too few in a model of the table:
with random keys the first TABLE_FULL came between 16,258 and 16,547 keys
over ten seeds, against the 16,384 required. With four levels the model held
more than 17,100 keys in every seed, and the unit testbench at full size more
than 17,000 (see the measured figures).

ACL
---

Classifier
~~~~~~~~~~

Addresses are classified as 128-bit values, IPv4 mapped into
``::ffff:0:0/96``. Each address and port field is searched by binary search
on ranges, as in "Data plane algorithms in routers" (binary search on
ranges), over up to 511 sorted boundaries. A value belongs to the class stored with the largest boundary at
or below it, or to the field's base class when there is none. The boundary of
rank ``r`` (1 to 511) is stored in level ``8 - ctz(r)`` at index
``r >> (ctz(r) + 1)``, which turns the sorted array into a nine-level search
tree with one RAM per level. Unused ranks hold a word with ``unused`` set,
which compares above every value. A 128-bit compare takes two cycles.

Boundary word:

=========== ============= ============== =====================================
Field       Address bits  Port bits      Content
=========== ============= ============== =====================================
unused      148           36             rank not in use
refcount    147:137       35:25          rule edges that use this boundary
class       136:128       24:16          class of the interval starting here
value       127:0         15:0           boundary value
=========== ============= ============== =====================================

Protocol and DSCP map through direct tables (256 and 64 entries, 9-bit class)
to a class, one class per value in the default configuration. Maintenance
slots write these tables but never read them, and the classifier has no
maintenance read path for them.

Matcher
~~~~~~~

Each field has a class-vector RAM of 1,024-bit words, bit ``r`` set when rule
``r`` matches the class. The six vectors are ANDed with the rule-valid
vector in flops, and a pipelined encoder picks the lowest set bit. The action
RAM holds the 8-bit action of each rule. Like the protocol and DSCP tables, it
is written by maintenance slots and never read by them.

A class-vector RAM is written only from its copy register (see `Copy
register`_) and by the sweep, and has no write-data FIFO.

Rule write and delete
~~~~~~~~~~~~~~~~~~~~~

``pnj_update_acl`` runs ACL commands as requester 4 of ``pnj_update_slots``.
Per address and port field it keeps the number of boundaries in use, a
512-bit map of the classes in use and a 512-bit map of the classes that lie
inside the range of the rule being written. A free class is found by a search
over the map, 64 classes per step. Reads are issued up to 32 ahead of their
returns, which wait in a 32-entry buffer that keeps the boundary word, or the
rule's bit of a class vector, of each return. A read takes 27 cycles from the
updater's slot register through the slot issuer, the scheduler and the ACL
back to the updater's buffer, so a step that streams reads, or writes made
from the returns of its reads, issues one slot a cycle whenever the slot
issuer grants one. A command completes, and the updater takes the next one,
only once every read it issued has returned, so that no return of one command
is taken by the next. No class vector comes back to the updater whole. The class
copy and the column pass are done at the class-vector RAM by its copy
register, which saves a buffer of 1,024-bit words in the updater and a deep
write-data FIFO at each class-vector RAM, both of which a stream at one slot a
cycle would need.

A rule's range in a field starts at a boundary on its low end unless that is
0, and ends at a boundary on the value after its high end unless that is the
top of the field. An IPv4 prefix is placed in ``::ffff:0:0/96`` first. The
``refcount`` of a boundary counts the rule edges that lie on it.

A rule write runs these steps:

#. The rule-valid bit is read. A valid rule completes IN_USE.
#. Each address and port field is scanned: the base class vector, every
   boundary word in rank order, and the class vector of each boundary's
   class. The scan finds the rank of each edge of the rule, whether an equal
   boundary exists, and which classes lie inside the range. The protocol and
   DSCP vectors are read after the scan.
#. A read with bad parity completes PARITY, and a field that would need more
   than 511 boundaries completes TABLE_FULL. Nothing has been written.
#. The first write after reset fills the protocol and DSCP tables with one
   class per value.
#. Per field, the edge past the range is placed first and the low end second.
   An existing boundary has its ``refcount`` raised. A new boundary takes a
   free class, the vector of the class it splits is copied into that class,
   the ranks from the top down to the insert rank move up by one, and the new
   word is written last. The copy is a copy read of the split class and,
   once that read has returned with good parity, a write of the newest copy
   word into the new class. Every intermediate state holds one duplicate
   boundary and classifies exactly as before.
#. The column pass gives every class vector in use the rule's bit: set for
   the classes inside the range and clear for the others. For protocol and
   DSCP the bit is set in the class of the rule's value, or in every class
   for any. Each class takes a copy read and a bit write. The pass is one
   stream over the six fields in order, in which the bit write of a class
   follows the copy read of the next class, so that no copy read is the slot
   directly ahead of its own write. The last bit write follows the one before
   it, or, when the stream holds a single class, waits until its read has
   returned. Unused classes of a range field are skipped by a search of the
   map of classes in use, which finds the next class in use in the cycle it
   is needed.
#. The action is written, then the rule-valid bit, which is the commit.

A read with bad parity after step 3 ends the step it is in. A move that ends
early is moved back, the class taken for it is freed, and the edges already
placed are released in reverse order. The column pass issues no further slot
once a return has bad parity, but its bit writes run ahead of its returns, so
it may have written the bad class and some classes after it. A bit write
keeps a bad word bad. After the releases the whole column is cleared as a
delete clears it. The command completes PARITY with the tables as they were.

A rule delete reads the rule-valid bit (NOT_FOUND when it is clear), scans
the four range fields as a write does and reads the protocol and DSCP
vectors. The rule's edges are the ranks where its bit in the class vectors
turns on and off. A parity error in these reads completes PARITY with nothing
written. Otherwise the rule-valid bit is cleared, which is the commit, and
each edge is released. Its boundary is read, and either its ``refcount`` is
lowered, or at 1 the ranks above it move down by one from the bottom up, the
top rank is written unused and the class is freed. The classes on either side
of a released boundary then agree in the bit of every valid rule, so they
merge without a lookup seeing a change. Last, the column is cleared by the
stream of the column pass with the rule's bit clear in every class in use. A
parity error in a release moves back what was moved and ends the releases,
and the column is still cleared after them. A parity error in the column clear
does not end it, because the bit write clears the rule's bit in the bad word
as well and keeps its parity bad. Either way the command completes OK with
``IRQ_STATUS.UPDATE_PARITY`` raised.

No parity error ends a column clear, the second read of the class whose read
failed in the column pass included. A second parity error in a move or a
release of an undo cannot be moved past, so it ends the undo where it stands:

* In the move back of a failed insert, the ranks above the bad word stay one
  rank up. The word below it is then held in two adjacent ranks, which
  classifies as before, and the field counts one boundary more.
* In the move back of a failed release, the released boundary stays out and
  the word just above the bad one is held in two ranks. The released
  boundary's class is freed.
* A bad boundary read in a release leaves that edge and the edges after it in
  place.

A write completes PARITY with the memory id of the first error and skips the
column clear, and a delete completes OK. A release whose move finds the word
above it holding its own class keeps that class in use, because the copy takes
its place. The delete's scan finds its edges at the lower rank of such a pair,
since the rule's bit does not change between the two.

Slot costs, with ``n`` the boundaries of the field before the step:

============================ ==========================================
Step                         Slots
============================ ==========================================
rule-valid read              1
scan of a range field        2n + 1
protocol and DSCP check      320
tables after reset           320, once
new boundary at rank ``k``   2(n - k + 1) + 3
existing boundary            2
column of a range field      2 per class in use
protocol and DSCP column     640
action and commit            2
release, ``refcount`` over 1 2
release of rank ``k``        2(n - k) + 2
delete commit                1
clear of a range field       2 per class in use
protocol and DSCP clear      640
============================ ==========================================

The worst write finds 509 boundaries in each range field and both of the
rule's edges new and below all of them. It costs 4 x (1,019 + 1,021 + 1,023 +
1,024) + 1,283 = 17,631 slots, or 17,311 after the first write. The worst
delete finds 511 boundaries in each field and the rule's edges at ranks 1 and
2. It costs 1 + 4 x 1,023 + 320 + 1 + 4 x 2,040 + 4 x 1,020 + 640 = 17,294
slots, below the write's figure. The unit testbench
of the updater prints the largest counts it meets as a ``FIGURE`` line.

The updater is built as a sequencer (``pnj_update_acl``) with its scan and
class maps (``pnj_update_acl_scan``, ``pnj_update_acl_classes``) and its
request stream (``pnj_update_acl_stream``), split out of what was one module.
The split has not been proven equivalent to that module. The equivalence
checker ended without an answer (Team tools, section Equivalence), and so did
a sequential equivalence check by ABC (``dsec`` on both versions flattened to
AIGER by Yosys, from the all-zero state), stopped after 40 minutes on a shared
machine. Only the tests show the split unchanged.

Next-hop resolver
-----------------

A direct result passes through. An ECMP result reads the group word, picks
member ``(hash * count) >> 16`` and reads its member word. An empty group
gives a route miss. The resolver is the last unit that reads a table, and
every maintenance slot leaving it is reported on ``mretire_o``.

Slots arrive from the retirement register of ``pnj_reorder`` in sequence
order, and every group and member access is made there. A group commit is
therefore seen by exactly the lookups admitted after it, recirculated ones
included, and a member block freed when the commit slot leaves the resolver
is no longer read by any lookup. The unit is a fixed pipeline, with cycle 0
the cycle in which the slot is on ``retire_i``:

===== ==================================================================
Cycle Step
===== ==================================================================
0     decode, group RAM read or write, three times the hash registered
1     member choice on the group word as it leaves the RAM
2     member RAM read or write
3     response, return and retirement registered
===== ==================================================================

The group RAM address is decoded from the retirement register with no
register of its own. The multiply takes the count two bits at a time, with
the registered triple, so that it fits behind the RAM read in one cycle. A
response is valid on ``rsp_valid_o`` and a return or retirement leaves four
cycles after cycle 0. The group write-data FIFO is popped in cycle 0 and the
member FIFO in cycle 2.

Group writes
~~~~~~~~~~~~

``pnj_update_ecmp`` runs an ECMP write as a requester of ``pnj_update_slots``
and shares the allocator with the trie updater. It waits until the allocator
is idle, reads the group word, and once the read has returned with good parity
frees the old member block, if the group was valid, and allocates
``ceil(count/2)`` words. The members are then written in pairs from the
write-data FIFO, member ``2k`` in the even half of word ``k`` and member
``2k+1`` in the odd half, with a 0 odd half after an odd count. The group word
write that follows is the commit, and the old block goes to the deferred-free
queue keyed on it. A count of 0 takes no block and commits an empty word.

A group read with bad parity completes PARITY and a refused allocation
completes NO_MEMORY. Both come before the first write, and the command then
aborts its allocator command, so the group, the member RAM and the lists are
left as they were.

Maintenance slots
-----------------

A maintenance slot carries one ``maint_op_t``: at most one read and one write,
each naming a memory and a word address (bank = address bit 0), or
``walk = 1``.

=========== ======= =========================================================
Field       Bits    Content
=========== ======= =========================================================
mtag        68:58   requester in bits 68:66, its counter below
walk        57      follow ``key`` as a lookup and return every word read
rd_en       56      read
rd_copy     55      the read also loads the copy register
rd_mem      54:48   memory id of the read
rd_addr     47:29   word address of the read, or in a bit write the bit
                    (38:29) and its new value (39)
wr_en       28      write
wr_mem      27:21   memory id of the write
wr_addr     20:2    word address of the write
wr_src      1:0     0 FIFO, 1 newest copy word, 2 second newest copy word
                    (see `Copy register`_), 3 bit write
=========== ======= =========================================================

A walk follows its key exactly as a lookup does, recirculation
included, and every memory it reads returns the word. A unit acts only on
ops that name its own memories. A two-bank memory reads one bank and writes
the other in the same slot, and never reads and writes one bank in a slot.
``rd_copy`` and the copy sources of ``wr_src`` are used only on the node RAMs
of S1 to S10, on the result RAM and on the ACL class-vector RAMs. A read of
any other memory has ``rd_copy = 0`` and a write to it has ``wr_src = 0``. A
bit write carries no read (``rd_en = 0``), and only the ACL class-vector RAMs
take it.

Write data
~~~~~~~~~~

Write data does not travel with the slot. The update engine pushes it onto
the broadcast write-data bus when it issues the slot, into the FIFO of the
named memory, and the write slot pops that FIFO as it passes the memory. A
write of a copy word (``wr_src`` 1 to 3) takes no FIFO entry. Slots reach
every memory in issue order, so data and slot pair up without the engine
knowing when the slot arrives. The engine holds one credit per FIFO entry,
and a credit comes back when its write slot has passed the memory. FIFOs are
four entries deep except those below, whose memories take streams of writes:

============================== ===== ==========================================
Memory                         Depth Stream
============================== ===== ==========================================
result RAM                     16    every word of a shifted copy
ACL boundary level 8, each     12    every second slot of the writes that end
field                                an ACL boundary move, with a credit back 22
                                     cycles after issue
ACL boundary level 7, each     6     every fourth slot of those writes, with a
field                                credit back 20 cycles after issue
ACL protocol and DSCP tables   32    every slot of the table fill of the first
                                     ACL write after reset, with a credit back
                                     23 cycles after issue
============================== ===== ==========================================

The ACL class-vector RAMs have no FIFO and take no FIFO write.

Copy register
~~~~~~~~~~~~~

Each stage and the result stage hold the words of their two latest copy
reads (``rd_copy = 1``), with their parity state. Copy reads are counted in
slot order and only where they read: a lookup, a walk, another requester's
slot or a read without ``rd_copy`` leaves the register as it is. The two
RAMs of a stage share its register. ``WsrcCopyLast`` writes the newest copy
word and ``WsrcCopyPrev`` the second newest, and a word read with bad parity
is written back with bad parity.

A word read leaves the RAM late in the cycle after its read slot passed it,
too late to cross the macro field again to the write inputs in that cycle. The
register therefore shifts when a copy read passes the RAM, and the word is put
in its place at the end of the following cycle: the second newest place when
another copy read passes the RAM in that cycle, and the newest otherwise. A
copy write takes its word from the register only, never from the RAM outputs.
Two rules follow, which the updater keeps and the stage checks with
assertions:

* A write never takes the newest copy word while that word's read is the slot
  directly ahead of it. The second newest word is always in place.
* A copy write writes the memory that its copy word was read from.

The updater keeps the first rule within its own slots. They reach the stage
in issue order, and anything that the scheduler places between them only
moves a read further ahead of its write, so the updater takes the newest copy
word only when its own slot ahead carries no copy read of that stage.

An array copy keeps the new array at the bank parity of the old one. Slot
``t`` of a copy into an ``n``-word array, counted from 0, reads the source of
new word ``w(t)`` for ``t < n`` and writes new word ``w(t - 2)`` for
``t >= 2``, so every copy write takes the word read two slots before, the
second newest copy word, or the newest when the slot between reads nothing.
The inserted word of an insert is written from the FIFO at its place in the
order, and its slot reads nothing. A removed word is not read. A copy
therefore takes exactly ``n + 2`` slots, and the last two carry only their
writes. A slot left with neither a read nor a write (the inserted word's slot
among the first two, or slot 1 of a one-word copy) is still issued, empty, so
that the spacing holds.

The order ``w(t)`` keeps the read and the write of each slot in different
banks. A plain word is read from the bank that it is written to, so the banks
of two slots two apart must differ, whereas a shifted word changes bank and
keeps an ascending order. Let ``L`` be the number of new words ahead of the
first shifted one: the rank of a removed entry, the rank of an inserted entry
plus one, or ``n`` for a copy with neither. With ``u = t``, or
``u = n - 1 - t`` when ``L mod 4 = 3`` (the copy then runs downward),
``w(t) = u`` for ``u >= L`` and otherwise:

=========== ==================================================
``L mod 4`` ``w(t)`` for ``u < L``
=========== ==================================================
0           ``u`` with bit 0 inverted when bit 1 of ``u`` is 0
2           ``u`` with bit 0 inverted when bit 1 of ``u`` is 1
1 or 3      ``u`` with bits 1 and 0 exchanged
=========== ==================================================

An array that gains its first entry has nothing to copy and is written from
the FIFO, one slot for its one word, and an array that loses its last entry is
dropped without a slot.

The order holds for every array of 1 to 65 words, every rank and every bank
of a one-word block, and the unit testbench of the trie updater checks each
of these cases. As an example, an insert at rank 2 of an 8-word array has
``n = 9`` and ``L = 3`` and runs downward. It reads old words 7 to 0, skips
the slot of the inserted word and writes new words 8 to 3, 1, 2 and 0, in
11 slots.

Neither a walk nor a recirculated lookup reads with ``rd_copy`` set, so
neither disturbs a copy, and the copies of one command run one after another.
A copied word with bad parity is written with its parity still bad. The
read's return carries the error to the updater, which then does not commit.
The command completes PARITY with the tables unchanged, and its new blocks,
the one holding the bad word included, go back to their lists (see `Commit and
deferred free`_).

Each ACL class-vector RAM keeps the words of its last two copy reads, with
their classes and parity state, and is written only from them.
``WsrcCopyLast`` writes the newest. A bit write writes the word of the latest
copy read of its own class, with the bit named in ``rd_addr`` set to the value
given there. A bad word stays bad in both. The RAM takes no ``WsrcCopyPrev``.
The word to write is built in a register in the cycle before the write slot
reaches the RAM, because a word read leaves the RAM late in its cycle, and the
write data must still pass the parity tree of the RAM wrapper before the
macros. A word read leaves the RAM in the cycle after its read slot passes it
and is held in a copy register from the end of that cycle. Two rules follow,
which the updater keeps and the RAM checks with assertions:

* The copy read that a write takes its word from must not be the slot
  directly ahead of the write.
* For a bit write, that read must be one of the two latest copy reads of the
  RAM ahead of the write.

Returns
~~~~~~~

Every unit with RAMs has one registered ``mret_t`` output, valid for one
cycle per maintenance read or walk read, with the tag, memory, address,
parity state, pass, node format and the word. Requesters pick their returns
by the requester field of the tag: 0 trie updater, 1 ECMP updater, 2
allocator, 3 host updater, 4 ACL updater. The 8-bit counter wraps only after
256 slots of one requester, more than the pipeline holds, so the commit tag
that keys a deferred free is never matched by an older slot.

Commit and deferred free
~~~~~~~~~~~~~~~~~~~~~~~~

An update builds every new node, child array and result array in freshly
allocated blocks, then waits until every read it issued has returned, and
commits only if none met bad parity. The commit is one in-place write of the
word above the new blocks: a node word, a root word, a VRF entry, a group word
or a rule-valid bit. A change that fits one word (a result replaced, a
default) is its own commit. Nothing reachable is written except by the commit.
A route delete that moves its result array back commits a second time, after
the first commit has retired (see `Reserve and move`_).

Blocks unlinked by the commit go to the deferred-free queue (64 entries),
tagged with the commit slot's tag. They are released when that slot leaves the
next-hop resolver. By then every older slot, recirculated lookups included,
has retired, because the reorder buffer retires in sequence order. An update
that fails returns its blocks to their lists at once and drops its frees.

Update engine
-------------

``pnj_update_decode`` checks a command beat by beat and hands valid ones to
the updater for its kind. Commands are executed one at a time, because each
walks the table the previous one left. A route update runs in five steps:

#. Walk: one walk slot per pass along the prefix, returning the VRF entry and
   every node on the path.
#. Plan: the new canonical shape of the path and the blocks it needs, which
   are requested from the allocator before the first build write.
#. Build: array copies in the order given under `Copy register`_ and new
   words, bottom up, in the new blocks.
#. Barrier and commit: the commit once every read has returned with good
   parity.
#. Free: the unlinked blocks go to the deferred-free queue.

The walk return is registered with its kind and depth before the updater
tests whether the walk goes on, so the walk ends one cycle after its last
word returns. That test uses the key chunk of the depth expected next, which
is known before the word arrives.

Only one node on the path changes format in an add (the deepest existing one,
``Nk``). The nodes below it are new and those above it change only pointers.
When ``Nk`` moves between the compact and wide arrays of its parent, both of
the parent's arrays are copied and the parent's word is the commit.
Otherwise the copy is confined to ``Nk``'s own arrays and ``Nk``'s word is
the commit. Deletes are the mirror image, with the highest node whose subtree
keeps a single prefix collapsing to a tail.

Route delete
~~~~~~~~~~~~

A route delete runs in canonical shape first. A parity error met by its reads
completes it PARITY as for any command. When one of its allocations is
refused, its blocks go back as for any failed command (see `Commit and
deferred free`_), and it runs once more, from the walk, in the in-place form,
which allocates nothing in a wide or compact RAM and never makes an array
longer:

* A wide node that holds the prefix and stays wide keeps its word and
  format. The prefix's bit of ``internal_map`` is cleared, with a new array of
  the other results, or ``result_base`` 0 when none is left. A wide node left
  so with no result and no child below a chain is the exception, and goes as
  a compact node would.
* A node in a wide slot whose shape after the delete is a tail, leaf or chain
  keeps its slot and takes that shape as a compact form (see `Node formats`_),
  with its results inline. Its old result array is released.
* A compact node or compact form that holds the prefix is planned as in
  canonical shape, and the steps go up as they would, raising a tail or
  removing a node left with nothing, through compact parents (chains) and
  through nodes in wide slots that take a compact shape or are left with
  nothing. They stop below a node that stays wide, or the root. The node
  where they stop, the stop node ``S``, is rewritten in place and is the
  commit: as its canonical word when it keeps a prefix, as the compact form of
  that word when it lies in a wide slot, or as the empty leaf (a compact form
  of it in a wide slot) when it holds nothing. An emptied wide node keeps its
  wide format. The words below ``S`` are released. When ``S`` becomes a
  chain, its child keeps its word, and the rest of the child's array is
  released as the runs below and above it.

A prefix held in the root, and the default, never take this form, because
their canonical deletes allocate only in the result RAM, where a delete is
always served (see `Reserve and move`_). A node that becomes a compact form
allocates nothing, and a wide node that stays wide allocates only its new
result array. A request refused in the in-place form cannot occur
while the gap holds the result RAM's reserve. Should it occur, the delete
completes NO_MEMORY, and an assertion of the trie updater flags it.

Lookups through the words left give the answers of the canonical table. The
empty leaf matches nothing, and ``pos`` 0 never matches, so a leaf or chain
matches only what it still holds. A compact form answers as the same word in
the parent's compact array would, so a lookup ends in pass 1 wherever the
canonical shape has a tail. A wide node may be left with no result and no
child. A lookup that reaches the empty leaf below depth 10 still
recirculates.

The plan inspects only the words of the walk, the words read by a trim
(below) and the one sibling that a step reads when its node is left with no
prefix and a single child off the path, from whichever array holds it, to see
whether that child is a tail (or a compact form of one) that rises. Every other child counts as a real node. Later updates
take the words of the walk by what they hold:

* An add into the empty leaf, or into a one-prefix leaf, rewrites it in place
  as a tail, leaf or chain, and a resulting tail rises as after any change of
  a compact child.
* When new nodes are added below a node that holds no prefix and no child
  (the empty leaf or an emptied wide node), the step up from the new spine
  carries the spine's top word, so that node takes the tail itself when it
  fits.
* When the sibling read finds the empty leaf (the all-zero compact word) and
  the node holds no prefix, the node is removed as if the empty leaf were
  absent. An emptied wide node, or a chain above the empty leaf, counts as a
  node.

Trims
~~~~~

A word holds nothing when it is the all-zero compact word, a compact form of
it, or a wide word with ``compact_form``, ``child_map`` and ``internal_map``
all 0, which then has all three bases 0. Such a word at the end of its parent's array is cut off the array
instead of being kept. The parent ``P`` is a wide node or a root chunk, and a
trim never reads past the array of ``P``'s chunk. The positions cut are
cleared in ``child_map`` (and ``compact_map`` for compact children), the
array's base is written 0 when nothing is left of it, and the words from the
first one cut to the end of the old array are released as one block. No
other child moves, because every count runs over lower positions only.

A trim reads the words of the array from its top down, past the step's own
child, to the first word that holds something, which decides the trim. The
first read goes alone and up to 16 follow once it has found an empty word.
Returns after the deciding word are ignored, but every read counts in the
command's slots, and there are at most 63. A word read with bad parity
counts as holding something. Its error raises ``IRQ_STATUS.UPDATE_PARITY`` and
fails the delete only when the delete then copies the word.

A canonical delete that takes the top child out of an array of a wide node
that stays wide, or of a root chunk, runs this scan over the array's other
words. When the word below the child holds something, the array is copied
without the child as before. Otherwise nothing is copied or allocated for
that array: ``P``'s word is rewritten with the child and the run of empty
words below it cut, and the block keeps its place.

In the in-place form a trim follows whenever the stop node is left holding
nothing, the empty leaf or a wide node with neither result nor child. Its
scan goes from the top of ``P``'s array down to the first word that holds
something:

* When that word is above ``S``, nothing is trimmed and ``S`` is rewritten
  as above.
* Otherwise ``S``, every word above it and the run of empty words below it
  down to that word are cut, and ``P``'s word, rewritten in place, is the
  commit. When ``P`` is the root and is left with no child in any chunk and
  no prefix, the commit is instead the VRF entry with ``root_valid`` 0 and
  the default kept, and the root word is released.

The deferred frees of an in-place delete go deepest level first: the words
below ``S``, then ``S``'s old result array when ``S`` is a wide node that held
the prefix, then the trimmed block, so that the block can take in a word
released beside it.

Cleanups
~~~~~~~~

The trie updater keeps the keys of route deletes to run again as cleanups,
in a queue of four. A delete that ran in place and completed OK leaves its
key, and so does one that leaves a wide node holding nothing after a trim,
and a cleanup that did either leaves its key again. Each command or cleanup
leaves at most one key and the next command waits for the queue to empty, so
the queue never holds more than one key. A key that finds it full is
dropped.

A cleanup is a delete of the same prefix with no completion. When the deepest
node on its path holds nothing, the cleanup removes that word from its parent
as a delete removes a tail, in canonical shape. When that is refused it runs
in the in-place form, which allocates nothing and only trims the word or
writes its parent as a compact form, so a cleanup never goes back into the
queue for lack of room. A key whose prefix has been added
again, whose path ends in a word that holds something, or whose in-place form
trims and rewrites nothing is dropped, as is one whose reads meet a parity
error.

Cleanups run whenever the queue is not empty, ahead of the next command. The
command port takes no first beat of a command while a key waits, while a
cleanup runs and until the frees of the last cleanup are released, and the
host, ACL and ECMP updaters take no command then either, because a cleanup
shares the allocator. A cleanup starts, as a command does, once the allocator
is idle and every deferred free has been released, after the completion of
the command before it has been transferred. Its slots count in no command,
and ``STATUS.ENGINE_BUSY`` stays set. Reset empties the queue.

Any other word that the in-place form leaves stays until an update reaches it
as above, or a trim removes it from the end of its array, and a later copy of
its parent's array copies it. The nodes that an update rebuilds are therefore
canonical except where they hold such a word, and a wide node left in place
whose canonical shape would take its results inline stays wide when the
result buffer already holds an array built below it. A wide node keeps its
format when a trim cuts its children, and the root keeps its word while its
child map is not empty. The walker in the testbench accepts, in place of the
canonical format, a wide node, a leaf with fewer than two prefixes, a chain
without a prefix of its own and every node above one of these, and counts the
nodes it accepts so.

Slot cost of a route update
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Slots are counted per requester, one op per slot, as ``pnj_update_slots``
issues them:

================================== =======================================
Item                               Slots
================================== =======================================
walk                               1 per pass
copy into an ``n``-word array      ``n + 2``, ``n`` the new array's words
new word or array from the FIFO    1 per word
commit                             1
allocation popped from a list      1 (refill read of the next block), 0
                                   when the read rides in a carrier slot
allocation from a bump pointer     0, 1 with a lead word
allocation by split of a size-list up to 5 (refill read, lead word, the
block                              rest's two tags and the previous link
                                   of its list's old head), 2 when one
                                   word is left
split of the large head, more      2 (the rest's length in its first word
than 64 words left                 and its new last word), 3 with a
                                   fragment word; no refill
split of the large head, 64 words  6 (fragment word, the rest's two tags,
or fewer left                      the previous link of its list's old
                                   head, two refill reads that can ride),
                                   5 for a single word
undo of a failed command           1 per single word, up to 4 per split
                                   (the rest's refill read after its
                                   unlink, three writes putting the block
                                   back)
release of a one-word block        1
release of a multi-word block      up to 11 (two neighbour reads, a
                                   far-end read for each free neighbour,
                                   two unlink writes for each size-list
                                   neighbour, three writes placing the
                                   merged block), in every memory and
                                   whatever the neighbours
================================== =======================================

With ``c`` the new single words below the changed node (at most 15, an IPv6
/127 below a depth-1 node) and a parent holding ``n_c`` compact and ``n_w``
wide children (``n_c + n_w <= 64``), the shapes cost at most the slots
below. A change to a result array reads the old array back and writes the new
one, at most 32 words each (a root chunk of 64 results), so its Build column
holds 64. The Alloc column counts 1 for each single word and 6 for each
multi-word array, and the Free column 11 for each multi-word block and 1 for
each single word.

======================================= ===== ====== ====== ====== ======
Shape                                   Walk  Build  Commit Alloc  Free
======================================= ===== ====== ====== ====== ======
add into a wide node's results          2     64     1      6      11
add of a new child under a wide node    1     82     1      22     11
tail expands, stays compact             2     17     1      21     0
tail expands into a wide node           1     85     1      33     22
leaf or chain becomes wide              1     88     1      34     23
result replaced                         2     1      1      0      0
delete from a wide node's results       2     64     1      6      11
delete of a child of a wide node        2     65     1      6      26
wide node collapses to a tail           2     68     1      12     48
chain collapses to a tail               2     0      1      0      24
======================================= ===== ====== ====== ====== ======

Refill reads of the allocator can ride in slots of the trie updater. From the
first allocation of a route update until its commit is issued (``ride_o`` of
``pnj_update_trie``), the allocator holds back every refill that is a single
read and offers two of them, always in different memories, to
``pnj_update_slots``. The slot issuer places one of them in a granted
trie-updater slot that carries only a write, when the write is to another
memory and not to the VRF table. The slot then takes the allocator's tag, so
the return reaches the allocator. The write of a carrier slot is never a
commit, because a commit either writes the VRF entry or carries its own fence
read. A held refill goes out in a slot of its own when the allocation
waiting in its memory cannot be planned without it, or once the window has
closed. Each of the two reads of a large-list refill is held and offered like
any other. A copy's last two slots carry only writes, so they carry refills
as well.

The worst route update is an add of an IPv6 /127 below a depth-1 chain node
whose parent root chunk holds 64 children: 1 walk slot, 68 slots copying the
parent's two arrays, 1 result word, 4 slots for the node's two-word child
array, 15 new single words and the commit (90 for the trie updater). Its 19
allocations are the 15 singles and the result word, each popped from the
single list or taken from the top pointer, and three multi-word arrays. It
releases the parent's two old arrays and one single word, 23 slots. The build
has 22 write-only slots: the 15 singles, the result word and the last two
slots of each of the three copies. One of the two offered reads is always in
a memory other than the write's, so each of them carries a held refill.

With the three arrays split from size-list blocks, the allocations cost
16 + 3 x 5 = 31 slots and hold 19 refill reads. In compact S3 to S7 the
singles of depths 13 to 17 pop the single list after those of depths 3 to 7.
Neither waits for a refill, but the second of the two refill reads in each of
these memories can be issued only once the first has returned. Those 5 reads
are counted as carried only by the last copy's two write-only slots, which
come at least 66 slots after the singles, and 3 of them as going alone. The
other 14 reads are held when the build starts and ride in the singles, the
result word and the earlier copies. The update costs 90 + 31 + 23 - 16 = 128
slots. When the three arrays pop the large head, each with a fragment word,
the allocations cost 16 + 3 x 6 = 34 slots and hold 22 refill reads. The two
reads of each large-list refill have known addresses and ride like the first
reads of the singles, which makes 17 reads for the 20 early write-only slots
and again 5 late ones, of which 2 ride. The update costs 90 + 34 + 23 - 19 =
128 slots. An IPv4 update of the same shape has no singles. Its 7 write-only
slots carry its 4 or 7 refill reads, so it costs at most
75 + 1 + 3 x 6 + 23 - 7 = 110. ``MAX_UPDATE_SLOTS`` in the target run reports
the measured figure, and the case ``slots_worst_shape`` of the top-level
testbench builds this shape from the bump pointers.

A worst-shape update that fails PARITY at its last copy read spends its walk,
88 build slots and its allocations, then undoes them with the window closed
(16 single words and three splits), up to 1 + 88 + 31 - 16 + 16 + 3 x 4 =
132 slots, over the 128 of the interface.

These sums take every single word from the single region. A single word that
neither the single list nor the top pointer can give splits a multi-word
block, at up to 5 slots when it pops the large head. With every single of the
worst shape served that way the update could cost up to
90 + 16 x 5 + 3 x 6 + 23 - 22 = 189 slots.

A route delete that moves its result array back (see `Reserve and move`_)
writes the new array a second time, one slot a word, then the second commit.
Its old block is not released. Its deferred frees are the new block, at up to
11 slots, and, when the array lost a word, the old block's last word, a
one-word block below the multi-word bump pointer at 1 slot. The worst is the
removal of one of 63 results of a wide node in pass 2: 2 walk slots, 32
reads, 31 writes, the commit and a lead word, then 31 writes, the commit and
two releases, 2 + 32 + 31 + 1 + 1 + 31 + 1 + 11 + 1 = 111 slots. A root chunk
of 64 results keeps 32 words and costs 1 + 32 + 32 + 1 + 1 + 32 + 1 + 11 =
111. As in the rest of this section, a command's figure includes its own
deferred releases, although ``MAX_UPDATE_SLOTS`` counts them in the command
during which they run.

A canonical delete that takes the top child out of an array (see `Trims`_)
reads one word more than the shapes above count when the word below the child
holds something. When it trims, its reads, at most one for each other word
of the array, take the place of the array's copy and allocation, and the
release of the cut words costs no more than that of the whole block.

A delete that runs in place first spends its canonical attempt: up to 2 walk
slots, at most 3 plan reads (two result words and a sibling), and one served
allocation with its undo, up to 6 and 4 slots, before the other array is
refused, 15 in all. In place, a wide node that keeps a result then takes up
to 2 walk slots, 2 result reads, 1 result word, its allocation (up to 6), the
commit and the release of the old result array (11), 23 slots, or 7 plus the
move's 24 when its one-word array is moved back. A compact stop node that
keeps a prefix takes 2 walk slots, at most one sibling read, the commit and
the release of the single words below it, as a chain that collapses to a tail
(24). A node in a wide slot that becomes a compact form allocates nothing: a
wide node that becomes a tail form over 18 single words and a two-word child
array takes 2 walk slots, one sibling read, the commit and releases of 18 and
11 slots, 33 in all. Without a trim the worst is therefore 15 + 33 = 48.

A trim in place happens only when the stop node holds nothing, and then these
costs exclude each other:

* A wide stop node keeps no result, so it allocates no result word and has no
  move. Its only result release is its old one-word array, 1 slot.
* A compact stop node has no result array. The words below it are single
  words, at most 19 (depths 2 to 20 below a depth-1 node of an IPv6 VRF), at
  1 slot each wherever they lie (see `Release`_), against the allowance of 24
  above.
* The canonical attempt spends a served allocation and its undo only when it
  plans two allocations. Removing the stop node from ``P`` while ``P`` keeps
  its format plans one, ``P``'s array one word shorter, and that is the one
  refused. When the stop node is ``P``'s top child, the canonical delete trims
  and allocates nothing for that array. A root chunk never changes format, and
  a wide ``P`` changes format only with at most two children, when the trim
  reads at most one word. Beside a long trim the attempt therefore costs at
  most 2 walk slots and 3 plan reads, 5 in all.

The worst with a compact stop node is a depth-1 chain of an IPv6 VRF in a
root chunk's compact array of 64 words, the 63 other words empty, with 19
single words below it: 5 (canonical attempt) + 2 (walk) + 1 (sibling read) +
63 (trim reads) + 1 (commit of the root word) + 19 (single releases) + 11
(trimmed block) = 102 slots, or 107 with the allowance of 24 for the words
below. With a wide stop node it is 5 + 2 + 1 (its result word read) + 63 +
1 + 11 + 1 = 84 slots. When ``P`` changes format the delete costs at most
15 + 2 + 1 + 1 + 1 + 19 + 11 = 50. A canonical attempt that trims one array
of ``P`` and is refused for the other, into which the child moves, costs up
to 2 + 3 + 63 = 68 slots, and its in-place form then keeps the child's word
and costs at most 31, 99 in all. A cleanup costs no more than a delete in
place.

Host updates use at most 71 slots (see `Host table`_). An ECMP write of ``m``
members uses ``ceil(m/2)`` member words, one group read, the commit, one
allocation and one release. With 64 members that is 32 + 1 + 1 + 1 + 11 = 46
slots when the allocation is a pop, 49 when it splits a size-list block and 50
when it pops the large head. Refill reads of the member RAM always go out
alone, because no slot of the ECMP updater carries a read.

Allocator
---------

Every allocatable memory (root pool, the wide and compact RAMs of S1 to S10,
result RAM, member RAM) has its own coalescing manager in ``pnj_alloc``. Sizes
are in words, 1 to 64.

Regions and lists
~~~~~~~~~~~~~~~~~

Multi-word blocks are taken upward from the bottom of the memory by one bump
pointer, and single words downward from the top by another. A memory is full
when the two meet. Each size from 2 to 64 has a doubly linked list, blocks of
more than 64 words share one singly linked large list, and single words have a
singly linked list. Each list keeps its head and the block after it in
registers, so a pop completes at once and its read only refills the second
register. The single list also keeps the block after those two, so that two
single words can be popped before a refill returns. The large list keeps the
lengths of its head and second block and the address of its third. After a
pop, the second block is the head with its length known, and the refill reads
the first and second words of the new second block (its length and the
address of the block after it), two single reads that do not wait for each
other. A pop of the large head waits until the second block's length has been
read, so the head's length is always known. A non-empty flag per list feeds a
priority encoder.

No list of a memory changes while a refill read of it is out: allocations,
releases and undos in that memory wait for its returns. A refill that is held
back is formed again from the lists after every change, so a return always
fills the register of the block it read. Each list keeps a count of its
blocks, and the count ends the list, so the link of its last block is never
read. A link left in a block that was kept when its list broke is therefore
never followed.

A request of two words or more takes its own list, then the smallest larger
list, splitting that block, and the bump pointer only when no list can serve
it, so the gap is kept for the requests that no listed block can serve. A
single word takes the single list, then the top pointer, then the smallest
larger list of the multi-word region. A privileged single word (see `Reserve
and move`_) that would take the top pointer into the reserve tries the larger
lists before the top pointer.

A split of a size-list block gives the request the low end of the block. In a
two-bank memory a block of two words or more must start on the even bank, and
an odd head then costs a lead word. The request takes the high end instead
when that end starts on the even bank and either the head is odd, so no lead
word is lost, or the request is odd in size, so the remainder keeps the even
start. A remainder of two words or more goes on its list. A lead word or a
one-word remainder stays in the multi-word region off every list, marked free
with size 1, so that the next release beside it absorbs it.

Only the head of the large list is split, always from its high end. When the
high end would start on the odd bank, the request moves down one word and the
word above it stays free as a fragment. While more than 64 words remain, the
rest stays in place at the head with the same link, and only its length and
its last word are written. A shorter rest leaves the large list and goes on
its size list like any remainder. The second block then becomes the head
with the length held in its register, so no read precedes the allocation, and
the large list is refilled.

Free block tags
~~~~~~~~~~~~~~~

A free block of ``s`` words has its free mark set in its first and last words.
The data bits of the first word hold ``size`` (6:0) and ``next`` (25:7), the
address of the next block of its list, and the last word holds ``size`` and
``prev``. A block of the large list has ``size`` 0 in its first two words
and its last word. Bits 25:7 hold the block's length in the first and last
words and ``next`` in the second. It needs no ``prev``, because only the head
is ever taken off the large list. A one-word block in the single region holds
``next`` only. The all-ones address means none. Every format, result and
member words included, has room for these 26 bits.

Release
~~~~~~~

A release of two words or more in the multi-word region reads the word below
the block and the word above it. A neighbour whose word has the free mark set and good parity is
free. The release reads the far end of each free neighbour of a size list for
its other link and unlinks it, then writes the merged block's tags and pushes
it on its list. A merged block of more than 64 words goes on the large list,
with three writes (its first, second and last words).

A neighbour of the large list is never unlinked from the middle of it. A free
lower neighbour of the large list has its first word read as a check and is
grown in place: the merged block keeps its start and its place in the list,
and only the length in its first word and the new last word are written. The
check must give the length that the neighbour's last word gave, or the
neighbour is left alone. A free upper neighbour of the large list merges only when it is the head and
the length of the second block is known (or there is none), so that it leaves
the list by its registers alone. Otherwise it stays free beside the released block, which
is listed on its own. Each release therefore costs at most what a release
between two size-list neighbours costs.

A block that ends at the multi-word bump pointer has no upper neighbour, and
the word above it is never read. It returns to the gap, merged with any free
lower neighbour, whatever its size, except a neighbour that the parity rules
below leave alone and a large neighbour that is not a head that could leave
by its registers. Such a neighbour stays listed, and the released block alone
returns to the gap. A release in the single region returns the word to the
gap when it is at the top pointer, and pushes it on the single list
otherwise.

A one-word block below the multi-word bump pointer, the end of an array cut by
a trim or a single word that split a multi-word block, never goes on the
single list. Its release is one write that marks it free with size 1, off
every list, as a lead word is kept, so that the next release beside it absorbs
it. When it ends at the bump pointer it returns to the gap with no slot. A
single-word release therefore costs 1 slot wherever the word lies.

Two rules keep a block from being handed out twice:

* A block just taken still carries free marks until its build writes land.
  Releases in a memory are therefore held from a command's first allocation
  in that memory until its commit slot has been issued, or its blocks have
  been relisted after a failure. Every build write of the command is issued
  before its commit slot and reaches the RAM before any later slot does, so a
  release started after that reads the build's words. The command's old
  blocks are released only once the commit slot has retired (see `Commit and
  deferred free`_).
* No allocation is made in a memory while a release there is between its
  first read and its last write.

A failed command returns its new blocks newest first, in every memory, so
that each undo finds its lists as the allocation left them. An undo of a split
of the large head in place writes the whole length back into the head's first
and last words, whose links never moved.

Reserve and move
~~~~~~~~~~~~~~~~

The wide and compact RAMs, the root pool and the member RAM keep no reserve.
A request there is served from its own list, the bump pointer or a split
whenever a block fits it, and is refused only when none does. No delete
allocates in the node RAMs once its canonical shape is refused, because it
then runs in place (see `Route delete`_), no delete ever allocates a root
word, and an ECMP write may fail NO_MEMORY whatever it replaces.

The result RAM keeps a reserve. It keeps the size of the largest block it has
handed out since reset in a register, its high-water mark, and the reserve
follows the mark, or the size of the request being served when that is larger
(``h``):

========== ============================================== =======
Memory     Reserve                                        Largest
========== ============================================== =======
result     ``h + 1``: an array and a lead word, held by   33
           the gap alone
========== ============================================== =======

A request that may take the reserve is privileged. In the result RAM every
request of a route delete is privileged, and the request says so, because a
delete builds at most one result array, never longer than the one it
replaces, and nothing else there. A privileged request ignores the
reserve, but takes words of it only when no list can serve it.

In the result RAM an ordinary request served from a list, its own or by a
split, is always served unless it raises the high-water mark. It takes the
bump pointer only while the gap left after it still holds the reserve of the
mark that it sets, and a request that raises the mark is served from a list
only while the gap holds the new reserve. The trie updater begins a command only once
the allocator is idle, its deferred frees released, and the gap holds the reserve
at the end of every command (below), so a delete's request always finds its
block.

When a delete's request is served from a bump pointer, the multi-word one or
the top pointer for a single word, and leaves the gap shorter than the
reserve, the response says so (``drawn``), and the delete moves its array
back into its own old block:

#. The delete builds and commits as usual, but its old result block is not
   released.
#. Once the commit slot has retired, the updater writes the new array into the
   old block from its result buffer, which still holds what the first build
   wrote, and writes the node or root word again with the old block's base,
   the second commit. The old block is at least as long as the new array, and
   it starts on the even bank when it has two words or more. No copy read is
   made, so the copy register is not used and the move meets no parity error
   of its own.
#. The new block, with its lead word when it has one, and the old block's last
   word when the array is one word shorter, are the deferred frees of the
   second commit. Nothing is allocated in the result RAM in between, so the
   new block still ends at the multi-word bump pointer, or is the word at the
   top pointer, and its release returns it to the gap, its lead word merged
   with it, whatever its other neighbours. The gap then holds the reserve
   again.

The delete completes after its second commit. Both blocks are in use between
the two commits and count in OCCUPANCY, and ``STATUS.ENGINE_BUSY`` stays set.
The second commit writes the same results, so lookups see no change. A parity
error before the first commit fails the delete as any command, with its new
block returned to the gap, and there is no move. The second commit's fence
read is ignored as the first's is. A reset during the move empties every
table and list, so nothing of the move remains. The move allocates nothing,
so it takes no release hold, and the delete's refills of the result RAM that
were held for riding go out alone once the first commit has been issued.

The count of a list changes as follows: a push adds one, a pop or an unlink
takes one, and a bad link leaves only the head, as does a bad length of the
block after the large head.

Lost words
~~~~~~~~~~

A list link that reads back with bad parity ends its list. The blocks after
it are added to ``LOST_WORDS``, the list is marked broken until reset, and no
release merges with a free neighbour of a broken list's size. The request is
served from the next source. On the large list the allocator keeps the total
of its words. A bad link, or a bad length of the block after the head (one
that is not a large mark with a length over 64 that fits the memory), drops
every block behind the head, and the head stays. Once the
large list is broken, no release merges with a neighbour of more than 64
words.

Each memory reports its lost words once, and one report a cycle reaches
``LOST_WORDS``, the lowest memory first. The acknowledge of a report is
registered, so a memory keeps its report for one cycle after it was taken and
is left out of the choice in that cycle. An acknowledge that reaches a memory
in the cycle after it wrote a new report belongs to the report before, and the
new report stays.

Memories
--------

Capacity derivation
~~~~~~~~~~~~~~~~~~~

The depths below come from building the canonical trie of both capacity
cases with the table generator's distributions (see the verification plan)
and counting words per memory:

* Case A, one VRF holding 256k IPv4 prefixes of the /24-concentrated,
  random-step case and 64k IPv6 prefixes of the IPv6 random-step case.
* Case B, the same totals spread over 4,096 VRFs, 64 IPv4 and 16 IPv6
  prefixes in each.

Each memory is sized for the larger of the two, plus its largest reserve,
with occupancy below 85%, rounded up to whole macros in each bank. The counts
below are for seed 1, and seeds 2 and 3 stay within the same depths.

================ ========== ========== ======= ========= ===========
Memory           Case A     Case B     Reserve Depth     Occupancy
================ ========== ========== ======= ========= ===========
root pool        2          8,192      0       9,728     84.2%
wide S1          288        24,437     0       29,184    83.7%
wide S2          18,432     364        0       22,016    83.7%
wide S3          7,915      4          0       9,728     81.4%
wide S4          113        0          0       512       22.1%
wide S5 to S10   1 or 0     0          0       512       under 1%
compact S1       3,249      279,872    0       331,776   84.4%
compact S2       3,249      93,345     0       110,592   84.4%
compact S3       279,923    54,178     0       331,776   84.4%
compact S4       49,882     44,344     0       61,440    81.2%
compact S5       11,213     11,038     0       16,384    68.4%
compact S6       7,725      7,820      0       12,288    63.6%
compact S7       7,075      7,139      0       12,288    58.1%
compact S8 to 10 3,249      3,258      0       4,096     79.5%
result           15,166     19         33      20,480    74.1%
member           8,192      8,192      0       10,240    80.0%
================ ========== ========== ======= ========= ===========

Case A is dominated by the depth-2 wide nodes of the /24-dense IPv4 space and
the depth-3 tails that hold most /24 routes. Case B puts one tail per prefix
in S1, because most VRFs have one prefix per first octet, and one root word
per VRF and family, which needs 8,192 root words and therefore a 14-bit root
pointer. In case A the IPv4 trie and result memory is about 62 bits per
prefix (stored bits, parity and free mark included), against the 96-bit
target. The measured figure comes from ``make figures``. The wide RAMs of S5
to S10 are kept at one macro row per bank.

Macro map
~~~~~~~~~

Stored widths include parity and, for allocatable memories, the free mark.

=================== ======= ========= ===== ======================== =========
Memory              Width   Depth     Banks Macros                   Bits
=================== ======= ========= ===== ======================== =========
VRF table           32      8,192     1     4 x 2048x39              262,144
root pool           1,001   9,728     1     152 x 256x256            9,737,728
wide S1             253     29,184    2     114 x 256x256            7,383,552
wide S2             253     22,016    2     86 x 256x256             5,570,048
wide S3             253     9,728     2     38 x 256x256             2,461,184
wide S4 to S10      253     512 each  2     2 x 256x256 each         906,752
compact S1          51      331,776   2     324 x 2048x39            16,920,576
compact S2          51      110,592   2     108 x 2048x39            5,640,192
compact S3          51      331,776   2     324 x 2048x39            16,920,576
compact S4          51      61,440    2     60 x 2048x39             3,133,440
compact S5          51      16,384    2     16 x 2048x39             835,584
compact S6, S7      51      12,288    2     12 x 2048x39 each        1,253,376
compact S8 to S10   51      4,096     2     4 x 2048x39 each         626,688
result              32      20,480    2     10 x 2048x39             655,360
ECMP group          24      1,024     1     1 x 2048x39              24,576
ECMP member         30      10,240    1     5 x 2048x39              307,200
host way 0, 1       315     5,120     1     27 x 2048x39 each        3,225,600
ACL address levels  150     32 to 256 1     4 x 256x256 per field    144,000
ACL port levels     38      128, 256  1     3 x 128x64 per field     29,184
ACL vectors         1,025   512       1     10 x 256x256 per field   2,099,200
ACL protocol vector 1,025   256       1     5 x 256x256              262,400
ACL DSCP vector     1,025   64        1     5 x 256x256              65,600
ACL action          9       1,024     1     1 x 2048x39              9,216
reorder side RAM    105     128       1     2 x 128x64 (1R1W)        13,440
=================== ======= ========= ===== ======================== =========

Macros are fakeram7_2048x39, fakeram7_256x256 and fakeregfile_128x64 of the
ASAP7 platform. Arrays of 4,096 bits or less (ACL levels 0 to 4 of address
fields and 0 to 6 of port fields, the protocol and DSCP tables, the stash,
and the trie, host and ACL result stores of the reorder buffer) are flops.
The side RAM of the reorder buffer holds the kind, tag, family and hash of
every slot with its maintenance op, because the next-hop resolver makes its
group and member accesses in sequence order. Its 105-bit word takes two
register files side by side. The ECMP member RAM is one bank, since no slot
reads and writes it together. The stored bits come to about 78.5 Mbit, of
which the trie, result and root memories are 72.0 Mbit. The compact RAMs use
two 39-bit macros for a 51-bit word and leave a third of their macro bits
unused, which is the largest waste in the map.

Proposed ``alloc_depth()`` values, in words:

================ ========= =========
Memory           Default   Reduced
================ ========= =========
root pool        9,728     64
wide S1          29,184    512
wide S2          22,016    512
wide S3          9,728     512
wide S4 to S10   512       512
compact S1       331,776   2,048
compact S2       110,592   2,048
compact S3       331,776   2,048
compact S4       61,440    2,048
compact S5       16,384    2,048
compact S6, S7   12,288    2,048
compact S8 to 10 4,096     2,048
result           20,480    4,096
member           10,240    512
================ ========= =========

The reduced configuration keeps 256 host buckets per way. Tests that fill a
memory use it.

Tiles
~~~~~

Every single-port RAM of macros (``pnj_ram_macro_array``, of 2048x39,
256x256 or 128x64 register files) is a set of tiles (``pnj_ram_tile``), each holding four macro rows of the array,
with the rows of its columns placed together. The last tile of an array holds
the rows left over. A tile takes the request, write enable, address and write
word of its bank, and its own number on an input that is tied at the array,
so every full tile of a memory is the same block. It compares the row's upper
bits with its number and decodes the enables of its own rows from the row's
two low bits. Every tile registers a hit in every cycle, set when the cycle
reads one of its rows, and on such a read it registers the row's two low
bits as its own copy of the row select. In the next cycle the tile muxes its
rows under that copy and ANDs the result with its hit, so a tile that was not
read drives zeros, and the array ORs the outputs of its tiles. The parity of
each row is taken before the tile's mux and reaches the array's parity output
through the same mux, AND and OR. The wrapper keeps its ports and its read
latency of one cycle. Its output is defined only in the cycle after a read,
as the macros' output is, and is zero in the cycle after a write or an idle
cycle.

Four rows to a tile keep the tile's own logic small and short: a 4:1 mux, a
two-bit decode and one compare, over 8 compact macros (two columns of
2048x39, each macro 20 by 167 um), 4 wide macros or 16 root macros (each 33 by
84 um). Fewer rows would add tiles, copies of the select and
inputs to the OR, and more would spread one tile's mux and enables over half
a column of S1. The row select never reaches more than four rows, and the OR
of a bank is at most 21 tiles wide.

=================== ============ =============== =============== ============
Memory              Rows a bank  Tiles a bank    Rows of last    Layout
=================== ============ =============== =============== ============
root pool           38           10              2               tiles
wide S1             57           15              1               tiles
wide S2             43           11              3               tiles
wide S3             19           5               3               tiles
compact S1, S3      81           21              1               tiles
compact S2          27           7               3               tiles
compact S4          15           4               3               whole
result              5            2               1               whole
ECMP member         5            2               1               whole
=================== ============ =============== =============== ============

Every other RAM of macros is a single tile: the VRF table (4 rows), the host
ways (3 rows of 9 macros), the ACL class vectors (2 rows of 5 macros), the
protocol and DSCP vectors, the ACL address and port levels and the action,
the ECMP group RAM, the wide RAMs of S4 to S10 and the compact RAMs of S5 to
S10. The read rules of
`Field crossings`_ hold for the host table and the ACL class vectors as for
the stages: the address of each leaves a register through a mux alone. The
reorder buffer's side RAM is a pair of register files and is not tiled.

A memory of more than four tiles is laid out with its tiles as hard blocks,
so that no single layout holds the whole field. The full tiles of a memory are
one block, and a shorter last tile another. The parent places the tiles of a
bank and runs the address and request to them, and the tile outputs, the OR
and the bank mux to the node logic, each crossing in its own cycle.
