Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who reported faults they could show with a
concrete case. DR-1 to DR-12 come from the first review, DR-13 to DR-18
from a second review of the revised plan. DR-19 to DR-26 come from a review,
on the specification and a description of the change alone, of the change
that lets the ACL rule updater issue one slot a cycle (bit writes at the
class-vector RAMs and a 32-read window). DR-27 to DR-34 come from a review of
the allocator's reserve rule, and DR-35 to DR-42 from a review of its revision
with the bounded large list, each given the specification and the change
alone. DR-43 comes from a review, on the same terms, of a proposed read
register after the bank mux of S1 to S3, with copy writes moved past the
newest copy read of their stage. That proposal was not adopted. DR-44 to
DR-47 come from a review, on the same terms, of the change that lets a second
block of the large list hold the reserve. DR-48 to DR-50 come from a review of the
plan for the physical structure of the large memories and for the latency
that it must win back. DR-51 comes from a review, on the same terms, of the
change that tiles the macro arrays and takes the address add of the stages by
carry select, DR-52 and DR-53 of the change that takes every copy write from
the copy register, DR-54 to DR-61 of the change that makes the large list
singly linked with its second block's length read before it counts, which
closes DR-44, and DR-62 to DR-64 of the change that owes an idle slot at the
merge only when the idle slots on their way cannot empty the merge FIFO.
DR-65 and DR-66 are faults shown by the allocator's churn and delete cases,
and DR-67 to DR-73 come from a review, on the same terms, of their fix.
DR-74 is a fault shown by the churn case once that fix was in, and DR-79 a
fault shown by the full-memory delete cases. DR-75 to DR-78 and DR-80 to DR-91
come from a review, on the same terms, of their fixes.
DR-92 to DR-98 come from four reviews, on the same terms, of two proposed
changes for the churn and delete faults that remain (a compactor that slides
live arrays down over the free runs of a memory, in three revisions, and a
reserve in the RAMs of S1 for the deletes of depth-11 children). Neither
change was adopted, for the reasons that those rows give.
DR-99 to DR-108 come from a review, on the same terms, of a proposed change
for the churn fault: keyed blocks (header words holding the parent's key ahead
of every child array of two words or more, so that a compactor can walk to
the parent of any block it moves), a reserve for route adds, and a compactor
that slides blocks down after a command. DR-114 to DR-124 come from a review
of its second revision, which compacts in steps between commands, and DR-125
to DR-131 from a review of its third revision, which drops the size lists of
the node RAMs and allocates from the compactor's hole and the gap. That change
is not built, and the rows say what a further revision must answer. DR-109 to
DR-113 come from a review of the change that writes compact forms in the
in-place form of a route delete. DR-132 to DR-138 come from a review, on the
specification and the RTL, of the proposed registered handshakes of the
allocator's blocks (end of this document), and DR-139 is a fault found while
its registered acknowledge of lost-word reports was built. Only that
acknowledge is built.
DR-140 is the fault of the depth-11 words that deletes run in place leave in
the arrays of depth-10 nodes, and DR-141 to DR-143 come from a review, on
the specification and the change alone, of its fix, vacant positions in wide
nodes (end of this document). Only the lookup side of that change is built.
Each fault was fixed in the plan as stated, except where the table says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With one base per root array, a root with more than 128 depth-1
       children (normal for the /24-concentrated table) needs a 129-word copy,
       over the slot budget and past the largest size class.
     - high
     - The root keeps wide, compact and result bases per 64-bit chunk, so no
       root array exceeds 64 entries and a lookup still counts one chunk.
     - ``tb/root_chunk_full``
   * - DR-2
     - The sweep skipped the ACL class vectors and boundary levels, so after
       reset lookups flagged parity errors, the first rule write failed, and a
       port could hit another port's rule.
     - high
     - The sweep covers every word a lookup or command can read before it is
       written, all ACL RAMs included.
     - ``tb/empty_lookups`` and ``unit/acl``, both from random initial RAM contents
   * - DR-3
     - A corrupted word in a copied array was rewritten with good parity, and
       the commit could pass before the copy read had even reached the stage.
     - high
     - Every maintenance read checks parity, a copied bad word keeps bad
       parity, and the commit waits for every read of the command. An error
       releases the blocks and completes PARITY.
     - ``tb/update_parity_copy``, ``unit/trie_stage``
   * - DR-4
     - A flipped link bit in a free block could block a size class or hand out
       a live address, and result and member words were too narrow for a link.
     - high
     - Result and member words hold two entries. A bad link ends its list,
       the loss is counted in LOST_WORDS with an interrupt, and the request is
       served elsewhere.
     - ``unit/alloc`` (bad link case)
   * - DR-5
     - In a full compact RAM a /24 withdrawal needed a new smaller array and
       failed NO_MEMORY, so the route kept forwarding.
     - high
     - Each memory keeps a reserve of one command's largest allocation in the
       bump gap, open only to a command whose deferred frees there cover what
       it takes, and such a command takes a listed block before the reserve.
     - ``unit/alloc`` (reserve in a full memory), ``tb/exhaustion_mid_insert``
       and ``tb/exhaustion_delete_all``
   * - DR-6
     - A release pushed a block on a list while a pop of that list was
       waiting for its link read, losing a block or handing one out twice.
     - high
     - Head and second block of each list sit in registers, a pop completes at
       once, and a release to a list with a refill outstanding waits.
     - ``unit/alloc`` (refill case), Murphi models in ``dv/murphi``
   * - DR-7
     - Inserting into the middle of an array put the copy's read and write in
       one single-port bank for half the copy, about 31 extra slots.
     - high
     - Two-word copy register per stage, new array at the old bank parity,
       read one word ahead before the gap and two after: ``n + 2`` slots.
     - ``unit/trie_stage``, ``unit/vrf_result`` (every rank of 1 to 64 entries)
   * - DR-8
     - Four member writes reached the member RAM back to back after a
       recirculated lookup released the reorder head, and all wrote the last
       member.
     - medium
     - A write-data FIFO per memory, filled at issue and popped by each write
       slot, with a credit per entry.
     - ``unit/nexthop`` (back-to-back member writes); the top-level case needs the ECMP updater
   * - DR-9
     - Free lists that never merge strand blocks and fail near 60% occupancy,
       or 12% when arrays grow in step.
     - high
     - Coalescing allocator with multi-word and single-word regions, boundary
       tags, free marks and doubly linked size lists.
     - ``tb/alloc_fill``
   * - DR-10
     - 4,096 VRFs of 64 random /24 routes need a chain word in S1 and in S2
       per route, about 38 Mbit more than the single-VRF sizing.
     - high
     - Compact tail format holding a subtree's only prefix with up to 24 more
       bits. Memories are sized for the single-VRF and spread cases.
     - ``tb/capacity_single_vrf``, ``tb/capacity_spread_vrf`` (reduced counts)
   * - DR-11
     - With three-cycle stages a recirculated lookup took 87 cycles, and every
       lookup behind it was late.
     - high
     - Two-cycle stride-6 stages, a three-cycle next-hop resolver and
       admission from the port when no lookup waits. The recirculated path is
       55 cycles, so the bound for other lookups holds with up to 9 cycles of
       queueing.
     - ``tb/latency``, ``tb/rate_share``, ``tb/rate_burst``
   * - DR-12
     - One port sending minimum frames under a /120 recirculated a third of
       all lookups, needing 103.5% of cycles.
     - medium
     - The specification states a no-stall envelope (recirculated share and
       burst) and sizes the input FIFO from it.
     - ``tb/rate_share``, ``tb/rate_burst``
   * - DR-13
     - A block just popped still looked free in RAM, so a neighbour's release
       merged it into a larger free block that was later handed out again.
     - high
     - Releases in a memory wait from a command's first allocation there
       until its commit retires or its blocks are relisted, and no allocation
       runs during a release.
     - ``unit/alloc`` (hold case), Murphi models in ``dv/murphi``
   * - DR-14
     - A parity error in the middle of an ACL boundary shift left a duplicate
       boundary and a wrong count, and a delete could fail after clearing the
       rule's valid bit.
     - high
     - Every ACL word a command uses is read and checked before its first
       write. A later error moves the shifted boundaries back. After a
       delete's commit it leaves an unused boundary and completes OK.
     - ``unit/update_acl``, ``tb/acl_parity_shift``
   * - DR-15
     - A delete that turned a wide child into a compact one grew the parent's
       compact array in a full memory, and the reserve rule refused it.
     - high
     - A delete that fails NO_MEMORY runs again with the wide nodes on its path
       left wide. The walker accepts a wide node in place of a compact one.
     - ``tb/exhaustion_mid_insert`` and ``tb/exhaustion_delete_all``
   * - DR-16
     - One-word remainders of splits went to the single-word list, which
       never merges, so churn used up the space for multi-word arrays.
     - medium
     - A one-word remainder stays in the multi-word region off every list,
       marked free with size 1, and the next release beside it absorbs it.
     - ``unit/alloc`` (fragment case)
   * - DR-17
     - The worst route update needed about 130 slots, and 22 dependent walk
       reads made 500,000 updates a second miss the recirculation limit.
     - high
     - One walk slot per pass replaces the separate reads, and allocator
       refill reads ride in write-only slots of the trie updater. The derived
       count is 122 for an IPv6 /127 below a depth-1 node with a full parent,
       104 for any IPv4 update.
     - derivation in the architecture; the maximum is measured by ``tb/rate_share``, ``tb/root_chunk_full`` and ``tb/slots_worst_shape``
   * - DR-18
     - Lookups behind a recirculated one exceeded 64 cycles, because the
       plan's recirculated path left out five cycles of re-entry and any
       queueing.
     - high
     - Recirculations merge at S1 ahead of a small in-order FIFO, with an
       idle slot owed for each slot they displace, and the fixed path is three
       cycles shorter. Queueing after acceptance must stay within 9 cycles
       inside the envelope, and the queue depths follow from that.
     - ``tb/latency``, ``tb/rate_burst``
   * - DR-19
     - An ACL boundary move ends in a run of writes made from returns that
       have waited, every second one to level 8 and every fourth to level 7
       of the field. With 8 and 4 credits against credit loops of 22 and 20
       cycles the run stalls, about 10 cycles a move.
     - medium
     - The level 8 write-data FIFOs are 12 deep and the level 7 ones 6.
     - ``tb/acl_update_slots`` (cycles per slot of moves across every rank)
   * - DR-20
     - With bit writes that need no return, a delete could complete with the
       column clear's last reads in flight, and the next ACL command would
       take their returns as its own.
     - low (the failure it allows is high)
     - A command completes, and the updater takes the next one, only once
       every read it issued has returned. The updater already waited for
       this, and the specification now says so.
     - ``unit/update_acl`` (commands back to back), assertion
       ``done_idle_a``
   * - DR-21
     - The column clear after a failed column pass reads the bad class again.
       The interface let that second error end the undo and keep the rule's
       bit in later classes, while the architecture let the clear go on.
     - low
     - No parity error ends a column clear. The second-error rule covers
       boundary moves and releases only, in both documents.
     - ``tb/acl_parity_late``, ``unit/update_acl``
   * - DR-22
     - The classifier was said to have no read path for the protocol and DSCP
       tables, which lookups read.
     - low
     - It has no maintenance read path for them.
     - none needed (wording)
   * - DR-23
     - The verification plan named neither assertion of the copy-register
       rules nor a case for bit writes past a bad return or for a column
       clear that meets a bad word.
     - low
     - The plan names both assertions and the cases, in the ACL unit
       testbenches and ``acl_parity_late``.
     - ``unit/acl``, ``unit/update_acl``, ``tb/acl_parity_late``
   * - DR-24
     - The specification text of the change was missing from the documents
       the review read.
     - low
     - None needed. The text is in the specification of the change.
     - none
   * - DR-25
     - A write that fails near the end of its column pass costs about 30,500
       slots (the pass, the releases of eight new boundaries and the clear),
       above the 17,631 of the interface figures.
     - low
     - None. The figures are for writes that complete OK, and the design
       before this change had the same case.
     - none
   * - DR-26
     - A class-vector word with bad parity makes every later ACL write and
       delete fail PARITY at its scan until reset, because only a column pass
       would rewrite it and no command reaches one.
     - medium
     - None in this change, which does not cause it. It is listed in the
       known issues of the README.
     - none
   * - DR-27
     - With the reserve taken from the high-water mark, an ordinary request
       served from a list raised the mark without any check of the gap. The
       gap then held less than the new reserve, and a delete that no list
       could serve failed NO_MEMORY.
     - high
     - An ordinary request is served from a list only while a free block
       other than the one it takes holds the reserve it sets: the gap, a
       large block, or a long enough block of a size list. A raise counts
       only the gap and the large list. The gap alone was tried first and
       refused the growth of an array in wide S1 of ``tb/alloc_fill`` at
       5.7% occupancy, beside a free block of 452 words.
     - ``unit/alloc`` (reserve cases, delete after a refused raise),
       ``tb/alloc_fill``
   * - DR-28
     - A delete can rebuild a result array at its own size (one result fewer
       in the same number of words). With the multi-word bump pointer on an
       odd word it needs a lead word more than a reserve of ``h`` words.
     - high
     - The reserve holds a lead word in every two-bank memory: ``h + 2`` in
       wide and compact RAMs, ``h + 1`` in the result RAM.
     - ``unit/alloc`` (reserve case, result RAM with an odd bump pointer)
   * - DR-29
     - Words of the reserve taken by a delete do not return to the gap. Its
       freed blocks go to the lists, later ordinary requests take them, and
       the next delete that no list can serve fails NO_MEMORY.
     - high
     - Partly fixed. While no free block holds the reserve, every ordinary
       request is refused, so the blocks that deletes free stay for the next
       delete. A delete that needs a block longer than all of them and than
       the gap still fails NO_MEMORY, as it could with a fixed reserve after
       as many such deletes as fit in it. Without the refusal, seed 4 of
       ``tb/alloc_fill`` had a delete fail NO_MEMORY at 88.3% occupancy. No
       rule for the reserve can close the rest without moving live arrays,
       because a small delete can split the block that a larger one freed.
       The architecture states the limit and the README lists it.
     - ``unit/alloc`` (deletes back to back), ``tb/alloc_fill`` (its deletes,
       seeds 1 to 6), ``tb/exhaustion_delete_all``
   * - DR-30
     - The slot table left out the large list. A split whose remainder stays
       on it costs 5 slots and a release that merges onto it up to 11 (17 in
       the member RAM), so the worst route update can pass 128 slots and an
       ECMP write can take 52.
     - medium
     - Partly fixed. The large head is split from its high end and keeps its
       place and links while more than 64 words remain (2 writes, 3 with a
       fragment word). Releases are not changed. A rule that merged one
       neighbour only past 64 words, and a large neighbour only into the gap,
       was tried and dropped, because the free space it left unmerged made
       wide S1 refuse a raise at 8.8% to 16.0% occupancy in three seeds of
       ``tb/alloc_fill``. The architecture and the interface give the worst
       counts, and the README lists them.
     - ``unit/alloc`` (large list case); ``tb/slots_worst_shape`` and
       ``tb/ecmp_write_slots`` build size-list shapes only
   * - DR-31
     - The text allowed a release that ends at the multi-word bump pointer to
       read the gap word above it as a neighbour, which holds random or stale
       tags.
     - low
     - The word above the bump pointer is never read. Such a block returns to
       the gap with any free lower neighbour, whatever its size.
     - ``unit/alloc`` (assertion ``released_below_bottom_a``, random churn)
   * - DR-32
     - The parity rules covered only links, not the length word of a large
       block or what a broken large list means for merges.
     - low
     - A bad length word drops the whole large list into LOST_WORDS, a bad
       link every block behind its head, and no release merges with a block
       of more than 64 words once the large list is broken.
     - ``unit/alloc`` (bad link case, size lists only)
   * - DR-33
     - The verification plan still named a 64-word merge limit that the RTL
       does not have.
     - low
     - The plan names merges onto the large list and splits of large blocks.
       The large-list refill has no directed case.
     - ``unit/alloc`` (large list case)
   * - DR-34
     - The figures of the change and its wording were inconsistent: the gap
       at the first failures, and a fixed reserve of 64 words where the text
       had said 65.
     - low
     - Corrected, and the text says that the RTL held 64.
     - none needed
   * - DR-35
     - A block of a size list one word shorter than the reserve counted as
       holding it. A delete that needs an array, a lead word and a single word
       of the other pass cannot use such a block, so an ordinary request could
       take the last block a later delete needed.
     - high
     - A listed block holds the reserve only with a word more than the
       reserve in a wide or compact RAM, and with at least the reserve in the
       result and member RAMs.
     - ``unit/alloc`` (listed block too short to hold the reserve)
   * - DR-36
     - A large block of two words over the high-water mark that starts on the
       odd bank counted as holding the reserve, but a delete's split of it
       leaves its single word without a source.
     - high
     - Only the head of the large list counts, once its length has been read,
       by the rule of DR-35, and what a split leaves of it counts by the same
       rule.
     - ``unit/alloc`` (random churn); no directed case
   * - DR-37
     - A split that pops the large head costs 5 slots, 6 with a fragment
       word, and its refill reads go out alone. With all three splits of the
       worst route update popping a large head the update takes 132 slots,
       over the 128 of the interface, and an IPv4 update 113.
     - high
     - Not fixed. A rule that kept route updates from popping the large head
       held the bound, but the allocator testbench then refused 64 words in
       compact S1 with 442 of 2,048 words in use, beside large blocks too
       short to split in place. With the releases of DR-30 the architecture
       and the interface give 140 and 121, and the README lists the case.
     - none; ``tb/slots_worst_shape`` builds size-list shapes only
   * - DR-38
     - The interface still gave 122, 104 and 46 as the derived worst cases.
     - medium
     - The interface gives 140 and 121 for updates whose splits pop the large
       head and whose releases merge onto the large list, and 54 for such an
       ECMP write.
     - none needed
   * - DR-39
     - A release into the gap merged its lower neighbour whatever its size, so
       a block counted in LOST_WORDS behind a broken list could return to the
       gap and be handed out again.
     - medium
     - Every release, one into the gap included, leaves alone a neighbour of a
       broken list's size, as the RTL already did. The text now says so.
     - ``unit/alloc`` (bad link case, size lists only)
   * - DR-40
     - The order in which a failed command's splits of the large head are
       undone was not given, and an undo in grant order corrupts the list.
     - medium
     - A failed command's blocks are returned newest first in every memory,
       as the allocation log already did. The text now says so.
     - ``unit/alloc`` (abort case, random churn)
   * - DR-41
     - The change did not record that seed 5 missed the 85% occupancy target,
       and its free-word figure (280) disagreed with the occupancy (84.5%).
     - medium
     - The 280 words were those below the gap, 318 with the gap. The README
       and ``dv/known_failures.txt`` list every seed that misses, and the
       architecture gives the free space at each first failure of the rule.
     - ``tb/alloc_fill`` (seeds 1 to 6)
   * - DR-42
     - The verification plan described the formal allocator harness with a
       fixed reserve of 4 words.
     - low
     - The harness runs the allocator's own size class, so the reserve from
       the high-water mark and the holding rule are in the proof. The plan
       now says so.
     - ``make formal`` (``alloc``)
   * - DR-43
     - With the proposed read register in S1 to S3, four recirculated
       lookups, then eleven that do not recirculate, and a fifth
       recirculation 24 cycles later, all inside the no-stall envelope, give
       the lookup accepted after the fifth a latency of 65 cycles, 66 with a
       forced maintenance slot, over the 64-cycle target. The register adds
       six cycles to a recirculated lookup (61 before queueing), and a lookup
       accepted behind it leaves after it.
     - high
     - The proposal was not adopted. Its trial build measured 67 cycles in
       ``tb/latency`` and ``tb/rate_burst``. A read register there needs at
       least three cycles taken out of the path of a recirculated lookup
       elsewhere. The README lists the S1 timing as a known issue.
     - ``tb/latency``, ``tb/rate_burst``
   * - DR-44
     - The second block of the large list counts before its first word has
       been read. If that word has bad parity when the block becomes head,
       the list goes to LOST_WORDS with the reserve in it, and a later delete
       that the head would have served fails NO_MEMORY.
     - medium
     - Not fixed. Knowing the second block's length needs a third refill read
       per pop, one more slot on bounds that are already over the target. The
       architecture states the exception beside the other effects of a bad
       link, and the README lists it.
     - none
   * - DR-45
     - The change relied on a block count of the large list that the
       specification did not define, and a count left at two after a bad
       link would let ordinary requests pass with nothing holding the reserve.
     - medium
     - The architecture now gives the count of each list and its updates: a
       push adds one, a pop or unlink takes one, a bad link leaves one and a
       bad head length none. The RTL kept this count already.
     - ``unit/alloc`` (bad links and lost words)
   * - DR-46
     - Every add that the change serves spends free words that the old rule
       kept, so a chain of deletes after it can fail NO_MEMORY one delete
       earlier.
     - low
     - Inherent in any relaxation of the reserve. The reserve covers one
       command, as the architecture says.
     - none
   * - DR-47
     - A single list block of 65 words or more, whose length is not yet read
       after a pop, does not count for a request served elsewhere, so such a
       request can be refused.
     - low
     - Not adopted, because it relies on an unread block as DR-44 does.
     - none
   * - DR-48
     - An add moved behind the stage register lands in front of the next
       field's crossing. With S1's output register moved ahead of its add,
       S2's read cycle carries a 19-bit carry-propagate add (about 1 ns at
       the slow corner) before the upper bits, the tile and row select, can
       cross S2's 194-macro field, and S2 into S3 (324 compact macros) is
       worse.
     - high
     - The address leaves a register with no adder behind it. A count is at
       most 63, so the upper bits of the base and of the base plus one are
       formed from the node word beside the popcount and the carry of a
       six-bit add picks one, all in the count cycle (architecture, Field
       crossings).
     - ``unit/trie_stage`` and ``unit/trie_root`` (bases whose low six bits
       carry into the upper bits). The layout of S1 and the root at their
       shipped size was not made in this change.
   * - DR-49
     - A copy write that takes its word from the read in the slot directly
       ahead crosses the macro field twice in one cycle, and a copy write that
       takes it from the register instead, two slots behind its read, meets
       the write's bank. Case: an insert at rank 2 of an 8-word compact array,
       old and new block on the even bank. Read two ahead, every slot reads
       and writes one bank. Read three ahead, the write after the gap needs a
       word read four slots back, which a two-word register no longer holds.
     - medium-high
     - Copy writes take the register only, and the register shifts on each
       copy read. The copy runs in a bank-paired order in which every write
       takes the word read two slots before on the other bank, ``n + 2``
       slots, so the copy rows of the slot table stay as they were.
     - ``unit/trie_stage``, ``unit/vrf_result``, ``unit/update_trie`` (every
       array size, rank and bank), ``tb/slots_worst_shape``
   * - DR-50
     - The latency payback starts from 65 cycles, not 64. The
       specification's worst case (CTRL.MAINT_SHARE 16, 13 requests back to
       back after a pause of 3 cycles, four recirculated lookups at every
       16th request) already gives 65 cycles with no cycle added, 67 with S1
       at three cycles and 69 with S1 and S3.
     - high
     - One cycle is won on the recirculated path even with no stage cycle
       added, plus two for each stage that takes a third cycle, named in the
       specification before the RTL. The merge owes an idle slot only when
       the idle slots on their way cannot empty the merge FIFO, which brings
       that case to 59 cycles and the worst case of the search to 64. No
       stage takes a third cycle in this version. The queueing bound is
       searched again in the cycle model after any change of loop length.
     - ``tb/worst_queueing`` at 64 cycles or less and out of the known
       failures, the rate runs at both envelope limits, ``make queue-model``
   * - DR-51
     - The rule that a write takes its word from the write-data FIFO or the
       copy register contradicted the copy protocol as the Copy register
       section gave it. In a plain copy of two compact words in S1, slot 0
       reads old word 0 at cycle c, and slot 1 writes new word 0 at c + 1
       from the newest copy word, which at c + 1 is still on the tiles' OR.
       The write either forwards the RAM output across the other bank's
       field or takes a stale word.
     - low if the copy order of the Copy register section changes with or
       before the tiles, high if not
     - Field crossings states that a copy read runs at least two slots ahead
       of the write that takes its word and cites the Copy register section.
       The copy order there, and the forward in the trie stage, are changed
       with the copy register of the stage, and landed with the tiles.
     - ``unit/trie_stage`` with the copy order of the copy register change
   * - DR-52
     - The change said that no updater copies result arrays, but gave no other
       way for the old results to reach a new array, while the shape table, the
       result FIFO depth and the cover points still counted the old shifted
       result copy. Built as the old shifted copy under the new register, a
       result write would take a word not yet filled and corrupt the array
       with good parity.
     - high
     - The architecture now states what the updater does: it reads every word
       of the old result array back while it plans and writes the new array
       from the FIFO, so no result write takes a copy word. The two shape rows
       are derived again with up to 32 reads and 32 writes (Build 64), and
       the worst route update is not changed by them. The shifted result
       copy, at ``2w + 1`` slots, remains for the result stage alone.
     - ``unit/update_trie``, ``unit/vrf_result``, ``tb/copy_every_rank``
   * - DR-53
     - The register's shift and fill were ambiguous: filled literally into the
       newest place while a new copy read shifts the register, every copy
       write of the second newest word would take the word read before its
       own.
     - low
     - The architecture now says that a word arriving in a cycle in which
       another copy read passes the RAM goes straight to the second newest
       place, and to the newest otherwise.
     - ``unit/trie_stage`` (register compared with its model before every
       slot, copies back to back and with lookups between), ``unit/vrf_result``
   * - DR-54
     - A single word that neither the single list nor the top pointer can
       give splits a multi-word block, two slots for a two-word block. One
       such single puts the worst route update at 129 slots, fifteen at 131,
       over the 128 of the interface, and such states come under churn near
       the first NO_MEMORY.
     - high
     - Not fixed. Keeping every single list stocked needs refills made
       between commands with a budget of their own. The architecture and the
       interface give the bound with its condition and the figure of up to
       189 slots, and the README lists it.
     - none
   * - DR-55
     - A refill return could fill a register whose block had moved, after an
       undo or a push made while the read was out, and a block could then be
       handed out twice.
     - high
     - The architecture states the rule that the RTL keeps: no list of a
       memory changes while a refill read of it is out, and a held refill is
       formed again after every change. The allocator asserts it.
     - ``unit/alloc`` (every case, ``no_refill_during_change_a``; random
       churn with refills held back), ``make formal`` (``alloc``)
   * - DR-56
     - A growth in place of the large head or second block left its length
       register short, so a later split of it could take live words above it.
     - medium
     - The release writes the head's or the second block's length register
       when it grows that block, and the check read must give the length that
       the last word gave.
     - ``unit/alloc`` (large neighbours)
   * - DR-57
     - A delete also fails without any split, when an earlier delete took
       reserve words for a shorter array, and the interface still says that a
       delete never fails NO_MEMORY.
     - medium
     - The architecture gives both cases. The proposed relocation after the
       delete's completion needs a second build pass and state in the trie
       updater and is not built. The interface keeps the requirement, and the
       README lists the cases. DR-66 closes it.
     - none
   * - DR-58
     - Large blocks behind the second never hold the reserve, so two short
       pushes onto the large list can refuse every ordinary request at about
       64% occupancy. The rule before this change had the same limit.
     - medium
     - Not fixed. Counting blocks whose length has not been read brings back
       the exception of DR-44. The README lists it. DR-65 closes it outside
       the member RAM.
     - ``tb/alloc_fill`` (occupancy at the first NO_MEMORY)
   * - DR-59
     - A worst-shape update that fails at its last copy read spends more than
       128 slots, because its undo runs with the window closed.
     - medium
     - Not fixed. The slot table gives the undo, the architecture the failed
       update's 132 slots, and the README lists it.
     - none
   * - DR-60
     - Two pops of the large head in one memory could leave a head whose
       length was still unread, and its bad length had no rule.
     - low
     - A pop of the large head waits until the second block's length has been
       read, as the RTL does, so the head's length is always known.
     - ``unit/alloc`` (random churn, ``large_head_only_a``)
   * - DR-61
     - After a bad length drops the blocks behind the head, the kept head's
       link still names them and could bring them back.
     - low
     - No change. The count ends each list, so the link of its last block is
       never read. The architecture now says so.
     - ``unit/alloc`` (bad length of the second block)
   * - DR-62
     - The architecture counted the slot owed in the cycle before by "bubble_o
       high in the cycle before" without saying that ``bubble_o`` is decided
       in the cycle of the recirculation. Read as a registered ``bubble_o``,
       the owed slot is counted twice (recirculations at cycles x and x + 2,
       each with a slot from S0 and nothing else on the way: the FIFO holds 2
       with one idle slot coming), and the worst case returns to 65 cycles.
     - medium
     - The architecture now gives the timing: ``bubble_o`` is decided in the
       cycle of the recirculation, the scheduler issues the idle slot in the
       next cycle and shows it on ``slot_o`` in the one after, and the merge
       counts it from its own register of ``bubble_o`` in the first cycle and
       from the history from the second. The RTL and the model count it so,
       and an assertion checks the merge FIFO's count against the idle slots
       on their way in every cycle.
     - ``unit/sched`` (``bubble_o`` against its model in every cycle),
       ``merge_covered_a`` in every run, ``tb/worst_queueing``
   * - DR-63
     - The specification said that no command keeps a maintenance slot
       waiting in every cycle, so the search's 64-cycle case was not built.
       The ACL rule updater streams a slot whenever the scheduler grants one,
       and under dense lookups at a share of 16 it has one waiting throughout
       its scan.
     - medium
     - Partly fixed. The sentence is gone. ``tb/worst_queueing`` has a third
       run with the requests of the search's worst case (a pause of four
       cycles from cycle 22) and an ECMP write whose member writes wait for
       slots through most of the run, checked against the model's latencies
       and at most 64 cycles. Its worst lookup takes 62 cycles, because the
       member writes do not wait in every cycle. The 64-cycle case with an
       ACL scan was not built, for want of time, and the README lists it.
     - ``tb/worst_queueing``, its trace replayed by ``make queue-model``
   * - DR-64
     - The reset value of the merge's history of issued slots was not
       stated. Reset to "not idle", its check against the slot that S0
       delivers fires after every reset and the merge counts no idle slot on
       the way where five are.
     - low
     - Reset sets the history to idle and the register of ``bubble_o`` to 0,
       the state of the empty pipeline, and the architecture says so.
     - ``unit/sched`` (resets in mid-traffic with the assertions on), the
       top-level reset cases
   * - DR-65
     - Ordinary allocations were refused with a fifth to three fifths of a
       memory free. An ordinary request was served only while the gap or
       another free block held the reserve (high-water mark + 2), the mark
       never falls, and churn breaks free space into blocks shorter than that.
       In the reduced configuration, VRF 3, with 24 random IPv4 /8s, then adds
       of IPv6 /127s and of IPv4 /14s below the /8s until compact S2 is 70%
       used, then 68% adds and 32% deletes, the first NO_MEMORY came in
       compact S2 at 75.3% to 83.7% in 15 of 16 seeds (at 1,632 words, a
       25-word request with 416 words free, gap 25, reserve 36, every listed
       block 25 words or shorter), and in wide S1 at 39.5% in the 16th (a
       48-word request with 310 words free, gap 82, reserve 49).
     - high
     - The wide and compact RAMs and the root pool keep no reserve, and a
       request there is refused only when no block fits. The result RAM keeps
       its reserve (``h + 1``) in the gap alone, so an ordinary request served
       from a list is always served. The member RAM keeps no reserve either.
       The churn then still failed below 85% (DR-74).
     - ``tb/alloc_churn`` (the case above, four runs a seed, first NO_MEMORY
       at 85% or more of the memory that fails), ``tb/alloc_fill``,
       ``unit/alloc``, ``formal/alloc``
   * - DR-66
     - A route delete completed NO_MEMORY, which the interface rules out. With
       10 /8s in VRF 3, adds until six completed NO_MEMORY, then 150 rounds of
       a delete of a random /14 below one of the two fullest /8 nodes and an
       add, the delete of 54.116.0.0/14 failed NO_MEMORY (detail 13), its
       privileged 40-word request in compact S2 meeting 611 free words, gap
       34, longest listed block 39. No placement rule without moving a live
       array avoids it.
     - high
     - A delete whose canonical shape is refused runs again in the in-place
       form, which rewrites only the word of the node that holds the prefix
       and allocates nothing in a wide or compact RAM. A delete's request in
       the result RAM takes the gap, reserve included, and when it leaves the
       gap short of the reserve the new array is moved back into the
       delete's own old block after the commit has retired, so the gap holds
       the reserve at the end of every command. The worst delete with a move
       costs 121 slots.
     - ``tb/delete_full``, ``tb/fill_delete_compact``,
       ``tb/fill_delete_result``, ``tb/slots_release_count`` (slots of the
       worst delete with a move), ``unit/update_trie`` (in-place words and
       updates through them)
   * - DR-67
     - A delete's one-word result array taken from the top pointer was said to
       return to the gap on its release after the move, but a release in the
       single region was said to push the word on the single list. With the
       gap at the reserve of 33, deletes that shrink two-result nodes each
       leave it a word short, ordinary adds take the listed words, and a
       delete of one of 64 results of a root chunk is refused.
     - high
     - The release returns a single word at the top pointer to the gap, as
       the RTL did, and Release and Reserve and move now say so. Nothing is
       allocated in the result RAM between a delete's allocation and the
       release of its moved block.
     - ``unit/alloc`` (one word drawn from the top pointer),
       ``tb/fill_delete_result``
   * - DR-68
     - An ordinary result RAM request served from a list could raise the
       high-water mark with no check of the gap. With the mark at 20 and the
       gap at 21, two growths of one array to 21 words from split blocks and
       one of another from list 21 leave a delete of a 21-word array with
       neither a list block nor a gap of 22.
     - high
     - A request that raises the mark is served, from a list or the bump
       pointer, only while the gap holds the new reserve.
     - ``unit/alloc`` (raise from a list in the result RAM)
   * - DR-69
     - A delete run in place left the path of a removed long IPv6 route below
       its depth-10 node, so lookups into the covering /64 still
       recirculated, although the interface tied recirculation to routes
       longer than /67.
     - medium
     - The in-place form now follows the canonical steps up through chains
       and rewrites the highest compact node below a wide node or the root,
       releasing the words below it. A run hanging from a depth-10 node still
       leaves one word in pass 2, and the interface counts such a word in
       the definition of a recirculating lookup.
     - ``unit/update_trie`` (in-place deletes), ``tb/delete_full``
   * - DR-70
     - The words that the in-place form leaves are reclaimed only by an add
       into them or by a delete whose sibling read finds the empty leaf.
       Deleting the 64 tails of a node in a full compact S2 leaves 64 empty
       leaves, which every later copy of the array keeps.
     - medium
     - The in-place form releases every word below the node it rewrites,
       and the trims and cleanups of DR-79 to DR-85 remove the words it
       leaves at the end of an array. Deleting every route of the full
       memories of the two fill-delete cases frees all of them. An empty word left inside an array, below one
       that holds a route, stays until a trim or an update reaches it.
     - ``tb/fill_delete_wide``, ``tb/fill_delete_compact``,
       ``unit/update_trie`` (cleanups)
   * - DR-71
     - The architecture said that updates through in-place words come out
       canonical, but an add beside the empty leaf under a chain makes the
       chain wide with two children, one of them empty.
     - low
     - The architecture states which words the plan inspects (the walk and
       the one sibling read), that every other child counts as a node, and
       that rebuilt nodes holding such words are not canonical.
     - ``unit/update_trie`` (walker rules)
   * - DR-72
     - A refusal in the in-place form was not specified, so it could rerun
       for ever or complete NO_MEMORY.
     - low
     - The in-place form runs once. A refusal in it, impossible while the gap
       holds the result RAM's reserve, completes NO_MEMORY, and an assertion
       of the trie updater flags it.
     - ``in_place_served_a`` in every run
   * - DR-73
     - Rules left open: a parity error in the canonical attempt, which steps
       make the sibling read, whether the root stays while only in-place
       words are below it, where the move's releases are counted, their
       order, and what "no free block can hold the array" means.
     - low
     - The architecture gives each: a parity error completes PARITY with no
       rerun, the sibling read and the empty leaf are defined, the root
       stays while its child map is not empty, a command's figure includes
       its own releases, the new block is released before the old block's
       last word, and a block counts when it is listed or the gap and starts
       at an even address.
     - ``unit/update_trie``, ``tb/slots_release_count``
   * - DR-74
     - With no reserve in the node RAMs, the churn of DR-65 still gave its
       first NO_MEMORY at 74.9% to 77.0% of compact S2 (four runs, seed 2 of
       the team simulator). Small requests had closed the gap, and the blocks
       that growing arrays left behind were all a few words shorter than the
       arrays that grew next: 482 words free, gap 0, 29 listed blocks of 1 to
       23 words and 89 words off the lists when a 26-word request was refused.
     - high
     - A request of two words or more splits the smallest larger listed block
       before it takes the bump pointer, so the gap is kept for the requests
       that no listed block can serve. Single words keep their order, so the
       slot derivations stand. The same runs gave 89.3% to 89.7%.
     - ``tb/alloc_churn``, ``tb/alloc_churn_wide``, ``tb/alloc_fill``,
       ``make alloc-fill``
   * - DR-75
     - The change of DR-74 dropped the rule that a privileged request which
       would take a bump pointer into the reserve tries the larger lists
       first, and a delete's one-word result array could then take the top
       pointer and move back where it used to split a listed block.
     - low
     - The rule stays for a privileged single word, which tries the larger
       lists before the top pointer when the top pointer would take the
       reserve.
     - ``tb/delete_move_back``, ``unit/alloc``
   * - DR-76
     - The change of DR-74 gave as its reason that the gap is the longest free
       block, which is false when the gap is 0 or a large-list block is
       longer.
     - low
     - The architecture gives the reason as keeping the gap for the requests
       that no listed block can serve.
     - none (text)
   * - DR-77
     - The interface said that ECMP writes adding members leave up to 32
       words of the member RAM free for those that do not, and DR-65 that the
       member RAM keeps its rule, while the architecture gives the member RAM
       no reserve.
     - low
     - The interface and DR-65 say that the member RAM keeps no reserve and
       that an ECMP write can fail NO_MEMORY whatever it replaces.
     - ``tb/fill_delete_member``, ``unit/alloc`` (``case_member_full``)
   * - DR-78
     - DR-65 named 16 seeds of ``tb/alloc_churn`` as its coverage, which the
       case does not run, and the change of DR-74 was measured in compact S2
       alone, while wide S1 is where early refusals were seen before.
     - low
     - DR-65 names four runs a seed, and ``tb/alloc_churn_wide`` churns wide
       S1 to its first NO_MEMORY. ``tb/alloc_fill`` (six seeds) and ``make
       alloc-fill`` were run again on the change.
     - ``tb/alloc_churn_wide``, ``make figures`` (``alloc_fill``)
   * - DR-79
     - The in-place form left empty words in the arrays of wide nodes and root
       chunks that only a cleanup with room could remove, so a memory filled
       by deletes kept them: ``tb/fill_delete_compact`` ended with 1,950 empty
       leaves in compact S2 once every route was deleted (DR-70).
     - high
     - A word that holds nothing at the end of its parent's array is trimmed:
       the parent is rewritten in place with its bit cleared, and the words
       cut are released as one block (architecture, Trims).
     - ``tb/fill_delete_compact``, ``tb/fill_delete_wide``,
       ``unit/update_trie``
   * - DR-80
     - A wide node that a trim empties was never trimmed from its own parent,
       because the stop node was its child, so ``tb/fill_delete_wide`` kept
       its depth-1 wide words.
     - medium
     - The delete leaves its key, and a cleanup whose canonical shape is
       refused runs in the in-place form, which trims the emptied wide node
       and allocates nothing.
     - ``tb/fill_delete_wide``, ``unit/update_trie`` (cleanup run in place)
   * - DR-81
     - A wide node emptied in place below a chain was left with the chain
       above it, which blocked every later trim of its root chunk.
     - medium
     - Such a wide node goes as a compact node would, and the steps go on up
       through the chains to the stop node.
     - ``unit/update_trie`` (in-place deletes)
   * - DR-82
     - Canonical deletes, format changes and cleanups can leave an empty word
       at the end of an array, so a rule that trims only below the deleted
       child keeps it for ever.
     - medium
     - A trim reads the array from its top down, past the deleted child, to
       the first word that holds something. A canonical delete that takes
       the top child out of an array scans the words below it too. An empty
       word left inside an array, below one that holds a route, stays until
       a trim or an update reaches it (README, Known issues).
     - ``tb/fill_delete_compact``, ``unit/update_trie``
   * - DR-83
     - A trim can release a one-word block below the multi-word bump pointer,
       which fits no size list. On the single list a later release could
       absorb it while still listed, and released as a multi-word block it
       would cost 11 slots where the worst route update counts 1 (138 slots).
     - high
     - A one-word block below the multi-word bump pointer is released with
       one write, free with size 1 and off every list, and one that ends at
       the bump pointer returns to the gap.
     - ``unit/alloc`` (one-word release)
   * - DR-84
     - A cleanup started at the completion of a delete could run ahead of that
       delete's deferred frees and take the result RAM's reserve.
     - medium
     - A cleanup starts, as a command does, once the allocator is idle and
       every deferred free has been released.
     - ``tb/delete_move_back``, ``cleanup_after_completion_a``
   * - DR-85
     - Keys that found the queue full were dropped, and refused cleanups went
       back into the queue, so in a full memory the queue could not drain.
     - medium
     - Cleanups run ahead of the next command, whose first beat the port does
       not take while a key waits or a cleanup runs, and a refused cleanup
       runs in place instead of going back. The queue then holds one key.
     - ``tb/fill_delete_wide``, ``tb/slots_release_count``
   * - DR-86
     - Trim reads issued one at a time would take about 1,700 cycles for 63
       words, over the 1,150 cycles of an update at 500,000 a second.
     - medium
     - The first trim read goes alone and up to 16 follow once it has found
       an empty word. Reads past the deciding word count in the slots.
     - ``unit/update_trie`` (trims)
   * - DR-87
     - A trim read with bad parity had no rule, and completing the delete
       PARITY would make the route impossible to delete in a full memory.
     - medium
     - A word read with bad parity counts as holding something. The error
       raises ``IRQ_STATUS.UPDATE_PARITY`` and fails the delete only when the
       delete then copies the word.
     - ``unit/update_trie`` (bad trim read)
   * - DR-88
     - A trim could leave the root word with no child and no prefix, in use
       with ``root_valid`` set.
     - low
     - The commit is then the VRF entry with ``root_valid`` 0 and the default
       kept, and the root word is released.
     - ``unit/update_trie`` (root emptied), ``tb/fill_delete_compact``
   * - DR-89
     - The change released the result array of every trimmed wide word,
       although only the stop node's old result array exists, and a release
       from a trimmed word's ``result_base`` of 0 would free a live word.
     - low
     - Only the stop node's old result array is released. Trimmed words hold
       nothing and are released only as part of the trimmed block.
     - ``unit/update_trie``
   * - DR-90
     - Trimmed tails that start on the odd bank stand at the head of their
       size list, where a request of that size skips them.
     - low
     - Not fixed. Releases after merges already list such blocks, and the
       churn cases meet their figures in compact S2 with it.
     - ``tb/alloc_churn``
   * - DR-91
     - The change derived the in-place form with a trim at 130 slots, from
       costs that cannot occur together, and counted 62 trim reads where a
       64-word array needs 63.
     - low
     - The architecture derives the worst in-place delete with a trim at 102
       slots (107 with the allowance for the words below) and a canonical
       attempt that trims and is then refused at 99.
     - ``unit/update_trie``
   * - DR-92
     - A compactor moves a live array only into a free run at least as long,
       because the old array must stay readable until its parent's commit.
       Wide S1 of the reduced configuration at 70% with 14 arrays of 24 words,
       10-word runs between them and a 22-word gap moves nothing, and the next
       growth to 25 words is refused.
     - high
     - Not adopted. ``make alloc-model`` models one two-bank memory under the
       churn of ``tb/alloc_churn_wide``, over 16 seeds. A compactor that
       empties the lists of a 512-word memory and slides its arrays down from
       its lowest free run (even starts, staging into the gap, the top block
       moved into a hole when nothing else moves) raised the first refusal
       from 68.9%-77.3% to 84.4%-86.5%, two seeds under 85%, but with two
       VRFs, whose arrays come near 64 words, reached only 62.7%-75.4%. In
       2,048 words it gave 91.8%-94.4% with 16 VRFs and 76.3%-87.8% with 8.
       The last revision, which takes free runs off their lists one at a
       time and stops a pass after 1,024 slots, fared worse in the review's
       own copy of the model (three and twelve seeds under 85%), which is
       not kept.
     - ``tb/alloc_churn_wide`` (known failure)
   * - DR-93
     - A pass of the compactor finds the parents of the blocks it moves by
       reading every live word of the parent memories, once for every 16
       blocks swept. In the shipped configuration one refill of its block list
       reads 74,240 words for the result RAM and a pass of that RAM in
       capacity case A some 70 million, about 0.5 s with lookups in 77.6% of
       cycles, while no route command starts.
     - high
     - Not adopted. At 500,000 updates a second an update interval leaves
       257 maintenance slots, 128 of them the update's own. Keeping the
       parent of every block instead needs a pointer per block start in every
       allocatable memory, written again at every copy of a parent.
     - none
   * - DR-94
     - The sweep as first proposed took a run's last tag for its start,
       dropped listed runs below its start, slid blocks to odd starts, let
       staging shrink the gap below a reserve, overwrote live arrays after a
       free tag with bad parity, met unscanned single words and broken lists,
       wrote into words that a recirculated lookup could still read, lost
       blocks on an abandoned move, and could starve the memories of higher
       index and leave the hole it carried behind at a stop.
     - high
     - Fixes were given for each in the reviews of the revisions. The
       compactor was not adopted for DR-92 and DR-93.
     - none
   * - DR-95
     - A reserve in S1 for deletes of depth-11 children is spent by the first
       such delete. With two depth-10 nodes of 10 and 30 children and wide S1
       full, a shrink of the 10-word array takes the only holder, and the
       next shrink of the 30-word array is refused and runs in place.
     - high
     - Not adopted. Putting the reserve back by copying the shrunk array into
       its old block and committing again costs up to 66 slots more, up to
       166 for the delete, over the 128 of an update.
     - ``tb/delete_depth11_recirc`` (known failure)
   * - DR-96
     - A depth-10 node that a delete leaves with one child and no prefix
       becomes a tail in the canonical shape, which needs a longer compact
       array in S10 or S9. When that is refused the in-place form keeps the
       node wide over its last child, and lookups into that child recirculate
       although no route of the canonical shape makes them.
     - high
     - Not fixed. A reserve for such growths would be needed in every
       compact RAM. The interface counts such a node with the words that a
       delete run in place leaves below depth 10.
     - ``tb/delete_tail_collapse_recirc`` (known failure)
   * - DR-97
     - A reserve in S1 sized by a high-water mark of depth-11 arrays that
       never falls lowers the first refusal of the reduced configuration's
       wide S1. After one depth-10 node of 64 children it refuses 25-word
       arrays from 82.6%, and a mark of 30 lowered the model's figure for
       ``tb/alloc_churn_wide`` to 66.2% to 73.2%.
     - high
     - Not adopted. In 512 words the reserve that the deletes need and the
       85% target cannot both be held. In the shipped configuration the
       reserve would be at most 65 of 29,184 and 331,776 words.
     - none
   * - DR-98
     - A delete whose depth-10 node is to change format, refused in S10,
       runs in place and leaves its emptied depth-11 child as the empty
       leaf in the middle of the node's array, whatever the room in S1.
     - high
     - Not fixed. The in-place form would have to take the child out of the
       node's array with a privileged copy in S1, and so it depends on the
       reserve of DR-95 and DR-97.
     - ``tb/delete_refused_s10_recirc`` (known failure)
   * - DR-99
     - Header words take room that the capacity derivation did not count. In
       case A wide S2 holds 288 blocks of 65 words (each depth-1 node's 64
       children and a header), 18,720 words, and 287 lead words after odd
       blocks make it 19,007 (86.3%). Compact S1 in case B gains at least
       16,384 headers (89.3%), compact S3 in case A some 18,000 (about 90%)
       and wide S1 in case B at least 3,770 (96.7%).
     - high
     - Revision 2 makes every keyed block an even number of words, so no lead
       word follows one, and redoes the derivation with headers and pads,
       raising each depth to the next macro row that keeps 85%. Not built.
     - none yet
   * - DR-100
     - A full compaction pass holds every command. Compact S3 of case A has
       some 18,000 blocks, and a parse read, a walk and its return in series
       for each take some 450,000 cycles before anything moves. A full slide
       costs about 425,000 slots, 1.9 million cycles with lookups in 77.6%,
       and a 200,000-cycle window of the rate target holding such a pass
       completes no update.
     - high
     - Revision 2 compacts in steps of at most 80 slots, one after each
       command, with the pass state kept between steps and the block length
       in the header so that a block that stays needs no walk. Not built.
     - none yet
   * - DR-101
     - Blocks start on the even bank, so a slide leaves a free word after
       every block of odd length, and a pass never puts every free word in
       the gap. With 80 three-word blocks and a 62-word array in the reduced
       compact S2, adds stop at 140 free words with the gap near 61, and a
       delete that needs 64 words is refused and runs in place.
     - high
     - Every keyed block has an even length (a pad word after the array when
       needed), so it ends on the odd bank. Not built.
     - none yet
   * - DR-102
     - Deletes held to no reserve drain it. With compact S7 at the reserve,
       140 deletes that each turn a depth-17 wide node into a tail grow
       depth-16 compact arrays in compact S7 by one word each, and a later
       delete whose depth-7 node must become a tail there is refused, runs in
       place and leaves lookups recirculating as in DR-96.
     - high
     - Every request that grows a RAM's use, a delete's included, is held to
       the reserve, and a delete refused so takes its in-place form, which
       with compact forms allocates nothing there. Shrinks alone are not held.
     - none yet
   * - DR-103
     - A parity error in the copy back of a staged block ended the pass with
       the block's only copy above the multi-word bump pointer, where the
       next allocation from the gap would hand it out again. A stop right
       after a commit wrote the hole's tags into words that lookups in flight
       could still read.
     - high
     - Staging is a normal allocation and release, and the hole's tags are
       written only after the pass's last commit has retired. Not built.
     - none yet
   * - DR-104
     - A pass can stop at the same word every time: a header word with bad
       parity, which no lookup reads and nothing rewrites, or the header of
       an array that a trim cut whole, which its release left live.
     - medium
     - A trim that cuts a whole array releases it from its first header word.
       A parity error in a compactor read stops compaction of that RAM until
       reset, and the RAM then works as without it. Not built.
     - none yet
   * - DR-105
     - Header words cannot always ride in the first two slots of a copy: a
       three-word header needs three write ports, and the removal of rank 1
       from a three-word array with a two-word header reads both old words
       from bank 0. A fresh array has no copy to ride in.
     - low
     - The copy order lets a one-word header ride in every case, and longer
       headers and those of fresh arrays take a slot a word, counted in the
       slot table. The worst shape builds only one-word headers in copies.
     - none yet
   * - DR-106
     - Walks of the compactor to parents in pass 2 recirculate. At one walk
       every 50 cycles they take the queue past the envelope of the
       queueing model, which counts no such walks.
     - medium
     - Such walks are spaced at least 128 cycles apart and counted in the
       envelope with the walks of updates. Not built.
     - none yet
   * - DR-107
     - Wide S4 to S10 of the default configuration grow from 512 to 1,536
       words (28 macros, 1.8 Mbit an instance) for RAMs that hold at most 113
       words in the capacity cases.
     - low
     - Kept. The interface sets the 85% on the memory that fails, and a RAM
       that holds 64-word arrays needs some 1,372 words for it.
     - none yet
   * - DR-108
     - Words freed into the single list serve only single requests. With
       1,600 IPv6 /127s added and deleted in the reduced configuration, compact
       S4 holds some 1,600 free single words, and array adds there are refused
       at about 12% use.
     - high
     - Not fixed. Single words carry no key, so no compactor can move them,
       and a further revision must state the limit with its figure.
     - none
   * - DR-109
     - A node that an in-place delete turns into a chain may keep a child
       that shares its block with the removed one. Releasing nothing leaks
       the removed child's word, and releasing the block frees the kept
       child while it is live.
     - high
     - The words of each child array below and above the kept child are
       released as one block each, as a trim releases.
     - ``unit/update_trie``
   * - DR-110
     - The sibling read looked only at a compact child. A depth-10 node with
       a compact tail and a wide child reduced to a compact-form tail became
       a chain after the delete of the tail, with the canonical shape a tail,
       and lookups to the remaining prefix recirculated.
     - high
     - The off-path child is read from whichever array holds it, and a
       compact form is decoded as the compact word inside it.
     - ``unit/update_trie``
   * - DR-111
     - Keeping every node that a delete makes compact in its wide slot fills
       the wide RAMs. In the default configuration 512 depth-5 IPv6 nodes
       made wide by adds and reduced by deletes fill wide S5 while the table
       holds some 1,000 routes.
     - high
     - A compact form is written only by the in-place form, when the canonical
       delete was refused for room.
     - ``tb/delete_tail_collapse_recirc``
   * - DR-112
     - Every compact form has ``child_map`` and ``internal_map`` 0, so the
       trim's test for a word holding nothing would cut a compact-form tail
       below the removed child, and its route would be lost.
     - medium
     - A wide word holds nothing when ``compact_form`` is 0 and both maps are
       0, or when it is a compact form of the empty leaf.
     - ``unit/update_trie``
   * - DR-113
     - The walker accepted a compact form only where the compact format is
       canonical, so it failed a compact-form empty leaf that an in-place
       delete leaves where the canonical shape has no node.
     - low
     - The walker accepts a compact form wherever it accepts the same compact
       word.
     - top-level delete cases
   * - DR-114
     - A command whose request waits for the compactor waits for the rest of
       a pass. In compact S3 of case A some 18,000 blocks move one step at a
       time, the gap is spent within about 70 requests, and the next request
       no list serves waits some 1.4 million cycles with lookups in 77.6%.
     - high
     - Open. A waiting request is to be served from the bottom of the
       compactor's hole.
     - none
   * - DR-115
     - Steps that run while a command waits break what the command holds: a
       parse unlinks and absorbs a block the command has popped, or moves the
       array whose parent word the command will commit from its walk.
     - high
     - Open. A request that must wait fails the attempt, undoes its
       allocations and runs again from its walk.
     - none
   * - DR-116
     - The staging room is a count of free words, not a run. With a 66-word
       block above the first free words, 40 free runs of 4 words and the gap
       empty in the reduced wide S1, the pass cannot stage the block, and a
       command waiting for room waits for ever.
     - high
     - Open. The reserve is to be held in the gap alone, as in the result RAM.
     - none
   * - DR-117
     - A shrink is refused while the free words lie in short runs or in the
       compactor's hole, because a shrink does not wait. The delete runs in
       place and leaves a word that lookups recirculate into (DR-95).
     - high
     - Open, with DR-116.
     - none
   * - DR-118
     - Copying a chain's kept child into a single word allocates in the
       in-place form, and that allocation can be refused, so a delete would
       complete NO_MEMORY.
     - high
     - Open. One word of the gap is to be kept for this copy.
     - none
   * - DR-119
     - A release next to an empty hole (front equal to parse) merges with a
       listed block that the next parse step then absorbs, so the block is
       owned twice.
     - high
     - Open. No release merges with a neighbour that starts at the parse
       position or ends at the front.
     - none
   * - DR-120
     - A pad word written only by moves keeps a free tag after a build into a
       listed block, and the release beside it reads that tag. Writing every
       pad costs a slot that the worst shape does not have when both first
       reads of its copy are in the pad's bank (129 slots).
     - high
     - Open. The copy order is to leave a free port in each bank in its first
       two slots.
     - none
   * - DR-121
     - The parse unlinks blocks from a broken list, which no longer holds
       them, and its count wraps.
     - medium
     - Open. Compaction of a RAM is to stop while one of its lists is broken.
     - none
   * - DR-122
     - The capacity estimate is low. In case B wide S1 holds at least 3,768
       keyed blocks of 4 words, at least 31,973 words against the 29,184
       provisioned, and 85% needs 37,616. Pads add some 8,000 words to
       compact S1 and 9,000 to compact S3.
     - high
     - Open. The depths are to come from built tables with headers and pads.
     - none
   * - DR-123
     - One compactor step after every command and cleanup breaks the
       interval budget: a delete in place with a trim (107 slots), its
       cleanup (107) and two steps (80 each) need 374 slots against the 257
       of an update interval at 500,000 updates a second.
     - medium
     - Open. At most one step an interval, and none after a cleanup.
     - none
   * - DR-124
     - One soft error in a header word stops compaction of its RAM until
       reset, and the first refusal there falls back to the figures of DR-92.
     - medium
     - Open. The bad block is to be kept as a barrier and the pass resumed
       above it.
     - none
   * - DR-125
     - A waiting shrink can wait for ever in the third revision. With 69 free
       words in the sliding region no pass starts, and a shrink that the gap
       floor keeps out of the gap waits for steps that never run. Blocks
       freed below the front of a running pass are not in the next pass's
       start, so a later pass can end without gathering them.
     - high
     - Open. A waiting request is to start a pass in its own RAM, and the
       start of a pass is to take every free tag written below its parse.
     - none
   * - DR-126
     - Jumps of blocks one word longer than the hole take the gap below the
       floor: blocks of 4, 8, 16 and 32 words jump from a gap of 100 to one of
       40, and the 64-word block above fits neither hole nor gap, so the pass
       stops for good.
     - high
     - Open. Gap and hole together are to be held at the reserve for every
       allocation of a command, which raises the reserve to some 206 words
       and the wide RAMs to 2,048.
     - none
   * - DR-127
     - A compact-form chain leaves its kept child in a keyed block whose
       parent has no base field any more, and the header's length still
       covers the released siblings, so a pass that walks to it either
       corrupts the chain's pointer or stops there.
     - high
     - Open. The kept child is to become a block of its own with a header of
       its kind, and a compact-form leaf or tail is to release its block from
       the first header word.
     - none
   * - DR-128
     - A copy that changes the bank parity of an array and inserts or removes
       a word collides in the ascending order: an insert at rank 0 into a
       block one word further from the even bank reads and writes one bank in
       every slot from the third.
     - high
     - Open. A pad word is to keep the array's parity, or a second order is
       to be derived and checked for every case.
     - none
   * - DR-129
     - One parity error in a header word ends compaction of its RAM, and a
       request that counts as servable then waits for steps that never run.
     - high
     - Open. A bad header is to become a barrier that the pass steps over,
       and no request is to wait on a RAM whose compaction has stopped.
     - none
   * - DR-130
     - Waits and sliding cost break the rate. At the add limit of the default
       compact S3 a 40-word request waits some 145,000 slots for the parse to
       meet 40 free words, and at 85% every reclaimed word costs some 5.7
       words of moves, so updates that copy 64-word arrays sustain about
       270,000 a second.
     - high
     - Open. Released blocks are to be kept in registers for reuse by the
       next request that fits, passes triggered earlier and waits bounded.
     - none
   * - DR-131
     - Compactor walks to parents in pass 2 still recirculate without
       spacing, one every 100 to 130 cycles during a wait, outside the
       envelope that the queueing search covers.
     - medium
     - Open, as DR-106.
     - none
   * - DR-132
     - With the reserve flag and the refill grant registered, a path still
       crosses two channels: the reserve register of the plan choice runs
       through the parent's refill block into the class's refill request and
       on into the slot issue's grant register, and the release wait of step 4
       adds a path from the plan choice through the class's request into the
       release start. The plan choice's list query through a class's head mux
       back into the plan choice, and the slot issue's burst ready through a
       release or undo step into a class's list registers, cross two as well.
     - high
     - Open. Every term that blocks a refill is to be applied inside the slot
       issue, with the release engine's idle and the undo's activity
       registered, so that a class's refill request comes from its own
       registers, and the release start is to take registers alone.
     - none
   * - DR-133
     - The release wait of step 4 has no rule for when it falls. A deferred
       free whose release waits on a refill held for a carrier sets it, an
       allocation in the same memory then captures and holds the memory, the
       release never starts, and the next request of that memory waits for a
       refill that the register blocks, so its command never commits.
     - high
     - Open. The register is to be recomputed every cycle, set only while
       the refill request is the release's sole blocker, or dropped, since the
       trie updater lowers its carrier request when it issues the commit.
     - none
   * - DR-134
     - One cycle more per answer moves the end of the fixed command script of
       the allocator's proofs by about 13 cycles, so ``alloc/lists`` and
       ``alloc/release`` keep about one free cycle of their 14 and
       ``alloc/answer`` about 20 of its 33, too few for its request to reach
       the 24-cycle bound. The depths cannot grow by that much within the time
       limit.
     - high
     - Open. The script is to lose those cycles, or the proof is to start
       from the script's end state, and a cover is to show the script done by
       the depth less the free cycles.
     - none
   * - DR-135
     - In the cycle in which the claim is computed the reserve flag is still
       low, so the waiting memory's held refill can be taken by a carrier, and
       a refill or a release burst can load. Each such take costs about five
       cycles of the request's answer, with up to five lists of the memory.
     - medium
     - Open. The slot issue is to block the waiting memory's refill while its
       registered plan is fresh, served and not waiting.
     - none
   * - DR-136
     - The answer bound of 24 cycles is not derived again for the claim
       cycle, a refill delayed by a lost report, and refills of other memories
       loaded during a wait, which the checker's count of other refills no
       longer sees in their load cycle.
     - medium
     - Open. The worst count is to be written for today's rules and the new
       ones, and the checker is to count the slot issue's load.
     - none
   * - DR-137
     - The claim's equation is left open. If the claim does not fall when a
       release becomes pending, a claim set with no servable plan blocks the
       release start while the pending release blocks the capture.
     - medium
     - Open. The equation is to be written with the pending release among
       the terms that hold it.
     - none
   * - DR-138
     - The grant assertion of the class, relaxed for the registered grant, no
       longer checks a rider grant against the request of its own cycle, and
       the checks that no list changes during a refill do not cover the cycle
       of the registered grant.
     - low
     - Open. The two grants are to be checked apart, and the list checks
       extended to that cycle.
     - none
   * - DR-139
     - The registered acknowledge of lost-word reports reaches a class one
       cycle after its report was taken. If the class wrote a new report in
       the cycle of that pick, which a refill can finish only while a report
       waits behind those of lower memories, the acknowledge cleared the new
       report unreported.
     - medium
     - Fixed. A class keeps a report that it wrote in the cycle before an
       acknowledge, and ``lost_ack_held_a`` holds every acknowledge to a set
       report. The registered acknowledge and its mask are built; the rest of
       the proposal is not.
     - ``tb/lost_words_close`` and ``unit/alloc`` (the exact cycle is not
       reached by either)
   * - DR-140
     - Two depth-10 nodes of VRF 9 each hold 30 wide depth-11 children of a
       /70, a /71 and a /72, and wide S1 is filled by IPv4 /14 adds to its
       sixth NO_MEMORY. The deletes of the three routes of eight of the
       children run in place and leave the emptied words inside the two
       30-word arrays, so lookups below them recirculate (55 cycles, not 34)
       and lookups in 77.6% of cycles stall for some 7,600 of 20,000 cycles.
     - high
     - Vacant positions (Proposed change: vacant positions): the delete
       makes the emptied child's position vacant in its wide parent, so no
       lookup reaches the word that stays in the array. The node format and
       the lookups of S1 to S10 are built; the trie updater's part is not, so
       the fault stands.
     - ``tb/delete_depth11_recirc``, ``tb/delete_depth11_compact_recirc``,
       ``tb/vacancy_add_back``, ``tb/vacancy_trim``, ``tb/vacancy_cleanup``,
       ``tb/vacancy_conflict`` (known failures), ``unit/trie_stage``
   * - DR-141
     - A vacant word that keeps the stale content it held counts as a child
       in the shape of its parent. With ``P`` holding prefix ``A`` and tails
       at positions 3, 5 and 7, the in-place delete of 3 and canonical
       deletes of 5 and 7 make ``P`` a chain over the word of 3, and a lookup
       of the deleted route at 3 returns its result. Counted as a child, a
       vacancy also keeps a tail from rising into a depth-10 node, so its
       lookups recirculate where the canonical table ends them in pass 1.
     - high
     - Adopted in the proposal, not built: the in-place form writes ``S`` as
       the empty word of its array, as today, as the commit, and rewrites
       ``P`` with the position vacant after it, so a chain or copy that takes
       the word takes an empty one. Vacant positions would still count as
       children that hold nothing in shape decisions, as empty words in
       arrays do today, so the tail that cannot rise stays open.
     - none yet
   * - DR-142
     - A wide node at depth 11 whose last real child and prefix go while its
       compact array holds only vacancies is written with no child, no
       prefix and two vacant positions. It is not counted as holding
       nothing, so no cleanup or trim removes it from its depth-10 parent,
       and lookups into it recirculate.
     - medium
     - Not fixed. Counting such a word as holding nothing needs its vacant
       words released with it, which the in-place form does not do today.
     - none
   * - DR-143
     - A vacant word that keeps bad parity is taken by every later copy of
       its array, so each update that copies the array completes PARITY.
     - medium
     - Adopted with DR-141, not built: the vacant word is written with good
       parity as the empty word. A parity error that strikes it later is met
       by copies as one in any other word is.
     - none yet


