Interface specification
=======================

``pnj_lpm`` is a route and ACL lookup engine for one slice of an edge router.
Lookups arrive on a valid/ready stream, up to one per clock, and leave in
request order on a second valid/ready stream. Table changes arrive as commands
on an AXI4-Stream slave and are applied by the block itself, each command
returning one completion beat. Configuration, counters and error capture are
reached over APB. This document defines everything that can be observed at
these ports and registers. It is the reference for the C model and the
top-level testbench, and where it disagrees with the RTL this document decides
which one is fixed.

Bit numbering is little-endian: bit 0 is the least significant bit of a field.
A packed field ``a[m:n]`` runs from bit ``m`` down to bit ``n``.

Clock and reset
---------------

The block has one clock domain and one reset.

======== ===== ========================================================
Port     Dir   Description
======== ===== ========================================================
clk_i    in    Clock, 575 MHz in the reference flow. APB runs on it too.
rst_ni   in    Active-low reset. Assertion is asynchronous, deassertion
               is synchronized inside the block by two flops.
======== ===== ========================================================

The internal reset ends on the second rising edge of ``clk_i`` after
``rst_ni`` rises. The first cycle after that edge is called the first cycle
after reset in this document. Behaviour during and after reset, including a
reset in mid-traffic, is given under `Reset`_.

Top-level ports
---------------

============= ===== ======= ==============================================
Port          Dir   Width   Description
============= ===== ======= ==============================================
req_valid_i   in    1       lookup request valid
req_ready_o   out   1       lookup request ready
req_i         in    331     lookup request, ``lookup_req_t``
rsp_valid_o   out   1       lookup response valid
rsp_ready_i   in    1       lookup response ready
rsp_o         out   59      lookup response, ``lookup_rsp_t``
cmd_tvalid_i  in    1       command stream TVALID
cmd_tready_o  out   1       command stream TREADY
cmd_tdata_i   in    64      command stream TDATA
cmd_tlast_i   in    1       command stream TLAST, marks the last beat
cpl_tvalid_o  out   1       completion stream TVALID
cpl_tready_i  in    1       completion stream TREADY
cpl_tdata_o   out   64      completion stream TDATA
cpl_tlast_o   out   1       completion stream TLAST, always 1
apb_psel_i    in    1       APB select
apb_penable_i in    1       APB enable
apb_pwrite_i  in    1       APB write
apb_paddr_i   in    12      APB byte address
apb_pwdata_i  in    32      APB write data
apb_prdata_o  out   32      APB read data
apb_pready_o  out   1       APB ready
apb_pslverr_o out   1       APB slave error
irq_o         out   1       level interrupt, active high
============= ===== ======= ==============================================

All four streams follow the valid/ready rule: a transfer happens in a cycle
in which valid and ready are both high, and once valid is raised the payload
is held stable and valid stays high until the transfer. The block never lowers
``rsp_valid_o`` or ``cpl_tvalid_o`` before the transfer, and does not rely on
the sender keeping ``req_valid_i`` or ``cmd_tvalid_i`` high. ``req_ready_o``
and ``cmd_tready_o`` may depend on internal state only, never on the valid
inputs in the same cycle. The command and completion streams are AXI4-Stream
with only TDATA and TLAST. TKEEP, TSTRB, TID, TDEST and TUSER are not present.

Lookup request
--------------

============ ========= ======================================================
Field        Bits      Description
============ ========= ======================================================
tag          330:315   returned unchanged in the response
vrf          314:303   VRF, 0 to 4,095
family       302       0 IPv4, 1 IPv6
src_addr     301:174   source address
dst_addr     173:46    destination address, the route lookup key
protocol     45:38     IP protocol
src_port     37:22     source port
dst_port     21:6      destination port
dscp         5:0       DSCP
============ ========= ======================================================

An IPv4 address sits in bits 31:0 of its 128-bit field. For an IPv4 request
bits 127:32 of both address fields are ignored everywhere: by the route and
host lookups, by the ACL and by the ECMP hash, which takes them as zero.
Ports and protocol are used as given whatever the protocol, because the block
does not parse packets.

Lookup response
---------------

============ ======= ========================================================
Field        Bits    Description
============ ======= ========================================================
tag          58:43   tag of the request
route_hit    42      a route or host route matched and resolved to a next hop
next_hop     41:28   next-hop index, 0 when ``route_hit`` is 0
match_len    27:20   length of the matched route, 0 when ``route_hit`` is 0
acl_hit      19      an ACL rule matched
acl_rule     18:9    index of the matching rule, 0 when ``acl_hit`` is 0
acl_action   8:1     action of that rule, 0 when ``acl_hit`` is 0
parity_error 0       the lookup read at least one word with bad parity
============ ======= ========================================================

