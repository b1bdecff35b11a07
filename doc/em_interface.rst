Exact-match block interface
===========================

What is seen at the ports and registers of ``ilx_em_top``: exact match of
IPv4 and IPv6 host routes and MPLS labels in a 5-way cuckoo table, one key per
clock, with inserts, deletes, flushes and a hitless rehash under full-rate
lookups. Types are the packed structs of ``rtl/em/ilx_em_pkg.sv``; bit
positions are those of the packed layouts (first field at the top). The
command framing, APB4 rules and ECC log follow the Ilex-LPM interface;
only what differs or is new is written out here.

Parameters
----------

================= ========= ============== ======================================
parameter         default   range          meaning
================= ========= ============== ======================================
EM_ROWS           16384     1K..16K, 2^n   rows per way (5 ways)
EM_SEARCH         128       16..256        rows one search may read (below)
OUT_CREDITS       10        fixed          results in the pipe and result FIFO
SLOT_RATIO_RESET  64        16..256        reset value of CONTROL.SLOT_RATIO
================= ========= ============== ======================================

Ports
-----

=================== ===== ===================================================
port                dir   meaning
=================== ===== ===================================================
clk                 in    one clock, 400 MHz
rst_ni              in    asynchronous active-low reset; deassertion is
                          synchronized inside
key_valid_i/ready_o       key stream, ``ilx_em_key_t`` (158 bits) on key_i
result_valid_o/     out   result stream, ``ilx_em_result_t`` (59 bits) on
result_ready_i            result_o
cmd_t*              in    AXI4-Stream commands: tvalid, tready, tdata 256,
                          tlast
cpl_t*              out   AXI4-Stream completions, one beat each, tlast = 1
psel_i .. pslverr_o       APB4 as ``ilx_top``: 12-bit byte address, 32-bit
                          data, pready always 1
irq_o               out   level interrupt (registered)
slot_phase_i        in    ``slot_phase_o`` of ``ilx_top``: high in the cycle
                          *before* each of its slot cycles (Timing), low
                          from the second edge after its rst_ni falls
=================== ===== ===================================================

The block has no SRAM macro ports: as in ``ilx_top`` the macros sit inside the
RAM wrappers (see SRAM). Streams follow the usual valid/ready rules, as in
``ilx_top``.

Key
---

========= ========= ==========================================================
bits      field     meaning
========= ========= ==========================================================
157:142   tag       returned in the result
141:140   kind      0 IPv4 host, 1 IPv6 host, 2 MPLS label, 3 reserved
139:128   table     VRF for host routes, label space for labels (0 on most
                    platforms); all 4,096 values legal
127:0     value     MSB-aligned: IPv4 in [127:96], IPv6 [127:0], label
                    [127:108]
========= ========= ==========================================================

Bits of ``value`` below the kind's width are ignored everywhere: they are
cleared before hashing, storing and comparing, so a key and a command that
differ only there name the same entry. The masked ``{kind, table, value}`` is
the 142-bit *hash key* ``k``: kind [141:140], table [139:128], value [127:0].

Result
------

======= ========= ============================================================
bits    field     meaning
======= ========= ============================================================
58:43   tag       from the key
42      hit       the key is in the table
41:22   next_hop  stored payload; 0 without a hit
21:10   data      stored payload (opaque, e.g. a label operation); 0 without
                  a hit
9:2     epoch     low 8 bits of the epoch of the key's observation cycle
1       ecc       no hit, and a candidate word was uncorrectable; or the
                  result was uncorrectable in the result FIFO
0       bad_kind  kind 3: hit 0, ecc 0, payload 0
======= ========= ============================================================

Answer: the payload of the entry whose kind, table and masked value equal the
key's. During a move an entry sits in two rows with the same payload; the
answer is that payload. A key of a table under flush (EM_FLUSH) misses.

Timing
------

* A key accepted in cycle t (``key_valid_i & key_ready_o``) is hashed in t+1
  and *observed* in t+2: all five ways are read in that cycle, and the result
  answers for the table as it is then. With the result FIFO empty the result
  is valid in t+7, for every kind. After an output stall, with
  ``result_ready_i`` high again, the latency is at most 12.
* Credits: at most OUT_CREDITS = 10 keys are in the pipe and the result FIFO;
  the pipe never stalls. Results leave in key order; no key is lost or
  duplicated.