Proposed change: registered handshakes of the allocator's blocks
----------------------------------------------------------------

This change was reviewed, with the findings DR-132 to DR-138, and its
registered acknowledge of lost-word reports is built with the fix of DR-139.
The registered reserve flag and refill grant are not built, because the
review showed two-channel paths, a deadlock and proofs that lose their free
cycles as written. It serves the layout of ``pnj_alloc`` with its units as
blocks, where the reports of lost words have no path from register to
register and the parent misses setup on a path that crosses it four times.
The figures are those of the README (Layout, The allocator).

Reports of lost words
~~~~~~~~~~~~~~~~~~~~~

Today ``pnj_alloc_lost`` picks the lowest memory whose ``lost_valid_o`` is set
and acknowledges it in the same cycle, and the class clears its report at the
next edge. The proposal registers the acknowledge in ``pnj_alloc_lost``. A
memory picked in cycle ``N`` has its acknowledge register set for cycle
``N + 1``, and is left out of the pick in that cycle, because its report is
still set there. The class clears its report at the end of ``N + 1``. Where
the class sets a new report in ``N + 1`` (``lost_calc_q`` takes precedence
over the acknowledge, as today), that report stays set and is picked in
``N + 2``. The words of a report are taken in the cycle of its pick, as
today, so ``lost_valid_o`` and ``lost_words_o`` of the allocator keep their
timing, and LOST_WORDS counts each report once.