Every accepted request produces exactly one response, and responses leave in
the order their requests were accepted. ``rsp_ready_i`` may be held low for
any time. Admission into the pipeline needs one of 128 reorder credits,
the next-hop resolver keeps room for every lookup it takes in its 8-entry
response FIFO, and the 16-entry input FIFO holds requests waiting for
admission. A credit is taken when a slot is admitted and returned when its
entry retires into the resolver, so the admission register holds no request
beyond the 128. Backpressure on the response stream therefore reaches
``req_ready_o`` once 151 or 152 requests are accepted and not answered (16 in
the input FIFO, 128 holding credits and 7 or 8 in the resolver), and a
response is never lost. The resolver stops at 7 when the last retirement
before the stall did not follow another one in the cycle before, because its
room is registered and keeps an entry spare for a retirement that the reorder
buffer has already registered.

Lookup semantics
----------------

Routes
~~~~~~

Routes are kept per VRF and family. A route is a prefix of length 0 to 32
(IPv4) or 0 to 127 (IPv6) with a result. The /0 route of a VRF and family is
its default. A result is either a next-hop index (14 bits) or an ECMP group
(10 bits).

The route answer for a request is found in this order:

#. If the host table holds the key (VRF, family, destination address), the
   host route is the match and its length is 32 for IPv4 or 128 for IPv6.
   This holds even when the route table has a /32 for the same IPv4 address.
#. Otherwise the longest route of the VRF and family that contains the
   destination address is the match, the default route included, whose length
   is 0.
#. Otherwise the route lookup misses.

The result of the match is then resolved. A next-hop result gives that next
hop. An ECMP result gives one member of the group, chosen as described below.
An ECMP result whose group is empty, or was never written, gives a route miss:
the lookup does not fall back to a shorter route. A route miss sets
``route_hit``, ``next_hop`` and ``match_len`` to 0.

ECMP member choice
~~~~~~~~~~~~~~~~~~

The hash is a CRC-16 with polynomial 0x1021, no input or output reflection,
no final XOR, and initial value ``HASH_SEED[15:0]``. It runs over 37 bytes,
each byte most significant bit first, in this order: the destination address
(16 bytes, most significant byte first), the source address (16 bytes),
protocol (1 byte), source port (2 bytes, most significant first) and
destination port (2 bytes). For IPv4 the upper 12 bytes of each address are
zero. With seed 0xFFFF this CRC of the ASCII string ``123456789`` is 0x29B1.

For a group of ``count`` members (1 to 64) the member chosen is number
``(hash * count) >> 16`` of the group, counted from 0 in the order the members
were written.

Worked example, with ``HASH_SEED`` at its reset value 0xFFFF. An IPv4 request
with destination 192.0.2.1, source 198.51.100.7, protocol 6, source port
49152 and destination port 443 hashes these 37 bytes (hexadecimal)::

    00000000 00000000 00000000 c0000201
    00000000 00000000 00000000 c6336407
    06 c000 01bb

The hash is 0x7720. In a group of 5 members, ``0x7720 * 5 = 0x253A0`` and
member 2 is chosen. In a group of 64 members member 29 is chosen. With seed
0x1234 the same request hashes to 0xE7B2 and chooses member 4 of 5. An IPv6
request with destination 2001:db8::1, source 2001:db8:1::2, protocol 17,
source port 1024 and destination port 53 hashes to 0x8907 with seed 0xFFFF
and chooses member 2 of 5 and member 34 of 64.

ACL
~~~

The ACL holds up to 1,024 rules, indexed 0 to 1,023. A rule has a source
prefix, a destination prefix, a source port range, a destination port range,
a protocol, a DSCP and an 8-bit action. A lookup matches a valid rule when
all six fields match:

* Addresses are compared as 128-bit values. An IPv4 address ``a`` is taken as
  the IPv4-mapped IPv6 address ``::ffff:a``, and an IPv4 rule prefix of length
  ``l`` as the prefix ``::ffff:a/(96+l)``. An address matches a prefix when
  their first bits, as many as the prefix length, are equal.
* A port matches when ``lo <= port <= hi``.
* Protocol and DSCP match when the rule says any, or when they are equal.

The family of a request plays no other part. An IPv6 rule whose prefix covers
``::ffff:0:0/96`` therefore also matches IPv4 requests, and an IPv4 rule also
matches IPv6 requests whose address lies in ``::ffff:0:0/96``.

The ACL answer is the valid matching rule with the lowest index, and its
action. With no valid matching rule ``acl_hit``, ``acl_rule`` and
``acl_action`` are 0. The ACL answer does not depend on the route answer.

Parity errors
~~~~~~~~~~~~~

Every table word carries a parity bit. A word that a lookup reads with bad
parity is treated as empty by that lookup, and the response has
``parity_error`` set:

============================= ==============================================
Word with bad parity          Outcome for the lookup
============================= ==============================================
VRF entry                     no route and no default for that VRF and family
trie node                     no prefix matches in that node and the walk
                              goes no deeper; the longest match found above
                              it, or the default, is the route match
result word                   route miss
ECMP group or member word     route miss
host bucket                   no host hit from that bucket; the other way and
                              the stash still count
