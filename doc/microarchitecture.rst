Ilex-LPM microarchitecture
==========================

Unit boundaries, the contracts between units and the cycle plan. Types and
widths are in ``rtl/common/ilx_pkg.sv``; port lists are in each unit's file.

Units
-----

============== ==============================================================
unit           owns
============== ==============================================================
ilx_key        intake, reserved-cycle ready, epoch tag, in-flight counts,
               credits, probe injection
ilx_lpm_pipe   VRF table, node banks 0..10, result bank, update ports, probe
               return, VRF sweep after reset
ilx_lpm_upd    route commands: check, probe, plan, allocate, copy-on-write,
               collapse, scratch deletes, flush walk, ROUTE_RECLAIM walk
ilx_alloc      buddy allocator per pool, deferred-free lists, free-word
               counters, map sweep after reset, scratch reservation
ilx_acl_pipe   table roots (flops), cut banks 0..5, rule banks, comparators,
               priority select, delay line
ilx_commit     slot generator (``ilx_slot_gen``), epoch, visible-write
               grant, ACL command order, staging queues, flips, ACL alloc
               and free
ilx_regs       APB4 registers, command FIFO, framing, dispatch, completion
               merge, ECC logs (corrected, uncorrectable) with filters,
               counters, irq
ilx_top        wiring, merge, result FIFO
============== ==============================================================

Cycle plan
----------

A key accepted in cycle ``t`` (``key_valid_i & key_ready_o``):

========== =====================================================================
cycle      work
========== =====================================================================
t+1        slot register (``key_pipe_slot``) drives the VRF macro address
t+2        VRF read data, tile mux, syndrome
t+3        VRF correct; root pointer drives node bank 0 address
t+4+3k     node k cycle 1: read data, tile mux, syndrome
t+5+3k     node k cycle 2: correct, bitmap match, ext mask, popcount start
t+6+3k     node k cycle 3: popcount end, OR into child_base, next address
t+37       result bank read data, syndrome; retire (last table read)
t+38       result correct, lane select
t+39       pipe results valid (``PIPE_LAT`` = 38 after the slot); merge
t+40       ``result_valid_o`` (FIFO bypass when empty)
========== =====================================================================

The ACL pipe runs in parallel, three cycles per cut level (its path has
slack against the route pipe): root flops in t+2; cut level l read in
t+3+3l, corrected in t+4+3l, child row formed in t+5+3l (at level 5 a cut
forms the bucket, ``child_base | {bits_a, bits_b}``); bucket access picked
and registered t+21 (b0), rule banks read t+22 (b1), corrected t+23, compared
t+24, priority select t+25, registered t+26, then a delay line to t+39. The
registered access keeps the block's ports off the rule macros' pins; it is
the bank's one access of that slot, read or write.

A macro captures its address at the end of the cycle that drives it and
returns data in the next cycle. The cycle in which a bank's address is
driven for a slot is that slot's *access cycle* at the bank.

Slots
-----

Every cycle ``ilx_key`` puts one slot into both pipes: ``SLOT_KEY``,
``SLOT_PROBE`` or ``SLOT_EMPTY``. A slot is empty when no key is accepted in
that cycle: no valid key, no credit, the reserved cycle, or init. An empty slot
that reaches a bank lets that bank's update port perform one queued access in
its access cycle; a probe slot does the same at every bank that the probe does
not read (ACL banks, and node banks past its last level). ``ilx_commit``
raises ``commit_key_reserved`` for one cycle in every ``SLOT_RATIO`` while
``upd_busy`` or ACL work is pending; ``key_ready_o`` is low in it.

The slot arbiter is ``ilx_slot_gen`` (``rtl/common/``, shared with
``ilx_em_top``), in ``ilx_commit`` on its own counter:

====================== =======================================================
flop                   content
====================== =======================================================
``slot_count_q``       down counter; at 0 reloads ratio - 1 (ratio clamped to
                       16..256, sampled at the reload): the period is exact
``slot_phase_q``       count is 0: the cycle before a slot cycle; drives
                       ``slot_phase_o`` of ``ilx_top`` with or without work;
                       no asynchronous reset (it feeds ``ilx_em_top``):
                       cleared at each edge in reset, so the count of 0
                       in the first cycle out of reset is no phase