* ``key_ready_o`` is low before init is done, with no credit, and in a
  *reserved cycle*: a slot cycle after a cycle in which the block had update
  work (a command taken from the command FIFO and not yet completed).
* Slot cycles: CONTROL.PHASE_EXT = 0: one cycle in every CONTROL.SLOT_RATIO
  cycles, at a fixed phase of the block's own free-running counter.
  PHASE_EXT = 1: cycle t+1 for every cycle t in which ``slot_phase_i`` is
  high (ilx_top's SLOT_RATIO then governs both blocks; CONTROL.SLOT_RATIO is
  not used). A parser that offers each IP key to both blocks in the same
  cycle then loses one cycle in SLOT_RATIO to both, not two.
* The update engine reads and writes the ways only in *update slots*: cycles
  in which no key is observed, which are the cycles two after a cycle with no
  key accepted (reserved, no key offered, no credit, init). At SLOT_RATIO 64 under saturating keys with
  the output ready, at least 63 keys are accepted in every 64 cycles during
  any command.

``slot_phase_i`` leads the slot cycle by one cycle so that the block can drop
``key_ready_o`` from a flop; the Exact-match table architecture (Ports and
formats) had it high *in* the slot cycle, which leaves either a combinational
path from ``slot_phase_i`` to ``key_ready_o`` or, registered, a reservation
one cycle late (62 of 64 keys for both blocks together).

Table and consistency
---------------------

The block holds a *set* S of entries, each (kind, table, value) → (next_hop,
data), at most one per key. Way w (0..4) has EM_ROWS rows of one entry each
(175 data bits, ``ilx_em_entry_t``); a key's candidate row in way w is
``row_w(k)`` (Hash generator). A lookup reads its five candidate rows.

* Epoch: 32 bits (register EPOCH), 0 after reset. It advances by one with each
  change of S, in the update slot of the write that makes the change, so a key
  observed in the next cycle sees the change and its epoch. ``S_E`` is S after
  the E-th change.
* Each result equals the answer of ``S_E``, E the epoch of its observation
  cycle; ``result.epoch = E mod 256``. E is the epoch in force at the key's
  accept, plus at most 2. The only exceptions are the ECC cases: a key whose
  entry sits in an uncorrectable word gets hit 0, ecc 1 until the row is
  cleared.
* Changes (one epoch each): an insert of a new key; an insert of a present key
  with another payload; a delete that finds its key; a flush (once, when its
  filter starts, whatever it then clears); a row clear of a valid or
  uncorrectable row. Nothing else changes S or the epoch: moves, rehash, row
  reads, and every command that completes TABLE_FULL, NOT_FOUND, BAD_COMMAND
  or ECC_ERROR (a flush excepted).
* A completion with ``changed`` = 1 carries the epoch E of its change, and
  ``S_E`` is ``S_{E-1}`` with that command applied. Completions come in
  command order, so a model applies them in order.
* Moves never make a key of S miss or change its answer: a moved entry is
  written to its new row before its old row is overwritten.

Commands
--------

Framing is that of ``ilx_top`` (Ilex-LPM interface, Commands): tdata[31:0] is
the header (code [3:0], beats [5:4], tag [23:8], other bits 0). Every
exact-match command is one beat: beats = 1 and tlast = 1. A packet with
another beat count, tlast 0 on its first beat, a code that is no opcode
(0, 7..14) or a stray continuation (0xF at a packet start) completes
BAD_COMMAND with the code and tag of its first beat; its beats are dropped
through the one with tlast. A beat that is uncorrectable in the command FIFO
completes ECC_ERROR (RAM id 6), not executed, with its packet's code and tag
as read. Unlike ``ilx_top``, every completion, these included, comes in
command order.

Body fields (tdata bits; all other bits 0, ignored):

==== ============ =============================================================
code opcode       body
==== ============ =============================================================
1    EM_INSERT    data [43:32], next_hop [63:44], value [191:64], table
                  [203:192], kind [205:204]
2    EM_DELETE    as EM_INSERT; next_hop and data ignored
3    EM_REHASH    seed [95:32], way [98:96]
4    EM_FLUSH     table [43:32], kind [45:44]
5    EM_CLEAR_ROW row [45:32], way [48:46]
6    EM_READ_ROW  row [45:32], way [48:46]
==== ============ =============================================================