any ACL word                  ACL miss
============================= ==============================================

A lookup reads the VRF entry, one node per trie stage down its path (the walk
ends at the first stage with no child on the path, or at a tail node), the
result word of its longest trie match unless that result is held inline, both
host buckets, every ACL word on its classification path, the group word of an
ECMP result and, for a non-empty group, one member word. The ACL action word
is read only when a rule matches. A lookup sets ``parity_error`` exactly when
one of the words it reads has bad parity. Each such read also counts in
``PARITY_COUNT`` of its memory and raises ``IRQ_STATUS.LOOKUP_PARITY``, except
in the host table and the ACL. In the host table a lookup counts at most once
per way. The stash counts in memory 25, at the address of its lowest bad entry
(just past the buckets of way 0), and only when the lookup's bucket in way 0
is good. In the ACL a lookup counts once, in the lowest memory id among the
ACL words it read with bad parity, and the action word is not read. Only a
lookup counts, and the update engine reports its own parity errors through
completions.

Commands
--------

Framing
~~~~~~~

A command is one or more 64-bit beats ending with the beat that has TLAST
set. The first beat is the header:

========= ======= ==================================================
Field     Bits    Description
========= ======= ==================================================
opcode    63:56   command opcode
cmd_id    55:40   returned unchanged in the completion
body      39:0    opcode-specific, below
========= ======= ==================================================

============== ====== =============================================
Command        Opcode Beats
============== ====== =============================================
route add      0x01   IPv4 2, IPv6 3
route delete   0x02   IPv4 2, IPv6 3
host add       0x03   IPv4 2, IPv6 3
host delete    0x04   IPv4 2, IPv6 3
ACL write      0x05   7
ACL delete     0x06   1
ECMP write     0x07   1 + ceil(count / 4)
============== ====== =============================================

Commands are executed one at a time in arrival order. The block may hold
``cmd_tready_o`` low between beats for any time, for instance while a
previous command completes or while the engine removes words that a route
delete left holding no route (see Command outcomes).

Route and host commands
~~~~~~~~~~~~~~~~~~~~~~~

Header body:

=========== ======= =====================================================
Field       Bits    Description
=========== ======= =====================================================
family      39      0 IPv4, 1 IPv6
vrf         38:27   VRF
length      26:19   prefix length
reserved    18:15   must be 0
ecmp        14      result is an ECMP group
value       13:0    next-hop index, or group in bits 9:0 when ``ecmp`` is 1
=========== ======= =====================================================

Later beats carry the prefix. IPv4: beat 1 bits 31:0 hold the prefix and bits
63:32 must be 0. IPv6: beat 1 holds prefix bits 127:64 and beat 2 bits 63:0.
The prefix is left-aligned in its address: an IPv4 /24 for 10.1.2.0 is
``0x0A010200``.

Route add and route delete take lengths 0 to 32 (IPv4) or 0 to 127 (IPv6).
Host add and host delete take exactly length 32 (IPv4) or 128 (IPv6). The
result field of a route delete or host delete must be 0.

ACL commands
~~~~~~~~~~~~

ACL write header body:

=========== ======= ======================================================
Field       Bits    Description
=========== ======= ======================================================
rule        39:30   rule index
action      29:22   action returned on a match
family      21      0 IPv4 addresses, 1 IPv6 addresses
proto_any   20      protocol matches any value
protocol    19:12   protocol, ignored when ``proto_any`` is 1
dscp_any    11      DSCP matches any value
dscp        10:5    DSCP, ignored when ``dscp_any`` is 1
reserved    4:0     must be 0
=========== ======= ======================================================

====== ====================================================================
Beat   Content
====== ====================================================================
1      source port low 63:48, source port high 47:32, destination port low
       31:16, destination port high 15:0
2      source prefix length 15:8, destination prefix length 7:0, bits
       63:16 must be 0
3, 4   source prefix, bits 127:64 in beat 3 and 63:0 in beat 4
5, 6   destination prefix, bits 127:64 in beat 5 and 63:0 in beat 6
====== ====================================================================

Prefix lengths are 0 to 32 for an IPv4 rule and 0 to 128 for an IPv6 rule. An
IPv4 prefix sits in bits 31:0 of beats 4 and 6, and beats 3 and 5 and bits
63:32 of beats 4 and 6 must then be 0.

ACL delete is a header alone, with the rule index in bits 39:30 and bits 29:0
at 0.

ECMP write
~~~~~~~~~~

Header body:

=========== ======= ======================================================
Field       Bits    Description
=========== ======= ======================================================
group       39:30   group, 0 to 1,023
count       29:23   number of members, 0 to 64; 0 empties the group
reserved    22:0    must be 0
=========== ======= ======================================================

Member ``i`` (0 to count-1) is in beat ``1 + i / 4``, bits
``16*(i%4)+13 : 16*(i%4)``. Bits ``16*(i%4)+15 : 16*(i%4)+14`` of each member
lane, and every lane of the last beat past the last member, must be 0.