``reserved_q``         slot cycle with work pending and init done:
                       ``commit_key_reserved``
====================== =======================================================

With ``phase_ext_i`` (``ilx_em_top``, CONTROL.PHASE_EXT) the slot cycle is the
cycle after each ``phase_i`` pulse instead, so both blocks reserve the same
cycle. A bound checker asserts the phase low in reset, the period, at most one
reserved cycle in any SLOT_RATIO window on the own counter, and a reserved
cycle only after a phase.

Probes are injected by ``ilx_key`` in an empty slot when ``ilx_lpm_upd``
holds ``upd_key_probe_valid``; the probe's ``vrf``, ``af`` and ``prefix``
(as ``dst[127:64]``) walk the pipe like a key, reading VRF and node banks up
to ``last_level``. Each read returns on ``lpm_upd_probe_rsp`` in the node's
cycle 2 (corrected word, address, ECC status); ``last`` marks the final
return: root invalid, ext bit clear for the chunk, ``last_level`` reached,
IPv4 level 5, level 10, or an uncorrectable word. One probe is in flight at a
time.

Node bank depths
----------------

Each level has its own depth, a fixed share of NODE_DEPTH in quarters:
``ilx_pkg::NODE_BANK_QUARTERS`` and ``node_bank_depth(NODE_DEPTH, k)`` are the
one definition; the node stages (RAM depth and address width), the allocator
pools (superblock count, free-word counter, scratch block), the route engine
(scratch bases of the copy, move-out and walk) and the checkers all take it
from there. A level-k node exists for each /6k that has a longer prefix below
it, so a bank's words follow which prefix lengths end at or pass through its
level (a prefix of length len sits at level ceil(len/6) - 1):

====== ========== ================ ================ ==========================================
level  Q[k]       IPv4             IPv6             words come from
====== ========== ================ ================ ==========================================
0      4          /1../6           /1../6           one root per table, 2 x VRF_COUNT (8K)
1      3          /7../12          /7../12          at most 64 nodes per table, at least one
                                                    per table with a longer route (8K)
2      3          /13../18         /13../18         one per /12 in use: IPv4 reaches most of
                                                    its 3,584 unicast /12s
3      8          /19../24         /19../24         one per /18 holding /19../24: the IPv4
                                                    bulk (/24 alone is over half of it)
4      6          /25../30         /25../30         one per /24 with longer routes: every
                                                    IPv6 path, IPv4 VPN /25+
5      4          /31, /32         /31../36         IPv6 /32 allocations, IPv4 VPN /31, /32
6      3          --               /37../42         IPv6 paths to /44../48
7      6          --               /43../48         the /48 class, the largest IPv6 one
8..10  2 each     --               /49../64         IPv6 /56 and /64, mainly VPN tables
====== ========== ================ ================ ==========================================