BAD_COMMAND, nothing done: kind 3 (INSERT, DELETE, FLUSH); way >= 5 (REHASH,
CLEAR_ROW, READ_ROW); seed 0 (REHASH); row >= EM_ROWS (CLEAR_ROW, READ_ROW);
and the framing errors above.

Completion (one beat, tlast 1; bits 88:0 as in ``ilx_top``):

======== ============= ========================================================
bits     field         meaning
======== ============= ========================================================
3:0      opcode        of the command (the received code for BAD_COMMAND)
7:4      status        below
23:8     tag           of the command
55:24    epoch         with changed = 1: the epoch of its change; else the
                       epoch when it completed
87:56    data          per command, below
88       ecc           the beat was uncorrectable in the completion FIFO (RAM
                       id 7): the other fields are as read and may be wrong
90:89    row_kind      row commands: the entry read; else 0
102:91   row_table
230:103  row_value
250:231  row_next_hop
251      changed       the command changed S and advanced the epoch by one
255:252  --            0
======== ============= ========================================================

``data`` (bit 56 is data bit 0):

================================ =============================================
command, status                  data
================================ =============================================
INSERT OK, REPLACED; DELETE OK   row [13:0], way [16:14], moves [23:20]: where
                                 the key is written (REPLACED: its lowest
                                 matching way) or was cleared; moves = entries
                                 moved by the insert's path (0..7)
INSERT, DELETE ECC_ERROR         row [13:0], way [16:14] of the uncorrectable
                                 word that stopped it
INSERT TABLE_FULL                [8:0] rows read by the reference search (at
                                 most EM_SEARCH; read-ahead is not counted)
REHASH (any status)              [15:0] entries moved out of the way
FLUSH (OK, ECC_ERROR)            [16:0] entries cleared, [31:17] uncorrectable
                                 rows skipped (saturating)
CLEAR_ROW, READ_ROW              [11:0] the entry's data, [13:12] row state
                                 (0 empty, 1 valid, 2 uncorrectable: fields
                                 as read, uncorrected), [16:14] way
others                           0
================================ =============================================

Status (codes as in ``ilx_top`` where the meaning is the same; IRQ command
error for 3 and above):

====== ============ ===========================================================
status name         when
====== ============ ===========================================================
0      OK           done as below
1      REPLACED     insert of a key already present (payload rewritten, or
                    the same payload: no write, changed 0)
2      NOT_FOUND    delete of an absent key (no candidate uncorrectable)
3      TABLE_FULL   insert: no path within EM_SEARCH rows; rehash: an entry
                    of the way found no path. Nothing lost (below)
6      BAD_COMMAND  field or framing errors above
7      ECC_ERROR    an uncorrectable word stopped the command (ECC cases);
                    command FIFO word uncorrectable
====== ============ ===========================================================

Commands run one at a time, in order; the command FIFO (16 beats) then
backpressures ``cmd_tready_o``. A command's completion is pushed after its
last write has been performed.

EM_INSERT (kind, table, value, next_hop, data)
  Probe: the five candidate rows are read in one update slot.

  1. The key is in a readable row: every such row gets the new payload in one
     update slot, REPLACED, changed 1; same payload: no write, REPLACED,
     changed 0.
  2. Else a candidate is uncorrectable: ECC_ERROR, nothing written.
  3. Else a candidate is empty: the key goes to the lowest such way, OK.
  4. Else search (below). A path found is executed from its empty end: OK
     with the moves; only its last write (the key into its row) changes S.
     No path: TABLE_FULL, nothing written.

EM_DELETE (kind, table, value)
  Probe as for insert. Found in readable rows: all cleared in one update
  slot, OK. Else a candidate uncorrectable: ECC_ERROR, nothing written. Else
  NOT_FOUND.