Completion beat
~~~~~~~~~~~~~~~

Every command, malformed ones included, produces exactly one completion beat,
in command order, with TLAST set. The completion is presented no earlier than
the cycle after the command's last beat (the beat with TLAST) was accepted,
also when the command is known to be malformed from an earlier beat.

=========== ======= =======================================================
Field       Bits    Description
=========== ======= =======================================================
reserved    63:48   0
detail      47:40   reason for MALFORMED, memory id for NO_MEMORY and
                    PARITY, otherwise 0
reserved    39:36   0
status      35:32   status code
cmd_id      31:16   ``cmd_id`` of the header
opcode      15:8    opcode of the header as received
reserved    7:0     0
=========== ======= =======================================================

Status codes
~~~~~~~~~~~~

=== ============ ===========================================================
Val Name         Meaning
=== ============ ===========================================================
0   OK           the command took effect
1   MALFORMED    the command was refused for its encoding; ``detail`` gives
                 the reason
2   NOT_FOUND    delete of a route, host route or ACL rule that is absent
3   NO_MEMORY    an allocation failed; ``detail`` is the memory id
4   TABLE_FULL   host table and stash full, or an ACL field past 512 classes
5   IN_USE       ACL write to a rule index that is valid
6   PARITY       a read made by the command met bad parity; ``detail`` is
                 the memory id of the first such read
7   UNSUPPORTED  reserved for a configuration that leaves out a command
                 kind; every kind is built, so it is never returned
=== ============ ===========================================================

Every status other than OK leaves every table exactly as it was before the
command. The exceptions are an ACL rule write that meets a second parity error
and the ACL rule delete, both described below.

Malformed commands
~~~~~~~~~~~~~~~~~~

A malformed command completes MALFORMED with a reason in ``detail``, and every
beat up to and including the next TLAST is taken and dropped. When several
reasons apply, the lowest reason code is reported.

=== ============ ===========================================================
Val Reason       Case
=== ============ ===========================================================
1   OPCODE       opcode not in the command table
2   BEATS        TLAST on a beat other than the expected last one: early
                 TLAST completes at that beat; a late TLAST makes the
                 command drop beats until it arrives
3   LENGTH       route length over 32 (IPv4) or 127 (IPv6); host route
                 length other than 32 (IPv4) or 128 (IPv6); ACL prefix
                 length over 32 (IPv4) or 128 (IPv6)
4   HOST_BITS    prefix bits set past the prefix length, in a route, host
                 or ACL prefix
5   RESERVED     a field marked "must be 0" is not 0, including the result
                 of a route or host delete, the upper address bits of an
                 IPv4 prefix, the upper two bits of a member lane and unused
                 member lanes
6   COUNT        ECMP member count over 64
7   PORT_RANGE   a port range with low above high
8   INDEX        a route or host add whose ECMP group (``value``) is 1,024 or
                 more
=== ============ ===========================================================

The beat count check applies only to a known opcode and, for an ECMP write,
to a count of at most 64. An ECMP write with a count over 64 is dropped to
TLAST and reports COUNT, or RESERVED when header bits 22:0 are not 0, and its
later beats are not checked. Checks on fields of beats that never arrived,
because TLAST came early, are not made. No state changes for a malformed
command.

Command outcomes
~~~~~~~~~~~~~~~~

Route add
    Adds the route, or replaces the result of an existing route with the same
    VRF, family, length and prefix, and completes OK. Length 0 sets the
    default. May fail NO_MEMORY or PARITY.

Route delete
    Removes the route and completes OK, or completes NOT_FOUND. Length 0
    removes the default. A delete never fails NO_MEMORY. A delete for whose
    rebuilt nodes the node memories have no room rewrites the node words on
    its path in place and may leave a word that holds no route. Such a word
    stays in use, and counts in OCCUPANCY, until a later delete cuts it from
    the end of its array, the engine removes it, or an update on its path
    reuses it. After such a delete, and after one that leaves a node holding
    no route, the engine removes what it can before it takes the first beat
    of the next command. A word with bad parity that a delete reads only to
    find the words holding no route counts as holding one and raises
    ``IRQ_STATUS.UPDATE_PARITY``, and the delete completes PARITY only when
    it then copies that word.

Host add
    Adds the host route or replaces its result, OK. A new key with the host
    table and stash full completes TABLE_FULL. May fail PARITY.

Host delete
    Removes the host route, OK, or NOT_FOUND.

ACL rule write
    Writes an invalid rule and makes it valid, OK. A valid index completes
    IN_USE, so a replacement is a delete followed by a write. A write that
    would take any field past 512 classes completes TABLE_FULL. May fail
    PARITY. A second parity error met in a boundary move or release while a
    failed write is being undone ends the undo, and the write completes
    PARITY with the memory id of the first error. The field being undone may
    then keep some of the rule's boundaries, hold one boundary in two adjacent
    ranks, and keep the rule's bit in some class vectors. None of these
    changes a lookup answer, but each kept boundary counts against the 511 of
    its field until reset.