The class keeps its report one cycle longer. It asks for no refill while a
report is set, so a refill after a lost report starts a cycle later, and the
allocator's busy flag stays set a cycle longer. Mutant row 76 stays on the
line that saturates the picked report's words.

Refill grant and reserve flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The failing path runs from a class's plan (``plan_ok_o``) into the capture of
``pnj_alloc_serve``, out as ``reserved_o``, through the parent's
``refill_block`` into the class's ``refill_req_o``, into the refill choice of
``pnj_alloc_issue`` and back out as ``refill_grant_o``. The proposal makes the
reserve flag and the refill grant registers:

#. The plan choice claims the slot issuer a cycle before it captures a plan.
   A claim is set where a capture is set today (``can_plan`` and a plan that
   is served or no release pending), and ``reserved_o`` is the OR of the
   claim, ``plan_valid_q`` and ``apply_valid_q``, all registers. The claim
   stays set while the request waits only for the slot issuer to empty, so
   that no release or undo burst can take the issuer in the cycle of each new
   claim, and falls when the plan can no longer be taken for any other
   reason. A plan is captured in a cycle where the claim is set and the
   capture conditions hold. Each answer takes one cycle more than today.
#. The slot issue registers the grant of a refill that it loads, so the class
   sees it a cycle after the read was loaded, and sets its busy flag a cycle
   later than today. The read leaves the issuer in the same cycle as today,
   so the return comes no later. Rider grants, which come from the
   maintenance slot issuer, stay as they are. A memory whose registered grant
   is set is left out of the rider candidates in that cycle, because its
   request can still be up there.