EM_REHASH (way d, seed)
  Drains way d, then gives it the matrix of the new seed. Rows of way d are
  scanned 0 .. EM_ROWS-1; each valid entry e at (d, r) is moved out: its
  candidate rows in the other four ways are read (lowest empty way wins), else
  a search that never enters way d (at most EM_SEARCH reads per entry); the
  path is executed from its empty end,
  its last two writes being e into its new row and then (d, r) cleared. When
  the way is empty, the seed is expanded into way d's matrix; SEED[d] shows
  the new seed and the command completes OK once no key hashed with the old
  matrix is still to be observed. An entry with no path: TABLE_FULL; an
  uncorrectable word in way d: ECC_ERROR. In both cases the way keeps its old
  matrix and its remaining entries, the moved ones stay in their new rows, and
  no key is lost. The epoch never changes. A drain needs the other four ways
  to hold every entry, so it cannot succeed above 80% fill; the model figures
  for EM_SEARCH 128 are in the Exact-match block microarchitecture (Search). A
  seed equal to another way's is allowed (the two ways then hash alike).

EM_FLUSH (kind, table)
  In its first update slot a filter on (kind, table) starts and the epoch
  advances (changed 1): every key of that table observed from the next cycle
  on misses (hit 0, ecc 0, payload 0). The rows are then scanned, rows
  0 .. EM_ROWS-1 of all five ways, and each valid readable entry of that
  table is cleared; the filter drops after the last clear. OK with the count;
  uncorrectable rows are skipped (not written) and counted, and the flush
  then completes ECC_ERROR. A flush takes about EM_ROWS + (rows cleared in
  the busiest way) update slots.

EM_CLEAR_ROW (way, row)
  Reads the row and writes it empty. Valid readable entry: its fields are
  returned (row state 1), the key leaves S, changed 1. Uncorrectable: the row
  is cleared, its raw fields are returned (state 2), changed 1: whatever key
  it held leaves S. Empty: nothing written, state 0, changed 0. The repair
  after an uncorrectable word: EM_CLEAR_ROW, then re-insert the keys the
  host holds whose ``row_way(k)`` is that row.

EM_READ_ROW (way, row)
  Returns the row as EM_CLEAR_ROW does and changes nothing (OK, changed 0).

Search and placement
~~~~~~~~~~~~~~~~~~~~

Placement is exact, so a model can compute every row of the table and every
TABLE_FULL. The search builds a list of *nodes* (way, row, parent, depth),
indexed in the order they are appended:

* Insert of k: nodes 0..4 are the probe rows ``(w, row_w(k))``, w = 0..4,
  depth 1 (all valid and readable, else the probe decided). Drain of e from
  way d: the level-1 nodes are e's candidate rows in the four other ways in
  ascending way order; an empty one ends the search at once, an uncorrectable
  one is kept but not expanded.
* Nodes are *processed* in index order. A node of depth >= 2 is first read:
  the read counts against EM_SEARCH; empty (valid 0, readable) ends the search
  with a path to it; uncorrectable: not expanded; correctable: corrected and
  used.
* Expanding node n, holding entry e, depth < 8: for each way w' in ascending
  order, w' != way(n) and (drain) w' != d, the child ``(w', row_w'(e))`` is
  appended with depth + 1, unless it equals (way, row) of n's parent chain.
  Other repeats are allowed.
* TABLE_FULL when EM_SEARCH rows have been read without an empty one, or
  when the list is exhausted.

A path ends at the empty node p: its chain ``p = n_D, n_{D-1}, .., n_1`` back
to a level-1 node. Execution: the entry of ``n_{D-1}`` is copied into p, then
that of ``n_{D-2}`` into ``n_{D-1}``, and so on; finally the new key is written
into ``n_1`` (insert) or e into ``n_1`` and its old row cleared (drain). Each
entry is read again just before it is copied; it must be valid and hash to
its new row. A drained entry e is the exception: it is copied as the scan
read it, since only clears write way d during a drain.

The engine may read ahead: up to 8 rows past those the reference search reads.
Such reads change nothing; errors they find are counted and logged like any
other, so ECC counts of a test with errors on search paths are a lower bound.

Reference pseudo-code of one insert's search (``read`` returns the entry or
EMPTY or UNCORR)::

    nodes = [(w, row_w(k), parent=None, depth=1) for w in 0..4]
    i, reads = 0, 0
    while i < len(nodes):
        n = nodes[i]
        if n.depth > 1:
            x = read(n); reads += 1
            if x is EMPTY: return path(n)
            if reads == EM_SEARCH: return TABLE_FULL
            if x is UNCORR: i += 1; continue
        if n.depth < 8:
            for w2 in 0..4, w2 != n.way:
                c = (w2, row_w2(entry(n)))
                if c not in chain(n): nodes.append(c, parent=n, depth=n.depth+1)
        i += 1
    return TABLE_FULL