ACL rule delete
    Makes the rule invalid and clears its bit in every class vector in use,
    OK, or NOT_FOUND for an invalid rule. Every ACL word the delete uses is
    read and checked before the rule is made invalid, so a parity error found
    then completes PARITY with nothing changed. The rule-valid bit is cleared
    first and the class vectors are written after it, so a lookup sees the
    rule wholly or not at all. A parity error met after the rule-valid bit is
    cleared completes OK and raises ``IRQ_STATUS.UPDATE_PARITY``. Met in the
    release of a boundary, it leaves that boundary in place, unused. The
    rule's bit is still cleared in every class vector in use, in a word with
    bad parity as well, which keeps its bad parity. Neither changes any lookup
    answer.

ECMP write
    Replaces the members of the group, or empties it for a count of 0, OK.
    May fail NO_MEMORY (member memory) or PARITY.

An add of a route whose ECMP group is empty or unwritten is accepted, and such a
route gives a route miss until the group is written.

Ordering
--------

Lookups and updates
~~~~~~~~~~~~~~~~~~~

An update takes effect at one instant, its commit. Every lookup sees the
table either wholly before or wholly after each update, never a mix, and an
address that both versions route the same way never misses while the update
is in flight. The block applies updates in command order, so the set of
updates a lookup sees is always a leading part of that order.

A command's completion is presented only after every maintenance slot
issued for it, its commit included, has been admitted into the pipeline.
Lookups are admitted in the order they are accepted, so every lookup accepted
after the completion appears follows the commit and sees the update. For checking, an update is in flight for a lookup when the update's first
command beat was accepted before the lookup's response was transferred, and
the update's completion beat was not yet presented (``cpl_tvalid_o``) when
the lookup's request was accepted. A lookup's answer is correct when it equals
the answer of the table with every earlier update applied, every later update
not applied, and each in-flight update either applied or not, chosen
independently per update. Route, host, ACL and ECMP answers are judged
together with one choice per update.

Cases that meet on one address or resource:

============================== =============================================
Case                           Outcome
============================== =============================================
lookup during a route add or   before or after the update; addresses
delete                         outside the changed prefix are unaffected
add then delete of one prefix  executed in order; the delete completes OK
back to back                   and lookups see neither, the add, or both
route add of an existing       result replaced in one write, OK; a lookup
prefix                         sees the old or the new result
delete of the default under    lookups see the default or not; an address
traffic                        covered by another route never misses
ACL write to a valid index     IN_USE, nothing changes
ACL write or delete under      lookups see the rule or not; no other rule's
traffic                        matches change at any point
ECMP write while lookups use   each lookup uses the old members and count
the group                      or the new ones, never a mix
host route and trie /32 for    the host route wins while it exists; after
one address                    its delete the trie /32 matches
recirculated IPv6 lookup       before or after the update, as any other
during a change in its         lookup
subtree
============================== =============================================

Where the order is free
~~~~~~~~~~~~~~~~~~~~~~~

The response stream and the completion stream are not ordered against each
other. A counter or status bit changes at most 16 cycles after the event it
counts, but every counter is exact once the block has been idle for 200
cycles. The order in which parity errors of one cycle are captured in
``ERR_MEM`` follows the memory id, lowest first.

Registers
---------

APB transfers complete without wait states once the block is out of reset.
``apb_pready_o`` is low while the internal reset is asserted, so a transfer
started then waits. Because the block takes the read value and the error
flag in a cycle of its own before the access completes, a transfer held
through the reset completes in the second cycle after reset, with one wait
state. Registers are 32 bits at byte addresses, and
``apb_paddr_i[1:0]`` is ignored. Unmapped addresses read 0, ignore writes and
respond with ``apb_pslverr_o`` high. Writes to read-only registers other than
counters are ignored without error. Reserved bits read 0.

================== ================= ============ ==============================
Address            Name              Access       Fields
================== ================= ============ ==============================
0x000              ID                RO           0x504E4A01
0x004              CTRL              RW           7:0 MAINT_SHARE, reset 0x10
0x008              HASH_SEED         RW           15:0 SEED, reset 0xFFFF
0x00C              STATUS            RO           0 SWEEP_DONE, 1 ENGINE_BUSY
0x010              IRQ_STATUS        W1C          0 LOOKUP_PARITY, 1 CMD_FAILED,
                                                  2 LOST_WORDS, 3 UPDATE_PARITY