#. Every rule that waits on ``refill_busy`` of a memory today also waits on
   its registered grant: the capture of a plan in that memory, the undo
   (``wait_i`` of ``pnj_alloc_relist``) and the start of a release.
#. A release could start in the cycle in which the issue loads a refill of
   the same memory, which today's combinational grant prevents. A release
   start therefore also waits while the memory's refill request is up. So
   that a request held for a carrier slot does not hold the release back
   until the riding window closes, a release that waits for that reason sets
   a register that blocks the memory's refill requests (``refill_block``),
   and it starts once the request has fallen.
#. The class accepts a grant whose request fell in the cycle of the grant.
   Its assertion ``refill_grant_a`` then checks the request of the cycle
   before the grant.

With these registers, a path leaves the class's plan registers into the
plan choice's capture, the plan choice's reserve register through the
parent's block logic and the class's request into the issue's grant
register, and the grant register into the class.

Questions for the review
~~~~~~~~~~~~~~~~~~~~~~~~

* Whether any list of a memory can change, or its return be routed to the
  release engine, while its registered grant is set and its busy flag is not
  yet.
* Whether a claim can be held against a slot issuer that never empties, or
  released and set again without end while release or undo bursts take the
  issuer.
* The answer bound of 24 cycles (verification plan, Formal properties) with one
  cycle more per answer and a cycle of waiting on a grant in flight.