ECC cases
---------

Every word with a correctable error is corrected and used as corrected (a word
read but not written stays as it is). Every error is counted and logged
(ECC log). Uncorrectable cases:

================================== ============================================
where                              outcome
================================== ============================================
lookup, another candidate holds    hit with that payload, ecc 0
the key readable
lookup, no readable match          hit 0, ecc 1, payload 0
lookup of a table under flush      hit 0, ecc 0 (the read is still logged)
kind-3 key                         no bank is read; bad_kind only
insert or delete probe, key not    ECC_ERROR, nothing written, data = the
in a readable candidate            word's way and row; the key may be in it
insert or delete probe, key found  as without the error; only readable rows
readable                           are written
search row                         skipped: not expanded, not empty; counts
                                   against EM_SEARCH
re-read before the first copy of   ECC_ERROR, nothing written
a path
re-read after a copy (mid-path)    the source row of the entry just copied is
                                   cleared (its copy holds it), then
                                   ECC_ERROR: no key in two rows, S unchanged
re-read invalid or hashing         as the two rows above
elsewhere
drain, word in way d               the drain stops ECC_ERROR (data = moved);
                                   the way keeps its old matrix
drain, level-1 or search row       skipped as a search row
flush scan                         skipped, counted, ECC_ERROR after the scan
row clear / row read               state 2, raw fields; clear writes it empty
result FIFO (RAM id 5)             the result keeps its place: tag, epoch,
                                   bad_kind as read; ecc 1, hit 0, payload 0
command FIFO (RAM id 6)            ECC_ERROR, not executed (Commands)
completion FIFO (RAM id 7)         completion bit 88 set
ECC log RAMs (ids 8, 9)            HEAD0[23] damaged, as in ``ilx_top``
================================== ============================================

An uncorrectable word is never treated as empty and never overwritten except
by EM_CLEAR_ROW.

Hash generator
--------------

Row hash (H3): ``row_w(k)`` bit i = parity(``M_w[i] & k``) for i = 0 ..
log2(EM_ROWS)-1, where ``M_w[i]`` is a 142-bit row of way w's matrix and k
the hash key (bit j of k as in Key: j = 141..140 kind, 139..128 table,
127..0 masked value). A smaller build uses the first log2(EM_ROWS) matrix
rows of the same expansion, so its rows are the low bits of the 16K rows.

Matrix expansion from a 64-bit seed s (xoroshiro128++, all arithmetic modulo
2^64, ``rotl`` a 64-bit left rotation):

1. state: ``s0 = s``, ``s1 = s + 0x9E3779B97F4A7C15``;
2. each step outputs ``rotl(s0 + s1, 17) + s0``, then updates
   ``t = s1 ^ s0; s0 = rotl(s0, 49) ^ t ^ (t << 21); s1 = rotl(t, 28)``;
3. the first 8 outputs are dropped; the next are ``W_0, W_1, ..``;
4. ``M_w[i]`` bit j = ``W_(3i + j/64)`` bit (j mod 64), j = 0..141 (bits
   14..63 of ``W_(3i+2)`` are not used).

The additions make the matrix bits non-linear functions of the seed. With a
linear recurrence expanded in sequence (xorshift, an LFSR) every matrix bit is
a linear function of the seed and every row bit of every way depends on the
key only through one fixed 64-bit linear digest of it: keys equal in it (the
key has 142 bits) collide in every way under every seed, and no rehash
separates them. The script checks the property: over 200 seeds the 142 bits
of each matrix row are linearly independent (a plain xorshift expansion gives
rank 64). Seed 0 is refused (BAD_COMMAND) as the Exact-match table
architecture (Table and hash) fixes; this generator gives it no special matrix.

Reset seeds, way 0..4: ``0x243F6A8885A308D3``, ``0x13198A2E03707344``,
``0xA4093822299F31D0``, ``0x082EFA98EC4E6C89``, ``0x452821E638D01377``.

Vectors, from ``doc/em_hash_vectors.py`` (an independent implementation of
this section; run it to print them):