0x014              IRQ_ENABLE        RW           bits as IRQ_STATUS, reset 0
0x018              ERR_MEM           RO           31 VALID, 6:0 MEM
0x01C              ERR_ADDR          RO           18:0 ADDR
0x020              LOOKUPS           RO, WC       requests accepted
0x024              STALL_CYCLES      RO, WC       cycles stalled after the sweep
0x028              RECIRCULATIONS    RO, WC       lookups recirculated
0x02C              LOST_WORDS        RO           free words lost to link errors
0x030              MAX_UPDATE_SLOTS  RO, WC       most slots of one command
0x034              LAST_UPDATE_SLOTS RO           slots of the last command
0x040 + 4s         CMD_COUNT         RO, WC       completions with status s,
                                                  s < 8
0x100 + 4m         PARITY_COUNT      RO, WC       lookup parity errors in
                                                  memory m, m < 78
0x400 + 4a         OCCUPANCY         RO           words in use in allocatable
                                                  memory a, a < 23
================== ================= ============ ==============================

WC marks a counter that any write clears, whatever the data. Counters are 32
bits and saturate at 0xFFFFFFFF. Every register resets to 0 unless stated.

CTRL.MAINT_SHARE
    When a maintenance slot is waiting and the last one was issued
    MAINT_SHARE or more cycles earlier, the next slot not owed to a
    recirculation is a maintenance slot, ahead of waiting lookups. 0 turns
    this off, and maintenance then uses only cycles with no lookup waiting.
    It may be changed at any time.

HASH_SEED
    Initial value of the ECMP hash. A change applies to requests accepted
    from the cycle after the write.

STATUS.SWEEP_DONE
    Set when the sweep after reset has ended. The lookup and command ports
    are ready from then on.

STATUS.ENGINE_BUSY
    Set from the acceptance of a command's first beat until its completion
    beat has been transferred, and while the engine removes words that a
    route delete left holding no route, until their frees are released.

IRQ_STATUS
    LOOKUP_PARITY is set by every lookup parity error, CMD_FAILED by every
    completion other than OK, LOST_WORDS whenever LOST_WORDS increases, and
    UPDATE_PARITY by every parity error met by a command's reads, by the
    allocator's reads included. Writing 1 clears a bit. ``irq_o`` is high
    while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

ERR_MEM, ERR_ADDR
    Capture the memory id and word address of the first lookup parity error
    met while LOOKUP_PARITY is clear, and set VALID. Clearing LOOKUP_PARITY
    clears VALID and rearms the capture.

STALL_CYCLES
    Counts cycles with ``req_valid_i`` high and ``req_ready_o`` low after
    SWEEP_DONE. It is 0 in the target run.

MAX_UPDATE_SLOTS, LAST_UPDATE_SLOTS
    Maintenance slots used by a command, from its start to its completion,
    with the allocator's slots for it included. Deferred releases are counted
    in the command during which they run, and in none when no command is
    running, as are the slots of the engine's removal of words that a route
    delete left holding no route. A malformed command uses none.

LOST_WORDS
    Words of free memory dropped because a free-list link read back with bad
    parity. The lost words are no longer handed out until reset.

OCCUPANCY
    Words handed out and not yet released, reserve excluded.

Memory ids
~~~~~~~~~~

Memory ids name memories in completions, ERR_MEM and PARITY_COUNT. The
allocatable memories have a second index, used by OCCUPANCY.

========= ============================== ==================
Id        Memory                         OCCUPANCY index
========= ============================== ==================
0         VRF table
1         root node pool (S0)            0
2 to 11   wide node RAM of S1 to S10     1 to 10
12 to 21  compact node RAM of S1 to S10  11 to 20
22        result RAM                     21
23        ECMP group table
24        ECMP member RAM                22
25, 26    host table ways 0 and 1
27 to 31  unused
32 to 67  ACL boundary levels,           
          32 + 9f + level
68        ACL protocol table
69        ACL DSCP table
70 to 75  ACL class vectors, 70 + f
76        ACL action table
77        ACL rule-valid vector
========= ============================== ==================

ACL fields ``f`` are numbered 0 source address, 1 destination address, 2
source port, 3 destination port, 4 protocol, 5 DSCP. Boundary levels exist
for fields 0 to 3, levels 0 to 8.

Reset
-----

While ``rst_ni`` is low the block accepts no transfer on any port:
``req_ready_o``, ``cmd_tready_o``, ``rsp_valid_o``, ``cpl_tvalid_o``,
``apb_pready_o`` and ``irq_o`` are low. Every request, response, command and
completion in flight when reset is asserted is lost: no response or completion
is produced for it afterwards, and the block does not remember it.

After reset every table is empty. The block sweeps every RAM word that a
lookup or command could read before writing it (the VRF table, host table,
ECMP group table, ACL boundary levels, protocol and DSCP tables, class vectors
and action table) and frees all allocatable memory. The sweep takes one cycle
per word of the deepest swept RAM, the VRF table with 8,192 entries, so the
ports are ready and ``STATUS.SWEEP_DONE`` is set 8,192 cycles after the first
cycle after reset. During the sweep ``req_ready_o`` and ``cmd_tready_o`` stay
low and ``STATUS.SWEEP_DONE`` is 0. APB is fully usable from the first cycle
after reset, and registers written during the sweep keep their values.

