Ilex-LPM interface
==================

What is seen at the ports, registers and SRAM macro ports of ``ilx_top``.
Types are the packed structs of ``rtl/common/ilx_pkg.sv``; bit positions below are
those of the packed layouts (MSB first in the struct, so the first field sits
at the top).

Ports
-----

=================== ===== ===================================================
port                dir   meaning
=================== ===== ===================================================
clk                 in    one clock, 400 MHz
rst_ni              in    asynchronous active-low reset; deassertion is
                          synchronized inside
key_valid_i/ready_o       key stream, ``ilx_key_t`` (320 bits) on key_i
result_valid_o/     out   result stream, ``ilx_result_t`` (84 bits) on
result_ready_i            result_o
cmd_t*              in    AXI4-Stream commands: tvalid, tready, tdata 256,
                          tlast
cpl_t*              out   AXI4-Stream completions, one beat each, tlast = 1
psel_i .. pslverr_o       APB4, 12-bit byte address, 32-bit data; pready is
                          always 1
irq_o               out   level interrupt
slot_phase_o        out   high in the cycle before each slot cycle (Timing),
                          with or without update work; for ``ilx_em_top``
=================== ===== ===================================================

Streams follow the usual valid/ready rules: a transfer happens in a cycle with
valid and ready high; valid, once high, stays high with stable data until the
transfer. The block holds its outputs to these rules; the testbench must hold
its inputs to them.

Key
---

======== ========= ==========================================================
bits     field     meaning
======== ========= ==========================================================
319:304  tag       returned in the result
303:292  vrf       VRF; ``vrf >= VRF_COUNT`` gives ``bad_vrf``
291:286  acl_table ACL table 0..63
285      af        0 IPv4, 1 IPv6
284:157  dst       destination, MSB-aligned (IPv4 in dst[127:96])
156:93   src       upper 64 bits of the source (IPv4 in src[63:32])
92:77    sport
76:61    dport
60:53    proto
52:47    dscp
46:39    tcp_flags
38:0     reserved  ignored
======== ========= ==========================================================

Route lookup uses ``dst`` bits [127:96] (IPv4) or [127:64] (IPv6); other dst
bits are ignored by the route lookup but seen by ACL rules.

Result
------

======= ============= ========================================================
bits    field         meaning
======= ============= ========================================================
83:68   tag           from the key
67:48   next_hop      of the longest matching route; default when only the
                      VRF default matches; 0 when nothing matches
47:41   route_len     matched length; 0 for the VRF default
40      route_hit     a route or the VRF default matched
39:24   acl_action    of the winning rule, else the table's default action
23:13   acl_rule      rule number of the winner (0 when no hit)
12      acl_hit       a rule matched
11:4    epoch         low 8 bits of the key's entry epoch
3       lpm_ecc       an uncorrectable word on the route path
2       acl_ecc       an uncorrectable word on the ACL path
1       bad_vrf       vrf >= VRF_COUNT: route_hit 0, next_hop 0, route_len 0
0       bad_acl_table the table's current root is not valid (never flipped, or
                      flipped to a root with valid 0): action 0, acl_hit 0
======= ============= ========================================================

Route answer: the longest prefix in the key's (vrf, af) table that covers the
address; IPv4 prefixes to /32, IPv6 to /64; length 0 is the VRF default.

ACL answer: among the valid rules of the key's table that match, the lowest
``prio`` value wins; a tie goes to the rule in the lowest rule bank of the
bucket. A rule matches when: ``af_care`` is 0 or ``af`` equals the key's;
the top ``src_len`` bits of ``src_prefix`` equal those of the key's 64-bit
src; the top ``dst_len`` bits of ``dst_prefix`` equal those of the 128-bit
dst (a ``src_len`` above 64 compares the whole field, as 64; a ``dst_len``
above 128, as 128); ``sport_lo <= sport <= sport_hi`` and likewise dport;
proto, dscp and tcp_flags are equal under their masks. No match: the table's
default action, acl_hit 0. The tree the host compiles decides which rules a
key meets (its bucket); the block compares exactly the rules of that bucket.