* seed ``0x0123456789ABCDEF``: W_0..W_3 = ``0x3DB31A46A549A703``,
  ``0xB0C2944068F7DF6A``, ``0xEDF5790DEEC666E2``, ``0x33C4911BA24A41CB``;
* reset seed of way 0: W_0..W_2 = ``0xA110C2A50A4FEF73``,
  ``0x13BD279924AF19FF``, ``0x6762345C3FB681AE``; ``M_0[0]`` (bits 141..0) =
  ``0x01AE13BD279924AF19FFA110C2A50A4FEF73``.

Keys and their hash keys:

====== =========================== ==========================================
key    meaning                     hash key k (bits 141..0)
====== =========================== ==========================================
A      IPv4 10.1.2.3, table 5      ``0x00050A010203000000000000000000000000``
B      IPv6 2001:db8::1, table 7   ``0x100720010DB8000000000000000000000001``
C      label 100000, space 0       ``0x2000186A0000000000000000000000000000``
====== =========================== ==========================================

Their rows under the reset seeds (ways 0..4), and in way 0 under seed
``0x0123456789ABCDEF``:

==== ======== ======= ======= ======= ======= ======= ==============
key  EM_ROWS  way 0   way 1   way 2   way 3   way 4   way 0, seed
==== ======== ======= ======= ======= ======= ======= ==============
A    1,024    843     184     131     406     896     710
A    16,384   13131   1208    8323    14742   15232   8902
B    1,024    235     635     582     703     947     558
B    16,384   6379    11899   7750    12991   1971    10798
C    1,024    331     460     271     5       980     384
C    16,384   7499    13772   15631   7173    8148    15744
==== ======== ======= ======= ======= ======= ======= ==============

The IPv4 key with value bits [95:0] set gives the same hash key and rows.

Registers
---------

APB4, 32-bit, byte addresses, pready always 1; pslverr and its rules as in
``ilx_top`` (unmapped address, write to a read-only register, read of a
write-only one, pstrb other than 0xF, unaligned address, an illegal CONTROL
value; such an access changes nothing). ``irq_o`` = OR of IRQ_STATUS &
IRQ_ENABLE, one cycle later. Counters wrap unless said otherwise.

======== ================ ======= =================================================
addr     name             access  content
======== ================ ======= =================================================
0x000    ID               RO      0x494C5845 ("ILXE")
0x004    VERSION          RO      0x00010000
0x008    PARAM_ROWS       RO      EM_ROWS
0x00C    PARAM_EM         RO      [7:0] ways (5), [15:8] OUT_CREDITS, [24:16]
                                  EM_SEARCH
0x020    CONTROL          RW      [8:0] SLOT_RATIO (16..256, reset
                                  SLOT_RATIO_RESET), [16] PHASE_EXT (reset 0):
                                  slot cycles from ``slot_phase_i``; other bits
                                  ignored, read 0
0x024    STATUS           RO      [0] init_done, [1] busy (a command in
                                  progress), [2] flush filter active, [3]
                                  command path empty (FIFO, framer, no command
                                  in progress, completion pushed)
0x028    EPOCH            RO      current epoch
0x030    IRQ_STATUS       RO/W1C  [0] an ECC log not empty (live), [1]
                                  uncorrectable error seen (W1C), [2] command
                                  error: a completion with status >= 3 left
                                  (W1C); set one cycle after STATUS_COUNT
                                  counts it at its handshake (irq_o one more)
0x034    IRQ_ENABLE       RW      [2:0], reset 0
0x040    ECC_CORR_COUNT   RO      corrected errors, saturating
0x044    ECC_UNCORR_COUNT RO      uncorrectable errors, saturating
0x048    ECC_CE_STATUS    RO/W1C  as ``ilx_top``: [4:0] records, [8] overflow
0x04C    ECC_CE_HEAD0     RO      [31] valid, [30] uncorrectable (0), [29:24]
                                  RAM id, [23] damaged, [9:0] syndrome