A reset in mid-traffic therefore gives the same state as a reset at power-up,
whatever the RAMs held. There is one clock domain and one reset, so no part of
the block can be reset alone.

Figures
-------

Latency
~~~~~~~

A lookup that is not recirculated and does not wait takes 34 cycles from the
cycle its request is accepted to the first cycle its response is valid. An
IPv6 lookup that recirculates takes 55. Responses leave in admission order, at
most one a cycle, and a maintenance slot takes a cycle of that order like a
lookup. A lookup accepted one cycle after a recirculated one therefore leaves
one cycle after it, and a lookup admitted ``n`` slots after a recirculated one
leaves at least ``n`` cycles after it.

A lookup that is not recirculated thus takes 55 cycles plus its queueing
after acceptance. That is the queueing of a recirculated lookup ahead of it,
plus one cycle for every maintenance slot admitted between the two, less the
cycles between their acceptances that hold no request, taken for the
recirculated lookup that gives the largest sum. The latency target of at most
64 cycles for every lookup that is not recirculated holds while this queueing
stays within 9 cycles, which it does inside the envelope below with
``rsp_ready_i`` high (see Queueing).

A cycle added to any of S1 to S10 adds two cycles to a recirculated lookup,
and so to the lookups behind it, and changes the loop that the queueing
depends on. After any change of a cycle count between the scheduler and the
exit of S10 the queueing bound must be searched again in the cycle model.

Rate and no-stall envelope
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block accepts one lookup per cycle. The rate target is 446.4 M lookups/s,
77.6% of cycles at 575 MHz, with no cycle of request stall while 500,000
route updates a second run. It holds inside this envelope:

* at most ``0.776 n + 3`` requests in any ``n`` consecutive cycles,
* at most 14% of lookups recirculated, and at most 18 in any 128 consecutive
  requests,
* at most 4 recirculated lookups among any 16 consecutive requests,
* CTRL.MAINT_SHARE at 0 or at 16 or more, and ``rsp_ready_i`` high.

An IPv6 lookup recirculates when its path continues below its depth-10 trie
node, that is, in the canonical shape, when a route of length 68 or more has
the same first 68 bits as the destination address, unless that route is the
only route of length 62 or more with the same first 62 bits and is at most
/86. It also recirculates when a route delete that ran in place (see Command
outcomes) left a word on its path below the depth-10 node.

A recirculating IPv6 walk of the update engine counts in the envelope as a
recirculated lookup.

Queueing
~~~~~~~~

Each recirculation takes the first trie stage (S1) for one cycle, and the slot
from the root stage that would have used it waits in a merge FIFO. An idle
slot that reaches the merge while the FIFO holds a slot, in a cycle without a
recirculation, lets the FIFO's head into S1. The scheduler issues an idle slot
for a recirculation only when the idle slots already on their way to the
merge cannot empty the FIFO: it owes one when the FIFO's count after the
recirculation is more than the idle slots issued in the five cycles before
and the one owed from the cycle before. The FIFO therefore never holds more
slots than the idle slots on their way to it, and every owed idle slot
reaches a FIFO that still holds a slot, unless a later recirculation takes
S1 in its cycle and is counted again for it.

The queueing of a lookup, from its acceptance to its entry into S1, is the
sum of two terms:

* one cycle for each owed idle slot and each forced maintenance slot that
  the scheduler issues while the lookup, or a lookup ahead of it, waits in the
  input FIFO, less one for each cycle of that wait in which no request is
  accepted,
* one cycle for each recirculation that takes S1 after the lookup is admitted
  and before it enters S1, while it passes the VRF table and the root stage
  and waits in the merge FIFO.

The second term is at most 4, because the recirculations that take S1 while a
lookup passes from the scheduler to S1 come from fewer than 16 consecutive
requests. A cycle without a request shortens the first term while lookups
wait in the input FIFO, and its idle slot, while on its way to the merge,
also stands in for the idle slot that a recirculation would otherwise owe.

The first term is not bounded in closed form, because a wait can span more
than one burst. The bound comes from a cycle model of the scheduler, the
merge FIFO, the recirculation loop and in-order retirement, in which every
other unit is its fixed number of cycles from the pipeline table of the
architecture document. Replaying a trace of ``tb/latency`` (requests
accepted, maintenance slots taken by the scheduler, recirculations and the
first valid cycle of each response) it gives the response cycle of every
lookup exactly. Its search runs windows of 240 cycles from an idle block:

* families built like the worst cases below: requests as dense as
  ``0.776 n + 3`` allows with one pause of 0 to 6 cycles anywhere from cycle
  20 to 100, groups of one to four recirculated requests at every 16th
  request at each of the 16 offsets, maintenance slots never waiting,
  waiting throughout, or waiting from one of ten cycles around the pause,
  and CTRL.MAINT_SHARE at 0, 16, 17, 18, 20, 24, 32, 64 and 255,