Errors on lookup:

* uncorrectable VRF entry: ``lpm_ecc``, route_hit 0, next_hop 0;
* uncorrectable node word at level k: ``lpm_ecc``, the answer is the deepest
  match above level k (or the default);
* uncorrectable result word: ``lpm_ecc``, route_hit 0, next_hop 0, route_len
  the matched length;
* uncorrectable cut node or any uncorrectable rule word of the bucket:
  ``acl_ecc``, the table's default action, acl_hit 0;
* uncorrectable result FIFO entry (the output buffer): ``lpm_ecc`` and
  ``acl_ecc``, route_hit 0, next_hop 0, route_len 0, acl_hit 0, acl_rule 0,
  acl_action 0; tag, epoch, bad_vrf and bad_acl_table as read (the result
  keeps its place in the stream);
* correctable errors are corrected and do not change the answer.

Every error is logged (see ECC log).

Timing
------

* A key accepted in cycle t has its result valid in cycle t+40 when the
  result FIFO is empty and ``result_ready_i`` has been high (fixed latency,
  both families). After an output stall the latency with the output ready
  again is at most 46.
* The block accepts a key in every cycle except: before init is done, when it
  has no output credit (46 results in the pipe or in the 48-entry result
  FIFO), and in one reserved cycle in every SLOT_RATIO cycles while update
  work is pending: a route or ACL command in its class queue, in progress (a
  delete until its move-out is done) or with its completion not yet in the
  completion FIFO; staged ACL writes; a flush walk, which runs after its
  completion; a block on a deferred-free list until its release is done. At
  the default SLOT_RATIO 64 that is at least 63 keys in
  every 64 cycles under route churn and ACL commits.