0x050    ECC_CE_HEAD1     RO      [16:0] row (ways) or entry (FIFOs, logs)
0x054    ECC_CE_HEAD2     RO      0
0x058    ECC_CE_POP       WO      any write pops the head record
0x05C    ECC_FILTER_CLEAR WO      [0] corrected filter, [1] uncorrectable filter
0x060    KEY_COUNT        RO      keys accepted
0x064    RESULT_COUNT     RO      results delivered
0x068    CMD_COUNT        RO      command packets received, bad ones too
0x06C    CPL_COUNT        RO      completions sent
0x070    HIT_COUNT        RO      lookups that hit (counted at the pipe, before
                                  the result FIFO)
0x074    LOOKUP_ERR_COUNT RO      lookups with ecc or bad_kind (at the pipe)
0x080+4s STATUS_COUNT[s]  RO      completions sent with status s = 0..7
0x0B0    ECC_UE_STATUS    RO/W1C  uncorrectable log, as ECC_CE_STATUS
0x0B4    ECC_UE_HEAD0     RO      as ECC_CE_HEAD0 ([30] = 1)
0x0B8    ECC_UE_HEAD1     RO      as ECC_CE_HEAD1
0x0BC    ECC_UE_HEAD2     RO      0
0x0C0    ECC_UE_POP       WO      any write pops the head record
0x100+4k ENTRIES[k]       RO      entries of kind k = 0..2 in S (below)
0x120+8w SEED_LO[w]       RO      seed of way w = 0..4 in force, bits [31:0]
0x124+8w SEED_HI[w]       RO      bits [63:32]
======== ================ ======= =================================================

Reset values: CONTROL as listed, IRQ_ENABLE 0, EPOCH, counters, ENTRIES and
the ECC logs 0 or empty, SEED the reset seeds. CONTROL with SLOT_RATIO outside
16..256 is refused (pslverr). SLOT_RATIO takes effect as in ilx_top (at the
own counter's next reload), PHASE_EXT in the cycle after the write: a switch
while a command runs can put two reserved cycles within SLOT_RATIO cycles,
below the 63 keys in 64 that hold with PHASE_EXT steady. With PHASE_EXT 1 and
``slot_phase_i`` held low the block reserves no cycle, so under saturating
keys its commands make no progress. ENTRIES counts inserts of new keys minus
deletes, flushed entries and cleared valid rows; a cleared uncorrectable row
counts against the kind as read (which may be wrong), and a skipped row of a
flush stays counted until it is cleared.

ECC log
~~~~~~~

As in ``ilx_top`` (two 16-record logs, corrected and uncorrectable, per-source
holding registers, filters of the last 16 logged words, overflow bits). RAM
ids:

======= ======================== =======================
RAM id  RAM                      address (HEAD1)
======= ======================== =======================
0..4    way 0..4                 row
5       result FIFO              entry
6       command FIFO             entry
7       completion FIFO          entry
8       corrected-error log      entry
9       uncorrectable-error log  entry
======= ======================== =======================

A way word is logged by every read that finds the error: lookups (filtered
as in ``ilx_top``, so a word read by every key logs once) and the engine's
reads.

Reset and init
--------------

After reset S is empty, the epoch is 0, the seeds are the reset seeds and
CONTROL holds its reset value. The block writes every row of every way empty
(EM_ROWS cycles, the five ways at once) and expands the five reset seeds;
STATUS.init_done rises within EM_ROWS + 512 cycles. Until then
``key_ready_o`` and ``cmd_tready_o`` are low. A reset drops every key in
flight, every queued command and any command in progress (a rehash included:
the way's new seed is lost with everything else); the host reloads the table.

Interrupts
----------

``irq_o`` as in Registers: ECC log not empty (live), uncorrectable error seen,
and command error (TABLE_FULL, BAD_COMMAND, ECC_ERROR), each enabled by its
IRQ_ENABLE bit.

SRAM
----

Each way is one ``ilx_ram_sp_ecc`` of EM_ROWS x 184-bit codewords ``{check
[183:175], entry [174:0]}`` (Hsiao SECDED as in ``ilx_top``): at 16K, 8 x 5
``fakeram7_2048x39`` macros per way, 200 in all. Entry layout: valid [174],
kind [173:172], table [171:160], value [159:32] (masked), next_hop [31:12],
data [11:0]. Wrapper instance ``u_pipe.g_way[w].u_ram`` of ``ilx_em_top``
tiles as described in the Ilex-LPM interface (SRAM macros), so the
testbench's fault package flips bits by wrapper path, row and codeword bit.