* a random local search from the worst family and from random patterns with
  two pauses, which adds, removes and moves requests, recirculations, runs of
  maintenance slots and the cycles since the last maintenance slot, and keeps
  a change that does not shorten the worst latency.

Every pattern keeps to ``0.776 n + 3``, to 4 recirculated lookups in any 16
requests and to 18 in any 128. The share of 14% holds for any such window
once plain requests are placed long enough before it. Maintenance slots may
wait in any cycle, which is more than the update engine offers, and none of
them recirculates.

In 13.4 million patterns (``make queue-model``, seeds 1 and 2, on commit
c14a98f) the search found no lookup that is not recirculated with more than 9
cycles of queueing (64 in all), no wait at the merge over 4 cycles, and at
most 7 requests in the input FIFO and 4 slots in the merge FIFO. The worst
case has CTRL.MAINT_SHARE at 16 and maintenance slots waiting throughout, with
requests as dense as the envelope allows after a pause of four cycles and
recirculated lookups in groups of four at every 16th request. The second
recirculated lookup of the fifth group queues 9 cycles, 5 in the input FIFO
(owed idle slots of the group ahead and forced maintenance slots, less the
cycles without a request) and 4 at the merge, and the lookup accepted in the
next cycle leaves one cycle after it, at 64. A rule that owes an idle slot for
every recirculation that keeps a slot from S1 gives 10 cycles (65) in the same
search. Such a slot can reach an empty merge FIFO and pass S1 unused, as when
a maintenance stream starts right after the pause before the longest burst, 13
requests back to back after three cycles without one. The same requests with
maintenance slots waiting from the end of the pause give 4 cycles (59) with
the rule above. ``tb/worst_queueing`` builds that case, with the update engine
idle and with an ECMP write whose member writes wait from the end of the
pause. It also runs the requests of the search's worst case with an ECMP write
whose member writes wait for slots through most of the run, though not in
every cycle, which the 64 cycles need. Each worst lookup must take the latency
that the model gives for its run. A maintenance slot waiting in every cycle is
offered by the ACL rule updater during a long scan, and no testbench builds
the search's worst case with it.

The queues need at least these depths for no stall inside the envelope. A
deeper queue changes nothing inside it, and outside it turns request stalls
into longer latency:

============================ ===== ===========================================
Queue                        Depth Derivation
============================ ===== ===========================================
input FIFO                   7     one entry per cycle of waiting at the
                                   scheduler, less the cycles without an
                                   arrival; at most 7 in the search
merge FIFO                   4     at most 4 in the search; never more than
                                   the idle slots on their way to the merge,
                                   six issued and one owed, in any case
recirculation                0     served in the cycle after it leaves S10
============================ ===== ===========================================

The shipped input FIFO holds 16 requests and the merge FIFO 8.

Update rate
~~~~~~~~~~~

The target is 500,000 route updates a second, one every 1,150 cycles, each
using at most 128 maintenance slots. ``MAX_UPDATE_SLOTS`` reports the measured
figure. The worst cases derived in the architecture document are:

===================== ===================================================
Command               Maintenance slots, worst case (derived)
===================== ===================================================
route add or delete   128 (an IPv6 /127 added below a depth-1 node whose
                      parent holds 64 children), whether its arrays are
                      split from size-list blocks or pop the head of the
                      allocator's large list; 110 for any IPv4 update.
                      Single words are counted from the single region;
                      with every single split from a multi-word block,
                      up to 189
host add or delete    71 (an add that moves four keys), in at most
                      ``86 + 5R`` cycles when each read returns ``R``
                      cycles after it is issued, ``R`` up to 12
ECMP write            46 for 64 members when the allocation is a pop, 49
                      when it splits a size-list block and 50 when it
                      pops the large list's head
ACL write             17,631 (17,311 except for the first write after reset)
ACL delete            17,294
===================== ===================================================

ACL writes are not meant to run at the route update rate.

Capacity
~~~~~~~~

================================ ==========================================
Table                            Capacity
================================ ==========================================
routes                           256k IPv4 and 64k IPv6 prefixes, in one VRF
                                 or spread over all 4,096 VRFs, for the
                                 stated generator cases
host routes                      16,384
ACL rules                        1,024, with at most 511 distinct boundaries
                                 (512 classes) per address or port field
ECMP                             1,024 groups of up to 64 members, 16,384
                                 members in all
next-hop indices                 16,384
================================ ==========================================

Route capacity depends on how prefixes share trie nodes. The first NO_MEMORY
under random insert and delete churn comes at no less than 85% occupancy of
the memory that fails. A route add fails NO_MEMORY in the root pool or a wide
or compact RAM only when neither the gap nor a listed free block there can
take the array it needs, a block of two words or more starting at an even
address. Free words lost to a broken free list (LOST_WORDS) are not listed.
In
the result RAM, adds leave up to 33 words free for deletes. The member RAM
keeps no such reserve, so an ECMP write can fail NO_MEMORY whatever it
replaces.