* Slot cycles are one in every SLOT_RATIO cycles of a free-running counter
  (period exact). The counter reloads at each slot cycle with the SLOT_RATIO
  in force in the cycle before it, so a write takes effect from the next slot
  cycle, or one period later when it lands in the cycle before a slot cycle.
  The reserved cycle is a slot cycle with work pending in the cycle before it.
  ``slot_phase_o`` (from a flop) is high in the cycle before every slot cycle,
  so ``ilx_em_top`` can reserve the same one. It changes only at rising clock edges and is low from
  the second edge after rst_ni falls. After reset it first rises at edge
  SLOT_RATIO + 2, counting the first edge with rst_ni high as edge 1 (two are
  the reset synchronizer's).
* Results leave in key order. No key is lost or duplicated.

Epochs and consistency
----------------------

The block keeps a 32-bit epoch (register EPOCH), 0 after reset. Every visible
write (a route insert or delete that changes the table, a flush, an ACL flip,
and the move of a delete out of its bank's reserved block) increments it by
one; a command's completion carries the epoch after its visible write. A key's entry
epoch is the epoch in force in the cycle it is accepted. Each result equals the
answer of the tables at one epoch between its entry epoch and the epoch at the
time it leaves the block, never a mix of two.

Commands
--------

A command packet is one or two 256-bit beats. Beat 0, tdata[31:0]:

====== ======== ============================================================
bits   field    meaning
====== ======== ============================================================
3:0    code     opcode (table below)
5:4    beats    1, or 2 for ACL_WRITE_RULE
7:6    --       0
23:8   tag      returned in the completion
31:24  --       0
====== ======== ============================================================

Beat 1 (ACL_WRITE_RULE only) carries code 0xF (continuation) in tdata[3:0]; no
opcode uses 0xF. A packet whose beat count, continuation code and tlast
disagree (tlast early or late), whose code is unknown (0, 12..15 at a packet
start; a packet starting with 0xF is a stray continuation) completes
BAD_COMMAND with the code and tag of its first beat, and its beats are dropped
through the one with tlast. Nothing else happens for it.

A packet with a beat that is uncorrectable in the command FIFO is not
executed: it completes ECC_ERROR once, with the code and tag as read from its
first beat, and its beats are dropped through the one with tlast. The FIFO
keeps tlast apart from the beat's data word, so such a beat never moves a
packet boundary: every other packet runs and completes as usual. The error
is logged (RAM id 47). An error in the first beat's code or tag bits shows in
the completion as read; the lost command is then the one that gets no
completion of its own.

==== ================= ==========================================================
code opcode            body fields (tdata bits)
==== ================= ==========================================================
1    ROUTE_INSERT      next_hop [51:32], prefix [115:52] (64 bits, MSB-aligned;
                       IPv4 in [115:84]), len [122:116], af [123], vrf [135:124]
2    ROUTE_DELETE      as ROUTE_INSERT (next_hop ignored)
3    ROUTE_FLUSH       default_nh [51:32], default_valid [52], af [53],
                       vrf [65:54]
4    ACL_ALLOC         order [34:32], pool [37:35]
5    ACL_FREE          order [34:32], base [46:35], pool [49:47]
6    ACL_WRITE_NODE    node [71:32] (cut node word), row [83:72], level [86:84]
7    ACL_WRITE_RULE    beat 0: rule[356:252] at [136:32], row [146:137],
                       bank [149:147]; beat 1: rule[251:0] at [255:4]
8    ACL_FLIP          root [62:32] (valid [62], kind [61:60], row [59:48],
                       default_action [47:32]), table [68:63]
9    ROUTE_RECLAIM     no body (body bits ignored)
10   ACL_REBUILD       phase [32] (0 start, 1 end), pool [37:35]
11   ACL_CLAIM         order [34:32], base [46:35], pool [49:47]
==== ================= ==========================================================

All other body bits are 0. ACL pools: 0..5 the cut bank of that level, 6 the
rule rows (buckets). Orders 0..6 (1 to 64 words or rows).

Completion (one beat, tlast 1):

======= ======== ============================================================
bits    field    meaning
======= ======== ============================================================
3:0     opcode   of the command (the received code for BAD_COMMAND)
7:4     status   below
23:8    tag      of the command
55:24   epoch    route commands and ACL_FLIP: the epoch after their visible
                 write; otherwise the epoch when the command completed
87:56   data     with status OK, ACL_ALLOC: base of the block; ROUTE_RECLAIM:
                 words of the arrays it marked allocated (node and result banks;
                 arrays in a reserved delete block are not counted); ACL_REBUILD
                 start: superblocks taken into the rebuild; ACL_REBUILD end:
                 words (rows) returned to use; otherwise 0
88      ecc      the completion word was uncorrectable in the completion FIFO:
                 every other field is as read and may be wrong, so the outcome
                 of the command is unknown to the host
255:89  --       0
======= ======== ============================================================

====== ============== =========================================================
status name           when
====== ============== =========================================================
0      OK
1      REPLACED       insert of an existing (vrf, af, prefix, len). A new next
                      hop replaces the old one (a visible write); the same
                      next hop changes nothing: no block is allocated, no
                      visible write is made and the epoch stays
2      NOT_FOUND      delete of an absent route or default
3      OUT_OF_MEMORY  insert or ACL_ALLOC that found no room; nothing changed
4      BAD_LENGTH     IPv4 len > 32, IPv6 len > 64
5      BAD_VRF        vrf >= VRF_COUNT, whatever the len
6      BAD_COMMAND    framing error, unknown opcode, ACL field out of range
                      (ACL_WRITE_RULE: bank >= RULES_PER_BUCKET, so 4..7 in
                      the 4-rule build, or row >= RULE_ROWS; nothing written.
                      ACL_FREE: pool > 6, order > 6 or a base past the pool;
                      ACL_CLAIM: pool > 6 or order > 6; checked before
                      BAD_BLOCK and ECC_ERROR)
7      ECC_ERROR      route command that met an uncorrectable word; nothing
                      changed. ACL_FREE into a superblock whose allocator
                      map word is unreadable, or, while its pool's rebuild
                      is open, into one taken into it (nothing changes).
                      ACL_CLAIM
                      whose map word is unreadable, or into a superblock
                      left out of the rebuild (nothing changes). A command
                      packet with an uncorrectable beat (not executed).
                      ACL_WRITE_RULE whose rule was uncorrectable while
                      staged: the row is written as no rule (valid 0, the
                      rest as read); the host writes it again
8      BAD_BLOCK      ACL_FREE of anything but an exact allocated block;
                      ACL_CLAIM with no rebuild open, of a block not
                      aligned or past the pool, into a superblock in use, or
                      overlapping a claimed block
====== ============== =========================================================

Route commands
~~~~~~~~~~~~~~

* ROUTE_INSERT (vrf, af, len, prefix, next_hop): adds or replaces a route.
  Prefix bits past len are ignored. len 0 sets the VRF default.
* ROUTE_DELETE (vrf, af, len, prefix): removes a route (len 0: the default).
  Deletes never fail for memory.
* ROUTE_FLUSH (vrf, af, default_valid, default_nh): empties the (vrf, af)
  table and sets its default, whatever the old table held, even when it is
  unreadable. The flush completes after its visible write; the walk that frees
  the old trie runs after the completion and frees every block it can read.
  Blocks under an unreadable word (the whole old trie when the VRF entry was
  unreadable) stay allocated until a ROUTE_RECLAIM.
* ROUTE_RECLAIM: rebuilds the allocator maps of the node and result banks
  from the live tries. It waits for earlier route commands and flush walks and
  for every superseded route block to be released, clears those maps (keeping
  the reserved delete blocks), then reads every VRF entry and walks every
  readable trie, marking each child and result array it reaches allocated.
  Everything else in those banks becomes free: blocks under unreadable words,
  and superblocks taken out of use after an unreadable map word. A trie whose
  VRF entry is unreadable is not walked (its keys get ``lpm_ecc`` until a
  ROUTE_FLUSH of that table); below an unreadable node word nothing is walked.
  Lookups run at full rate throughout; later route commands wait for it. It
  completes OK with ``data`` = words of the arrays it marked, and its epoch
  field is the epoch at completion (it makes no visible write). FREE_WORDS of
  pools 0..11 are exact again after it.
* Allocator map errors: an allocation that reads an unreadable map word takes
  that superblock out of use (logged, RAM id 27 + pool) and allocates from
  another; a free into a superblock out of use changes nothing (for ACL_FREE:
  ECC_ERROR). A deferred release that reads an unreadable map word takes the
  superblock out of use in the same way and is dropped. Route banks get such
  superblocks back at the next ROUTE_RECLAIM; ACL pools (12..18) by
  ACL_REBUILD. While a superblock is out of use, FREE_WORDS of its pool does
  not count it.
* Route commands run one at a time, in order; each completes only after its
  change is visible and the epoch has incremented. A delete that finds its
  bank full is built in the bank's reserved block and moved out later by a
  second visible write; its completion carries the epoch of the first (the
  route is gone from that epoch on). The second write increments the epoch
  again without a completion of its own; the tables are the same at both
  epochs.

ACL commands
~~~~~~~~~~~~

ACL memory is written by the host into blocks it allocates; a table changes
only when its root flips.

* ACL_ALLOC (pool, order) returns the base of a free aligned block, or
  OUT_OF_MEMORY. A block freed but not yet released counts as free: an
  ACL_ALLOC that finds room only there waits for the release and returns it,
  or OUT_OF_MEMORY when that release finds the map word unreadable.
* ACL_FREE (pool, base, order) returns the block once no key that started
  before the command can still read it. BAD_BLOCK for anything but an exact
  allocated block (nothing changes); a block counts as free from the moment
  its ACL_FREE completes OK, so a second ACL_FREE of it is BAD_BLOCK. FREE_WORDS
  counts the block again only at its release. A second ACL_FREE whose
  superblock went out of use after the first completes ECC_ERROR: ECC_ERROR
  wins over BAD_BLOCK. A release that finds the block's map word unreadable
  takes the superblock out of use (logged) and changes nothing else; the block
  comes back free with the superblock at the next ACL_REBUILD.
* ACL_WRITE_NODE (level, row, node) and ACL_WRITE_RULE (bank, row, rule) write
  one word; the completion comes when the word is in memory. The host keeps at
  most ACL_STAGE_DEPTH writes per bank outstanding (writes whose completion it
  has not seen). Staged rules wait in a SECDED-protected RAM (RAM id 49): a
  rule found uncorrectable there is written as no rule (valid 0) and its write
  completes ECC_ERROR.
* ACL_FLIP (table, root) makes a table live: it waits for every earlier ACL
  write to be in memory, then replaces the root; its completion carries the
  new epoch. A valid root of kind 3, a cut root with row >= CUT_DEPTH or a
  leaf root with row >= RULE_ROWS completes BAD_COMMAND (nothing changes).
* ACL_REBUILD (pool, phase) and ACL_CLAIM (pool, base, order) give an ACL
  pool back the superblocks taken out of use after an unreadable map word
  (the ECC log names them: RAM id 39 + pool, address = superblock). The host
  owns ACL memory, so it names the live blocks:

  1. ACL_REBUILD start waits until no ACL_FREE of that pool is still on the
     deferred-free list, then rewrites the map of every superblock out of use
     in the pool as all free, with good check bits; those superblocks stay
     out of use. ``data`` = superblocks taken into the rebuild (0 is legal).
  2. ACL_CLAIM marks one block the host still uses as allocated. BAD_BLOCK
     (nothing changes) when the pool has no rebuild open, the block is not
     aligned or runs past the pool's end (its base too), lies in a superblock
     in use, or overlaps a block already claimed; ECC_ERROR when its map word
     reads back uncorrectable (the superblock stays out of use and is left out
     at the end). Every later claim of an aligned block in that superblock, or
     in one taken out of use after the start, completes ECC_ERROR without a
     read (nothing changes, nothing logged).
  3. ACL_REBUILD end puts the rebuilt superblocks back in use; FREE_WORDS
     counts their free words again. ``data`` = those free words (rows); a
     superblock left out counts 0 and stays out of use until the next start.
     The end reads each rebuilt superblock's map word back (an error is
     logged as on any map read); one that reads uncorrectable is left out.

  ACL_ALLOC during a rebuild allocates only from superblocks in use. A start
  while the pool's rebuild is open, or an end without one, completes
  BAD_COMMAND (nothing changes). ACL_REBUILD or ACL_CLAIM with pool > 6, and
  ACL_CLAIM with order > 6, complete BAD_COMMAND, checked before anything
  else. A block the host freed before the start must not be claimed: its
  release is done by the start, so in a superblock taken into the rebuild the
  claim succeeds and holds the block until it is freed again. While the
  rebuild is open, an ACL_FREE into a superblock taken into it completes
  ECC_ERROR without a read (nothing changes): a block claimed there stays
  allocated, and the host frees it after the end. Any other ACL_FREE runs as
  usual; its block lies in a superblock in use or taken out of use since the
  start, so a claim of it is refused as in step 2.
* ACL commands take effect in order; a command after a FLIP waits until the
  flip's epoch has incremented. Route commands are not held by ACL commands.
* Completions within the route class come in order, and within the ACL class
  in order except that write completions come when the write is in memory;
  match completions to commands by tag. A packet the framer rejects
  (BAD_COMMAND for a framing error or an unknown code, or ECC_ERROR for an
  uncorrectable beat) belongs to neither class: its completion may pass those
  of earlier commands. An ACL command with a field out of range completes
  BAD_COMMAND in ACL order.

Cut node word (40 bits, ``ilx_cut_node_t``): kind [39:38] (0 empty, 1 cut,
2 leaf), field_a [37:35], lsb_a [34:28], nbits_a [27:25], field_b [24:22],
lsb_b [21:15], nbits_b [14:12], child_base [11:0]; a leaf holds its bucket in
child_base[9:0]. Fields: 0 src (64 bits), 1 dst (128), 2 sport, 3 dport,
4 proto, 5 dscp, 6 tcp_flags; the cut takes ``value[lsb +: nbits]`` of the
right-aligned field value; nbits_a + nbits_b <= 6. The child row is
``child_base | {bits_a, bits_b}`` in the next level's cut bank. The root
(ACL_FLIP) of kind cut points at a row of cut bank 0; of kind leaf at a bucket
in row[9:0]. An empty root, or an empty node at any level, gives every key
that reaches it the table's default action, acl_hit 0. A cut at level 5 names
its bucket directly: bucket ``child_base | {bits_a, bits_b}`` (a block of rule
rows), so a path cuts up to 36 bits in six levels. A leaf's bucket is row
``bucket`` of every rule bank.

ACL_WRITE_NODE completes BAD_COMMAND with nothing written when level > 5, row
>= CUT_DEPTH, kind is 3, or a cut has a field > 6, nbits_a + nbits_b > 6,
lsb + nbits past its field's width (for nbits > 0), or child rows
``child_base | (2^(nbits_a+nbits_b) - 1)`` at or past CUT_DEPTH (RULE_ROWS at
level 5), or a leaf's bucket >= RULE_ROWS.

Rule word (357 bits, ``ilx_rule_t``): valid [356], af [355], af_care [354],
src_prefix [353:290], src_len [289:283], dst_prefix [282:155],
dst_len [154:147], sport_lo [146:131], sport_hi [130:115], dport_lo [114:99],
dport_hi [98:83], proto [82:75], proto_mask [74:67], dscp [66:61],
dscp_mask [60:55], tcp_flags [54:47], tcp_flags_mask [46:39], prio [38:27],
action [26:11], rule_num [10:0].

Reset and init
--------------

After reset every table is empty and every ACL table invalid. The block sweeps
its VRF table (2 x VRF_COUNT cycles) and allocator maps; until STATUS.init_done
key_ready_o and cmd_tready_o stay low. A reset under traffic drops every key in
flight and every queued command; the host reloads the tables.

Registers
---------

APB4, 32-bit, byte addresses. pready is always 1. pslverr on an unmapped
address, a write to a read-only register, a read of a write-only
register (ECC_CE_POP, ECC_UE_POP, ECC_FILTER_CLEAR), a write with
pstrb other than 0xF, an address not aligned to a word, or an illegal CTRL
value; such an access changes nothing. Unlisted words in 0x000..0xFFF are
unmapped. ``irq_o`` is registered: it follows IRQ_STATUS and IRQ_ENABLE one
cycle later. IRQ_STATUS[2] and STATUS_COUNT count a completion when it leaves
on the completion stream: STATUS_COUNT at its handshake, IRQ_STATUS[2] one
cycle later (irq_o one more).

======== ================ ======= =================================================
addr     name             access  content
======== ================ ======= =================================================
0x000    ID               RO      0x494C5850
0x004    VERSION          RO      0x00010000
0x008    PARAM_VRF        RO      VRF_COUNT
0x00C    PARAM_NODE       RO      NODE_DEPTH (node bank k holds Q[k]/4 of it,
                                  see SRAM macros)
0x010    PARAM_RESULT     RO      RESULT_DEPTH
0x014    PARAM_ACL        RO      [7:0] RULES_PER_BUCKET, [15:8] ACL_STAGE_DEPTH,
                                  [23:16] ACL_TABLES, [31:24] OUT_CREDITS
0x018    PARAM_ACL_MEM    RO      [15:0] CUT_DEPTH, [31:16] RULE_ROWS
0x020    CTRL             RW      [8:0] SLOT_RATIO (16..256), reset 64; [31:9]
                                  ignored, read 0 (only SLOT_RATIO outside
                                  16..256 is an illegal value)
0x024    STATUS           RO      [0] init_done, [1] route busy, [2] ACL busy,
                                  [3] command path empty (FIFO, framer and
                                  class queues)
0x028    EPOCH            RO      current epoch
0x030    IRQ_STATUS       RO/W1C  [0] an ECC log not empty (live), [1] uncorrectable
                                  error seen (W1C), [2] command error: a
                                  completion with status >= 3 (W1C)
0x034    IRQ_ENABLE       RW      [2:0], reset 0; irq_o = OR of status & enable
0x040    ECC_CORR_COUNT   RO      corrected errors, saturating
0x044    ECC_UNCORR_COUNT RO      uncorrectable errors, saturating
0x048    ECC_CE_STATUS    RO/W1C  corrected log: [4:0] records held (0..16),
                                  [8] overflow (W1C)
0x04C    ECC_CE_HEAD0     RO      [31] valid, [30] uncorrectable (0), [29:24] RAM
                                  id, [23] damaged (the record was unreadable in
                                  the log's RAM), [9:0] syndrome
0x050    ECC_CE_HEAD1     RO      [16:0] word address
0x054    ECC_CE_HEAD2     RO      [31] table valid, [12] af, [11:0] vrf
0x058    ECC_CE_POP       WO      any write pops the head record
0x05C    ECC_FILTER_CLEAR WO      [0] empty the corrected filter, [1] empty the
                                  uncorrectable filter
0x0B0    ECC_UE_STATUS    RO/W1C  uncorrectable log: as ECC_CE_STATUS
0x0B4    ECC_UE_HEAD0     RO      as ECC_CE_HEAD0 ([30] = 1)
0x0B8    ECC_UE_HEAD1     RO      as ECC_CE_HEAD1
0x0BC    ECC_UE_HEAD2     RO      as ECC_CE_HEAD2
0x0C0    ECC_UE_POP       WO      any write pops the head record
0x060    KEY_COUNT        RO      keys accepted (wraps)
0x064    RESULT_COUNT     RO      results delivered (wraps)
0x068    CMD_COUNT        RO      command packets received, bad ones too (wraps)
0x06C    CPL_COUNT        RO      completions sent (wraps)
0x080+4s STATUS_COUNT[s]  RO      completions with status s = 0..8 (wraps)
0x100+4p FREE_WORDS[p]    RO      free words (rows) of allocator pool p = 0..18
======== ================ ======= =================================================

Allocator pools: 0..10 node banks (levels), 11 result bank, 12..17 cut banks
(levels 0..5), 18 rule rows. A route table of the default build reserves one
64-word block in each node bank and one 32-word block in the result bank for
deletes; FREE_WORDS excludes them. FREE_WORDS after init: depth(k) - 64 for
pool k = 0..10 (node bank depths under SRAM macros), RESULT_DEPTH - 32 for
pool 11, CUT_DEPTH for 12..17, RULE_ROWS for 18.

ECC log
~~~~~~~

Every read of a SECDED-protected RAM that finds an error is counted
(ECC_CORR_COUNT, ECC_UNCORR_COUNT: all events of a cycle count). Records go
to two 16-record FIFOs, one for corrected and one for uncorrectable errors,
so corrected errors never crowd out an uncorrectable one. Sources are served
round robin, one record per cycle; each source holds one record waiting, and
an uncorrectable event replaces a corrected one waiting there. An event that
finds its source's record waiting is counted only; it sets the overflow bit
of its log unless it is for the same word as the waiting record.

Each log has a filter of the (RAM id, address) of its last 16 logged records:
an event that matches one is counted but not logged again, so a word read by
every key logs once. ECC_FILTER_CLEAR empties a filter (software does so once
it has repaired the word or wants repeats again). A record that finds its log
full is dropped and sets that log's overflow bit; it does not enter the
filter.

The logs are RAMs with SECDED of their own (RAM ids 50 and 51, address = log
entry). A record with a corrected error there reads as logged; one with an
uncorrectable error reads as stored, HEAD0[23] set ([31] and [30] stay right),
and pops as usual. Either error is counted and logged like that of any other
RAM, into the log of its kind; it is found when the record moves to the head
register, which may be before software reads it.

Records of the VRF table, node banks and result bank name the route table
(HEAD2: vrf, af, table valid = 1): the key's for a lookup, the command's for a
route command's read, the walked table's for a flush walk or ROUTE_RECLAIM.
Other RAMs give table valid = 0.

======= =============================== ==========================
RAM id  RAM                             address
======= =============================== ==========================
0       VRF table                       {vrf, af}
1..11   node bank 0..10                 word
12      result bank                     word
13..18  cut bank 0..5                   row
19..26  rule bank 0..7                  row
27..45  allocator map of pool 0..18     superblock
46      result FIFO                     entry
47      command FIFO                    entry
48      completion FIFO                 entry
49      ACL rule staging                entry: bank x
                                        ACL_STAGE_DEPTH + slot
50      corrected-error log             entry
51      uncorrectable-error log         entry
======= =============================== ==========================

SRAM macros
-----------

The block ends at the SRAM macro ports. Every RAM of more than 4,096 bits is
an ``ilx_ram_sp_ecc`` (single port) or ``ilx_ram_1r1w`` wrapper over ASAP7
fakeram or fakeregfile macros; smaller ones are flops, except the completion
FIFO and the two ECC logs, which are fakeregfile macros too. A wrapper stores
codewords ``{check, data}`` (Hsiao SECDED, check bits above the data bits);
data layouts are the structs above:

* node word (231 data bits): int_bitmap [230:105], ext_bitmap [104:41],
  child_base [40:26], result_base [25:9], reserved [8:0];
* VRF entry (36): default_valid [35], default_nh [34:15], root_valid [14],
  root_ptr [13:0];
* result word (80): next hop of lane i at [20i+19:20i];
* cut node (40) and rule (357) as above;
* allocator map word (128): occupancy [63:0], block start [127:64] (bit w for
  word w of the superblock).

Node banks differ in depth: bank k holds depth(k) = NODE_DEPTH / 4 x Q[k]
words, 172K words in all at the default NODE_DEPTH of 16K (11 equal banks
would be 176K). The delete scratch block of bank k is its top 64 words,
depth(k) - 64 .. depth(k) - 1. child_base (15 bits) reaches the deepest bank;
root_ptr (14 bits) reaches bank 0. NODE_DEPTH is a multiple of 256 in
1K..16K, so every bank is a whole number of 64-word superblocks (at least 8).

===== == == == == == == == == == == ==
level 0  1  2  3  4  5  6  7  8  9  10
===== == == == == == == == == == == ==
Q[k]  4  3  3  8  6  4  3  6  2  2  2
===== == == == == == == == == == == ==

========== ====== ====== ====== ====== ====== ====== ====== ====== ===== ===== =====
NODE_DEPTH bank 0 1      2      3      4      5      6      7      8     9     10
========== ====== ====== ====== ====== ====== ====== ====== ====== ===== ===== =====
16,384     16,384 12,288 12,288 32,768 24,576 16,384 12,288 24,576 8,192 8,192 8,192
1,024      1,024  768    768    2,048  1,536  1,024  768    1,536  512   512   512
========== ====== ====== ====== ====== ====== ====== ====== ====== ===== ===== =====

Software derives the bank depths from PARAM_NODE and this table
(``ILX_NODE_BANK_DEPTH`` in the register header); the shares are the same in
every build, so there is no register per bank.

Route table format (for testbench memory walks): a node at level k covers
address bits [6k, 6k+5] from the MSB. A prefix of length len >= 1 sits in the
node at level ceil(len/6)-1 on its path with remainder length
j = len - 6*level and remainder r (its j bits): int_bitmap bit (2^j - 2) + r;
its next hop is entry popcount(int_bitmap below that bit) of the node's result
array, word result_base | i/4, lane i mod 4. The child for chunk c (ext bit c)
is node child_base | popcount(ext_bitmap[c-1:0]) of bank k+1. Roots are in
node bank 0 at the VRF entry's root_ptr. Arrays are power-of-two blocks
aligned to their size (child array of n nodes: 2^ceil(log2 n) words; result
array of m entries: ceil(m/4) words rounded up to a power of two).

Tiling: wrapper instance ``W`` of DEPTH words holds word a in macro
``W.g_tile_row[a / MD].g_tile_col[c].u_macro`` at row a mod MD, codeword bit
i in column c = i / MW at macro bit i mod MW, where MD x MW is the macro
chosen for that wrapper. The testbench's macro models provide
``ilx_sram_fault_pkg`` to flip stored bits by wrapper path, word and codeword
bit (``dv/models``).