The default depths are 16K, 12K, 12K, 32K, 24K, 16K, 12K, 24K, 8K, 8K, 8K
(172K words; eleven equal banks were 176K). Node pointers (``child_base``,
probe and update addresses) are 15 bits, ``clog2`` of the deepest bank at the
largest NODE_DEPTH; ``root_ptr`` keeps 14 bits (bank 0 only). A stage uses the
low ``clog2(depth(k))`` bits; every address that an intact word gives lies
inside its bank (arrays come from that bank's allocator), so the wrapper sees
no row past its last tile (12K: 48 rows of 256-word macros; 24K: 96). A node
word with three or more bits flipped, which SECDED can miscorrect, can carry
a pointer past it; that read returns an unspecified word (X in simulation),
as a miscorrected pointer inside the bank returns a wrong one.

Bank update ports
-----------------

Per bank a request struct with ``valid`` held until ``ack``. ``ack`` pulses in
the access cycle in which the bank performs the access (macro captures it).
A read's response is valid ``UPD_RD_LAT`` = 2 cycles after its ack, corrected,
with ``ecc_corr`` and ``ecc_uncorr``. One access is outstanding per port; a
new request may be presented in the cycle after ack. ACL bank ports are write
only: a cut bank writes in its ack cycle, a rule bank in the cycle after (the
bucket's access register), which no key read takes. The staging queue holds
the write's completion from the cycle after ack, so the flip, which waits for
every queue to be empty, is requested two cycles after the last ack at the
earliest, and the completion reaches the host after the write is in memory.
The ACL root write (``commit_acl_root_wr``) is performed in the cycle it is
valid.

A write with ``visible`` set (VRF entry or node word) is the granted visible
write; ``lpm_commit_vis_done`` pulses in the cycle it is performed.

Node and result requests carry ``ctx`` = {vrf, af} of the table the access
works for (the command's, or the walked table's); the stages put it, or the
slot's {vrf, af} for keys and probes, into their ECC events beside the read
(VRF entries: the address is the table).

Epochs and the visible-write grant (V1, V2)
-------------------------------------------

* ``ilx_commit`` owns the 32-bit epoch. A requester (route engine, or the
  commit unit's own flip) raises its request only after every write of its new
  arrays is acked (V1).
* The grant goes to one requester at a time, and only when
  ``key_older_inflight`` is low. It is held until the write is performed
  (``lpm_commit_vis_done``, or the root write) and the epoch has incremented:
  the epoch increments in the cycle after the write, and the grant drops in
  that same cycle. The requester sees the new epoch and drops its request.
* ``ilx_key`` tags each key with ``epoch[7:0]``; bit 0 selects one of two
  in-flight counters, incremented at accept and decremented at retire (the
  result read, t+37). ``key_older_inflight`` is ``count[~epoch[0]] != 0``.
  Under V2 at most two tags are live.

Deferred free
-------------

An entry ``{pool, base, order, epoch}`` is queued with the epoch in force
after the visible write that superseded it (for ACL_FREE: the epoch when the
command runs). It is released to its pool when
``current_epoch != entry.epoch || !key_older_inflight`` (under V2 the epoch
leaves entry.epoch only once no key older than it is in flight). Lists are FIFOs in
epoch order: LPM list 32 deep (``alloc_upd_dfl_space`` tells the free room;
the route engine waits before its visible write until the room covers its
superseded blocks), ACL list 16 deep. ACL_FREE is checked against the map
when queued (exact allocated block, else BAD_BLOCK and nothing queued). The
map changes only at the release, so ``ilx_alloc_acl_pend`` keeps each accepted
ACL free ``{pool, base}`` in one of 16 pending slots (flops, slot k for list
entry k, written at the list push) until the pool that took the entry's
release has written the map (``rel_done``); each check compares its block
with the 16 slots, registered while it runs, and a match is BAD_BLOCK, nothing
queued (map blocks are disjoint, so an exact block that overlaps a pending one
is that block). ACL_FREE waits until the slot of the next list entry is free,
at most one release (9 cycles) after the list has room
(``formal/alloc_acl_pend``: k-induction at 4 and 16 entries).

A release whose map read is uncorrectable is dropped like one into a superblock
already out of use: the superblock goes out of use (logged, recount), and
``rel_done`` still comes at the write stage, so the list entry and its pending
slot retire and a parked allocation wakes. No release reaches a map that an
ACL repair rewrote: RB_OPEN waits until the pool has no entry queued, and
while the repair is open the check answers ``ALLOC_ECC`` for a superblock
under rebuild (it is out of use), so nothing is queued into one.

An allocation that fails while a deferred list holds blocks of that pool (the
LPM list for a route pool, the ACL list for an ACL pool) waits for their
release and retries; only then does it answer ``ALLOC_OOM``.

Allocator
---------

Pools 0..10 node banks, 11 result bank, 12..17 cut banks, 18 rule rows.
Orders 0..6. Per superblock of 64 words a map word (64 occupancy, 64 start
bits, SECDED) and a flop summary (largest free aligned order, or 7 for none).
Alloc: best-fit priority pick among superblocks, read map, choose an aligned
free block of that order whose buddy is used where possible, write map,
update summary. Free: read map and accept only an exact allocated block, else
``ALLOC_BAD_BLOCK`` with nothing changed. Fixed cycles per operation.

A pool is two modules. ``ilx_alloc_pool`` serves the request sources,
sequences the stages of an operation and owns the map word path: read,
correction, block choice, new word, write-back and responses.
``ilx_alloc_pool_sb`` holds what is kept per superblock (summary, out-of-use
and rebuilt flags), picks the superblock of an operation, runs the recount and
repair scans and keeps FREE_WORDS; the scans share the correction stages.

Each pool runs one operation at a time: the response comes 9 cycles after
accept and the next accept one cycle later; its request port, deferred
releases and ACL checks are served round robin. The best-fit pick runs in two
registered steps over per-order hit bits of 32-superblock groups. A corrected
map word is written back clean. An uncorrectable one takes its superblock out
of use (a flag; its summary reads as none) until the next sweep: an
allocation picks again (10 cycles per pick, at most one per superblock);
FREE, CLAIM and the ACL_FREE check answer ``ALLOC_ECC`` and deferred releases
into it are dropped; operations on a superblock already out of use read and
log nothing. CLAIM marks an exact aligned block allocated and answers
``ALLOC_BAD_BLOCK`` unless all its words are free. A rebuild
(``upd_alloc_rebuild``) repeats the reset sweep in pools 0..11 while the ACL
pools run on. An allocation retries while either deferred list holds blocks of
its pool.

FREE_WORDS counts the superblocks in use only. A read that takes a superblock
out of use sets a recount: before any other work the pool scans every map
word in use (one a cycle through the correction stages; ``NUM_SB`` + 7 cycles)
and loads the counter with their free words; a word that reads uncorrectable in
the recount goes out of use too (logged) and is not counted. The answer of the
operation that found the error waits for the recount (an allocation picks
again after it).

ACL repair (pools 12..18, ``ALLOC_OP_RB_OPEN``, ``ALLOC_OP_RB_END``, CLAIM):

============  ====================================================================
step          pool
============  ====================================================================
RB_OPEN       not taken at the port while a deferred free of the pool is queued
              (its releases run meanwhile); scans the flags
              and writes an empty map word to every superblock out of use, marking
              it rebuilt (still out of use); answers the count
CLAIM         with no repair open, ``ALLOC_BAD_BLOCK`` with no read; with one
              open, only into a rebuilt superblock, else ``ALLOC_BAD_BLOCK``;
              an unreadable word answers ``ALLOC_ECC`` and drops the rebuilt
              mark; into a superblock out of use and not rebuilt,
              ``ALLOC_ECC`` with no read; FREE_WORDS unchanged
RB_END        scans the rebuilt superblocks: each whose word is not
              uncorrectable (a corrected one is logged and used as corrected)
              is in use again with its summary; adds their free words to
              FREE_WORDS and answers that sum
============  ====================================================================

An open while open, or an end without one, goes down the operation stages,
reads nothing and answers ``ALLOC_BAD_BLOCK``; ilx_commit turns that into
BAD_COMMAND. ACL_REBUILD and ACL_CLAIM use the pool's request port like
ACL_ALLOC (phase in ``order[0]``).

At init every map is cleared and, in each LPM pool, the delete-only scratch
block is marked allocated: node bank k at ``depth(k)-64`` (order 6), result
bank ``RESULT_DEPTH-32`` (order 5). Free-word counters exclude scratch. The
route engine owns scratch and tracks its own release.

Route engine plan
-----------------

``ilx_lpm_upd_ctrl`` sequences a command; its probe (``ilx_lpm_upd_probe``:
the path request and what it returns) and its allocator batch
(``ilx_lpm_upd_pools``: one request per pool in parallel, blocks held, block
bases) are sub-units. ``ilx_lpm_upd_plan`` decides a command's case from the
probe path in four registered steps (masked bitmaps, popcounts, totals, case
table). Node L holds the prefix (L = ceil(len/6) - 1); its entry index is i.

=================================== ============ ================= ==================
case                                status       new blocks        visible write
=================================== ============ ================= ==================
insert, entry new in node L         OK           result array m+1  node L
insert, entry there, new next hop   REPLACED     result array m    node L
insert, entry there, same next hop  REPLACED     none              none, epoch stays
insert, path ends at level l < L    OK           child array of l, node l (VRF entry
                                                 chain, result 1   when no root)
delete, node L keeps content        OK           result array m-1  node L
delete, node L empties              OK           child array of A  node A (VRF entry)
delete, absent                      NOT_FOUND    none              none
len 0 insert, other next hop        OK/REPLACED  none              VRF entry
len 0 insert, same default          REPLACED     none              none, epoch stays
len 0 delete                        OK           none              VRF entry
flush                               OK           none              VRF entry
unreadable VRF entry or path node   ECC_ERROR    none              none
unreadable word of the replaced     ECC_ERROR    none              none
entry
=================================== ============ ================= ==================

For an insert whose prefix is in node L, the planner reads the entry's result
word (``result_base | i/4``) through the result update port after the totals
step, registers the corrected lane ``i mod 4``, then its compare with the
command's next hop, and decides in the cycle after. The same next hop completes
at once: nothing is allocated (REPLACED also with the result bank full),
nothing is built, ``ilx_commit`` sees no visible-write request, nothing is
queued for deferred free, and the completion carries the epoch at completion.
A correctable word it read is left as it is; with a new next hop the copy
reads it again (counted twice in ECC_CORR_COUNT) and writes the new array
clean. The len 0 default is compared in the first step, from the corrected
VRF entry of the probe.

Scratch blocks and ROUTE_RECLAIM
--------------------------------

``ilx_lpm_upd_scratch`` tracks each pool's delete-only block: busy from the
move-out's visible write (or the push of an array superseded while in
scratch) with that epoch, free once ``epoch != scratch_epoch ||
!key_older_inflight``. A delete that needs scratch waits while it is busy.
Under V2 the epoch moves on only when no older key is in flight, so a key that
read the old word before the move-out retires before scratch is rewritten
(``formal/upd_scratch``: k-induction).

ROUTE_RECLAIM runs as a route command: it waits for the flush walk, for
``alloc_upd_dfl_space == 32`` (nothing superseded still held) and for
``alloc_upd_route_idle`` (the last release has reached its pool's map: an empty
list alone does not say so, and a sweep that overtook that write would lose
it), pulses
``upd_alloc_rebuild``; ``ilx_alloc`` re-sweeps the maps of pools 0..11 as
after reset (``alloc_upd_rebuild_busy`` high meanwhile); then the walk reads
VRF entries 0 .. 2 x VRF_COUNT-1 through the VRF update port and, depth first
through the node update ports, issues ``ALLOC_OP_CLAIM`` for the root, each
node's result array and each child array. Unreadable words are skipped with
everything below them; arrays in scratch are not claimed. One read per update
slot: at 1/64 under saturating keys about 64 cycles per VRF entry or node.

Commands and completions
------------------------

``ilx_regs`` frames beats, completes malformed packets BAD_COMMAND itself,
and dispatches decoded commands into two class queues (route, ACL) so that a
busy class does not hold the other. ROUTE_RECLAIM (code 9) is a route
command. Completions from the route engine, the
commit unit and the framer merge round robin into the completion FIFO: in
order within a source.

ACL_WRITE completions are returned when the write is in memory; the host
bounds its outstanding writes per bank by counting them. ACL_FLIP completes
after its epoch increments; later ACL commands wait for it.

ACL write staging
-----------------

Each ACL bank has a queue of ACL_STAGE_DEPTH writes in ``ilx_commit``; a
queue presents its head on the bank's update port and the next head only once
the previous write's completion has been taken. Cut words (40 bits) are
staged in flops (``ilx_commit_stage``). Rules are 357 bits, so the rule banks'
queues (``ilx_commit_rule_stage``) share one ``ilx_ram_1r1w`` of
RULES_PER_BUCKET x ACL_STAGE_DEPTH SECDED codewords (367 bits: eight
``fakeregfile_32x46`` macros at the default and reduced sizes), a region per
bank; tags and rows stay in flops. Each bank presents its head rule from a
register:

* a push into an empty queue (or into a queue whose only entry leaves in that
  cycle) loads the register directly, so the request shows in the next cycle;
* otherwise the register is refilled from the RAM: the read is issued in the
  pop cycle (registered read, corrected into the register the cycle after),
  the same cycle in which the completion of the popped write is taken at the
  earliest, so a bank's writes follow each other as closely as with flops;
* one refill read a cycle, round robin over the banks that need one; rule
  banks are all written in one access cycle, and the completion merge takes
  one completion a cycle, so the drain rate is that of the completion port.

A rule read back uncorrectable is written as no rule (``valid`` 0, the rest as
read) and its write completes ECC_ERROR; every error is logged as RAM id 49
(address = RAM entry).

Uncorrectable FIFO words
------------------------

Each ``ilx_fifo`` carries an uncorrectable mark beside every word in its
two-entry output buffer. It comes from the SECDED decode of the RAM read and
takes the same buffer muxes into flops as the corrected data; a word taken
through the bypass is never marked. Each user reads the mark from a flop:

============== ============================================================
FIFO           marked word
============== ============================================================
command        the framer takes the beat as an error, whatever it decodes
               to. A bad beat with tlast completes at once; otherwise the
               packet's first-beat code and tag are held and the beats are
               dropped through tlast, where it completes ECC_ERROR.
               Nothing of the packet reaches a class queue. A framing
               error also completes at the packet's last beat, so an
               uncorrectable beat later in it turns it into ECC_ERROR.
completion     leaves as read with beat bit 88 ``ecc`` set (the 88 stored
               bits do not include it)
ECC log        the head record shows as read with HEAD0[23] ``damaged``
result         leaves in its place with tag, epoch, bad_vrf and
               bad_acl_table as read, ``lpm_ecc`` and ``acl_ecc`` set, and
               the answer fields 0: one AND/OR level after the buffer flops
============== ============================================================

The command FIFO's RAM word is tdata only. Each beat's tlast goes into a
16 x 1 flop queue beside it (``ilx_regs_queue``, ``u_cmd_tlast``; both in
``ilx_cmd_intake``, shared with ``ilx_em_regs``), pushed
with every accepted beat and popped with every beat the framer takes; same
depth and handshakes, so its head is the tlast of the FIFO's head beat
(checker: equal counts). A double-bit error in a stored word cannot reach
tlast, so packet boundaries are those the host sent:

==================================== ==========================================
case                                 framer
==================================== ==========================================
bad 1-beat packet                    tlast 1: ECC_ERROR at once
bad first beat of ACL_WRITE_RULE     tlast 0: held, beat 1 dropped, ECC_ERROR
bad second beat                      tlast 1: ECC_ERROR with the held tag
packet right behind a bad one        starts in FR_HEAD as sent
bad beat while the FIFO is full      as above; the store fills with the FIFO
reset in mid-packet                  store, FIFO and framer reset together
==================================== ==========================================

Cost: 29 flops (16 tlast bits, two 4-bit pointers, a 5-bit count) and a
16-to-1 one-bit read mux; the RAM word shrinks from 267 to 266 bits (still
six 46-bit macro columns). The framer's tlast input now comes through that
mux, not straight from the FIFO's output flop.

ECC logs and their storage
--------------------------

Every RAM's events (RAM id = source number, 0..48) enter one holding register
per source; a round-robin arbiter moves one record a cycle into a flop, and
the next cycle compares it with its log's filter and pushes it. Then:

================ ===========================================================
storage          why
================ ===========================================================
holding regs     flops: every source may load in the same cycle. A register
                 keeps kind, address and syndrome; the RAM id is the source
                 number, and only the 13 route RAMs (VRF, node, result) keep
                 a table (``ilx_regs_chk`` checks both at the sources)
filters          flops (16 keys of RAM id and address per log): each record
                 is compared with all of them in one cycle
logs             ``ilx_fifo`` on a 64 x 64 register-file macro each (16
                 entries of 47 data and 7 check bits; the log gives the
                 uncorrectable bit). The head waits in the FIFO's output
                 register, so an APB read needs no wait state; a push into
                 an empty log bypasses the RAM, so a record shows at the
                 head in the cycle its count does, and the two-entry output
                 buffer keeps up with APB pops (at most every other cycle).
                 The log RAMs are sources 50 and 51
completion FIFO  ``ilx_fifo`` on three 32 x 46 register-file macros (16 x
                 96): as 1,536 bits of flops with their write enables and
                 read mux it takes 8,486 cells (``make synth
                 SYNTH_TOP=ilx_regs``)
counters         flops: several count in one cycle, and APB reads them in
                 the setup phase
================ ===========================================================

Reset and init
--------------

``ilx_rst_sync`` synchronizes the deassertion of ``rst_ni``. After reset
``ilx_lpm_pipe`` writes every VRF entry empty (2 x VRF_COUNT cycles) and
``ilx_alloc`` clears its maps; ``init_done`` is their AND. Until then key ready
and cmd tready are low.