* Whether releases waiting on held refills change the slot counts of the
  architecture (Slot cost of a route update) or ``MAX_UPDATE_SLOTS``.
* The allocator's formal tasks (``alloc/lists``, ``alloc/answer``), whose
  fixed start counts cycles that this change moves.

Proposed change: vacant positions
---------------------------------

This change mends DR-140 without room in the node RAMs. A wide node marks a
position vacant with ``child_map`` clear and ``compact_map`` set, and its new
bit ``vacant_compact`` names the array that holds the vacant word. The format
and the lookups of S1 to S10 are built (architecture, Node formats and
Addressing). The trie updater's part, below, is not built, so no update
writes a vacant position yet.

#. In the in-place form of a route delete, when the stop node ``S`` is left
   holding nothing, no trim cuts it and its parent ``P`` is a wide node that
   has no vacant position or has them in the array of ``S``, ``S`` is written
   as the empty word of its array as today and that write is the commit.
   ``P`` is then rewritten in place with the position of ``S`` vacant. Where
   ``P`` is the root or has vacancies in the other array, the form stays as
   today.
#. The updater reads a vacant position as a child that holds nothing of its
   array's kind. A walk slot is to follow a vacant position into its word,
   which always holds the empty word, so that the walk returns it as today.
   The built lookups of S1 to S10 end a walk slot at a vacant position as
   they end a lookup, so this needs a change in the stages as well.
#. Every wide word that the updater writes keeps each vacant position off
   its path as it was. The position on the path becomes an ordinary child
   when the update leaves something there, and leaves both maps when the
   plan removes its word. ``vacant_compact`` is cleared where no vacancy is
   left.
#. When the commit of a plan would be the in-place write of the word at a
   vacant position, that word is written ahead of the commit, and ``P``
   rewritten in place with the position made an ordinary child is the
   commit.
#. A cleanup whose in-place form would only make an already vacant position
   vacant rewrites nothing and drops its key.

The walk that follows vacant positions and the ordering of rule 1 answer
DR-141 and DR-143. DR-142 stays open in this form.
