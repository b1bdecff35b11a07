Plan review
===========

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. Each worked concrete cases through
it: ordinary operation; limits, errors and mode changes; budgets. Each fault
below was shown with its failing case and the plan was fixed before RTL.
Tests named below are top-level tests (``make -C dv run.<name>``, ``make -C
dv/em run.<name>``) or unit tests (``make -C dv/unit/<unit> run``); all run in
``make test`` except the joint tests (``make -C dv/em/joint run``) and the
16K-row runs (``make -C dv/em perf``); proofs run in ``make formal``, lint and
elaboration in ``make lint`` and ``make elab``, timing and layout in ``make
synth`` and ``make pnr``.

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix                                           covered by
====  ========  ============================================  ============================================  ============================================
R1    critical  Insert A completes while its node-3 visible   A command ends only after the bank has        lpm_upd unit test (completion, push and next
                write still waits for a slot; insert B (same  performed its visible write and the epoch     probe only after the epoch increments;
                /18) probes the old word: A's /24 is lost,    has incremented; only then the completion,    checker rule); top route_cases_v4/v6 and
                its array leaks, the old array is freed       the deferred-free push and the next probe.    route_churn (back-to-back commands on one
                twice.                                                                                      node)
R2    major     A route write granted at c0 lands at bank 8   The grant is held from request until the      commit unit test (grant held until the
                at c28; an ACL flip is granted at c5 (V2      bank writes and the epoch increments; one     increment, exclusivity); top
                looked only at keys); a key accepted at c3    grant at a time.                              acl_commit_churn (flips under route churn,
                reads the old ACL root and the new route                                                    per-key single-epoch check)
                word.
R3    major     A next-hop change rewrote a result word in    REPLACED copies the result array with one     lpm_upd unit test (no write to a reachable
                place while keys that can reach it were in    lane changed and rewrites node L.             word); top route_cases_v4/v6 with the macro-
                flight.                                                                                     port write monitor
R4    critical  FLIP(3, N) then FREE of the old tree O: the   ACL commands take effect in order; a flip     top acl_replace (FREE right after FLIP, rows
                FREE runs while the flip waits on staged      holds later ACL commands until its epoch has  reused at once); commit unit test (ordering)
                writes; O's rows are reallocated and          incremented; ACL_FREE is deferred.
                overwritten while table 3 still walks O.
R5    major     Bank full; a delete of one entry from a       A delete-only scratch block per bank; a       lpm_upd unit test (scratch deletes on full
                7-entry array needs a new 2-word block:       delete that cannot allocate builds in         banks, move-out retry); top route_exhaust
                routes can never be withdrawn.                scratch and moves out once the old block is
                                                              released.
R6    major     Double-bit error in a VRF entry or node       ROUTE_FLUSH (vrf, af) rewrites the VRF entry  lpm_upd unit test (flush with and without an
                word: every later command touching it         without reading it and walks and frees what   unreadable word); top ecc_inject,
                aborts; only reset recovers.                  it can read; what it cannot read is given     route_flush_walk; see S2 for the blocks
                                                              back by ROUTE_RECLAIM (S2).                   left under unreadable words
R7    major     ACL_FREE(2, base 10, order 1) inside an       The map holds block-start bits; a free must   alloc unit test (this exact case); formal
                allocated 4-row block at 8 passes the         match an allocated block exactly, else        pool proof (exact frees); top cmd_hostile
                occupancy check: rows handed out twice.       BAD_BLOCK.                                    (free of a block never allocated)
R8    minor     ACL_WRITE_RULE with tlast on beat 1: beat 2   The header carries the beat count; later      regs unit test (every malformed kind); top
                is parsed as a new command.                   beats carry a continuation code no opcode     cmd_hostile
                                                              uses.
R9    critical  Node stage cycle 3 held a 126-bit masked      Pointer sums are ORs (aligned blocks); ext    top route_latency (fixed 40 cycles);
                popcount plus a 16-bit add, cycle 1 a 16K     popcount starts in cycle 2 with a mask from   lpm_pipe unit test; timing: make synth
                tiled read plus full SECDED; a fourth cycle   the key; result-index popcount in a side      (Ilex-LPM results, Synthesis and timing)
                per stage gives 51 > 48 cycles.               pipe; syndrome in cycle 1, correction in 2.
R10   major     64 credits: after a sink stall with           46 credits and a 48-entry FIFO: backlog at    top route_latency (latency after a long
                saturating keys the backlog never drains;     most 6, latency at most 46.                   stall); top checker (FIFO backlog bound)
                latency stays up to 63 with the output
                ready.
R11   major     Route commands queued behind an ACL           The host keeps at most ACL_STAGE_DEPTH        top acl_commit_churn (route command time
                replacement in the one command stream exceed  writes per bank outstanding; per-class        during a commit, reported; intake 63 of 64
                40,000 cycles.                                dispatch queues let route commands pass a     in every window); top acl_replace
                                                              commit.                                       (outstanding writes bound)
R12   major     At SLOT_RATIO 16 intake is 60/64; at 256 the  Targets hold at the default ratio 64; the     top route_churn, route_churn_r16,
                mean command time exceeds 4,000 for large     ends are tested for function and their        route_churn_r256
                copies.                                       figures reported.
R13   major     The bank 3 fit threshold leaves no headroom;  Result bank of 96K words; fit criterion at    top fit_layout (layout model of the
                the result bank is near 87% of 64K.           most 85% per bank including scratch,          synthetic table): holds with the per-level
                                                              measured first.                               node bank depths (D1..D4 below)
====  ========  ============================================  ============================================  ============================================

Second review
-------------

A later review of the plan worked five more cases through it (S1 to S5),
reading only the requirements and the plan. Each held for the plan as it stood;
the table gives what the design does now and what shows it. S6 was recorded
with the ACL pool repair that fixes it; the repair's review is under Review of
later changes.

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix                                           covered by
====  ========  ============================================  ============================================  ============================================
S1    critical  Result bank full, two level-0 deletes queued  Already in the design: scratch stays busy     lpm_upd unit test (scratch reuse: a later
                with idle cycles: delete 2 rewrites scratch   from the move-out's visible write until the   delete waits for keys older than the
                while a key that read the old root before     epoch moves on or no older key is in flight;  move-out); top route_scratch_reuse;
                delete 1's move-out still has its scratch     a delete that needs scratch waits for it.     formal upd_scratch (k-induction): scratch
                result read to do: a wrong next hop with no                                                 never handed out while an older key is in
                error flag.                                                                                 flight
S2    major     A double-bit error in VRF 0's IPv4 root; the  ROUTE_RECLAIM: waits for released blocks,     lpm_upd unit tests (reclaim after a flush,
                flush cannot read below it, so most of node   re-sweeps the node and result maps and        over unreadable node words and VRF
                bank 3 stays allocated until reset and the    marks every array the readable tries reach;   entries, refused claims); top
                reload runs out of memory.                    the rest is free. LOST_WORDS dropped.         route_reclaim_root, _deep, _vrf,
                                                                                                            _vrf_first, ecc_inject
S3    major     Level-5 nodes could only be leaves: five      A level-5 cut names its bucket,               acl_pipe unit test (the 40-rule case and
                cuts, 30 bits; 40 rules that need 36 bits     child_base | {bits_a, bits_b};                random level-5 trees); top acl_deep_cut,
                to separate (leading ones) cannot load.       ACL_WRITE_NODE checks its rows against        acl_deep_cut_rpb4, acl_node_range
                                                              RULE_ROWS.
S4    critical  An uncorrectable allocator map word: using    The superblock goes out of use (best fit      alloc unit tests and pool proofs (an out-
                it hands out live blocks; refusing it makes   skips it), the event is logged and the        of-use superblock is never picked); top
                best fit pick the same superblock forever     allocation picks again; frees into it change  route_map_ecc, route_map_ecc_result,
                and the route engine hangs.                   nothing (ACL_FREE: ECC_ERROR); ROUTE_RECLAIM  ecc_acl_map
                                                              gives route superblocks back.
S5    major     A corrected error read by every key fills     Route-table records carry the key's or        regs unit tests (filters, separate logs,
                the 16-record log in 16 lookups; a later      command's vrf and af; corrected and           replacement in the holding register);
                double-bit error in VRF 900 is dropped, and   uncorrectable errors have separate logs; a    lpm_pipe unit test (context of every
                its record would not name the VRF to flush.   filter of the last 16 logged words per log    event); top ecc_log, ecc_inject
                                                              logs a repeating word once until cleared.
S6    major     An uncorrectable map word in a rule-row       ACL_REBUILD start rewrites the pool's maps    alloc unit test (ACL repair: a map error in
                superblock: the block cannot rebuild ACL      out of use as free; the host names its live   a rule-row superblock, the open waiting for
                maps (the host owns ACL memory), so the       blocks with ACL_CLAIM (claims only under      a deferred free, every BAD_BLOCK case, a
                superblock is lost until reset; FREE_WORDS    rebuild); ACL_REBUILD end returns them.       claim reading ECC, the end, FREE_WORDS
                still counts its free words, so the host      FREE_WORDS drops a superblock's free words    before and after, no alloc of a claimed
                believes rows are there that no ACL_ALLOC     when it goes out of use (a recount scan of    block); commit unit test
                can return.                                   the map words) and counts them again when     (acl_repair_commands); pool checker and
                                                              it comes back.                                proofs (conservation over superblocks in
                                                                                                            use); top ecc_acl_rebuild, _free, _empty,
                                                                                                            ecc_acl_claim_again, ecc_acl_map,
                                                                                                            route_map_ecc
====  ========  ============================================  ============================================  ============================================

Command packet boundaries
-------------------------

A later review worked double-bit errors in the command FIFO through the
framer: a 1-beat packet, either beat of ACL_WRITE_RULE, a packet right
behind a bad one, a bad beat while the FIFO is full, and a reset in
mid-packet.

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix                                           covered by
====  ========  ============================================  ============================================  ============================================
C1    major     Insert A, one beat, then ACL_FLIP B queue in  tlast is no longer in the FIFO's RAM word: a  regs unit test (cmd_fifo_tlast: every
                the command FIFO; a double-bit error in A's   16 x 1 flop queue beside the FIFO, pushed     codeword bit above tdata flipped with a
                word flips its stored tlast to 0. The framer  and popped with it, gives the framer each     tdata bit in a 1-beat packet and in each
                drops through tlast as read, so it drops B    beat's tlast; a bad word cannot move a        rule-write beat, a good packet behind each;
                as A's tail: one ECC_ERROR for A, none for    packet boundary (29 flops, RAM word 267 ->    reset in mid-packet); top ecc_cmd_fifo (the
                B, and the host loses B. With beat 0 of a     266 bits; Ilex-LPM microarchitecture,         same bits per round, FIFO full at the
                rule write read as tlast 1, its beat 1 is     Uncorrectable FIFO words); checker: the       flips, a packet right behind each bad one,
                taken as a stray continuation: a second       store's count equals the FIFO's.              each completes once)
                completion with a tag from rule bits.
====  ========  ============================================  ============================================  ============================================

Node bank depths per level
--------------------------

Node banks changed from eleven of NODE_DEPTH words to a fixed share per level
(quarters 4 3 3 8 6 4 3 6 2 2 2, Ilex-LPM microarchitecture, Node bank
depths). The change was worked through the cases below; each holds as stated.
Its later review is under Review of later changes.

====  ========  ============================================  ============================================  ============================================
id    severity  case                                          what holds                                    covered by
====  ========  ============================================  ============================================  ============================================
D1    major     Bank 0 with 4,096 VRFs x 2 families: 8,192    Bank 0 keeps a full NODE_DEPTH: 8,192         regs_access (FREE_WORDS after init per
                one-word roots plus the 64-word scratch       order-0 roots take 128 of its 256             bank, 1K build); route_smoke,
                block.                                        superblocks, the scratch block is             route_cases_v4/v6 (roots in bank 0); alloc
                                                              superblock 255: 8,256 of 16,384 words.        unit test (fill of pool 0). 8,192 roots are
                                                              root_ptr keeps 14 bits. A build with          not loaded at the top level: the full-size
                                                              NODE_DEPTH < 2 x VRF_COUNT + 64 cannot give   route_perf loads VRFs 0 to 511, and the
                                                              every table a root: those inserts get         vrf4k build (NODE_DEPTH 1K) cannot hold
                                                              OUT_OF_MEMORY, as before.                     8,192 roots.
D2    major     NODE_DEPTH = 1K: banks 8, 9, 10 of 512        512 words = 8 superblocks, scratch in         alloc unit test at NODE_DEPTH 1K
                words; scratch 64; allocator superblocks.     superblock 7 (words 448..511), 448 free       (fill_and_drain of pool 10: 7 order-6
                                                              words after init; the pool picks in one       blocks, scratch never handed out); ram unit
                                                              group of 8, its map (8 x 137 bits) is         test (768- and 12,288-word banks, tiles and
                                                              flops; the bank is 2 tiles of 256 words. A    last word); top-level suite in the 1K build
                                                              64-word array still fits. NODE_DEPTH must     (route_exhaust fills bank 3 of 2,048 words)
                                                              be a multiple of 256 in 1K..16K (checked at
                                                              elaboration) so every bank is whole
                                                              superblocks (ilx_alloc requires 2 or more).
D3    major     VPN-heavy table: every one of 4,096 VRFs x 2  Each such table takes at least one word of    route_exhaust_bank1 (bank 1 filled by tables
                families holds one route longer than /6, and  bank 1: 8,192 words plus the 64-word scratch  of 64 level-1 nodes: OUT_OF_MEMORY with
                banks 8, 9, 10 (two quarters each) take the   block. With the first share of two quarters   every pool as before, a route that needs no
                IPv6 /49../64 paths.                          (8,192 words) the last 64 tables got          bank-1 word still loads, flushes give every
                                                              OUT_OF_MEMORY; fixed by giving bank 1 three   block back); route_exhaust (bank 3); lpm_upd
                                                              quarters (12,288 words, 172K in all). Banks   unit test (OUT_OF_MEMORY in any pool, blocks
                                                              8..10 need 4,096 each in this case and fit.   returned). 8,192 tables not run at the top
                                                              A command that still runs out aborts before   level.
                                                              its visible write and gives back its blocks;
                                                              no word a key can reach is written.
D4    minor     Pointer widths at NODE_DEPTH 16K vs 1K.       Struct fields are fixed at the largest        lint and elab of the default and reduced
                                                              build: child_base and node addresses 15       builds; lpm_upd checker (every update
                                                              bits (bank 3 at 16K is 32K words), root_ptr   address below its bank's depth); top-level
                                                              14 (bank 0). A stage uses the low             suite (1K build) and lpm_pipe unit test (1K
                                                              clog2(depth(k)) bits: 15 for bank 3 at 16K,   and 16K builds)
                                                              9 for banks 8..10 at 1K; addresses come 
                                                              from that bank's allocator, so the dropped
                                                              bits are zero. FREE_WORDS (18 bits) and the
                                                              ECC log address (17 bits) cover 32K.
====  ========  ============================================  ============================================  ============================================

Faults found at the ports of release 1.0
----------------------------------------

Each was found at the ports or in the constraints of the released block and mended; the table
gives the fix and what shows it. The pending ACL frees (P1) and the slot-phase flop (P3) had a
later review (Review of later changes).

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix                                           covered by
====  ========  ============================================  ============================================  ============================================
P1    critical  A second ACL_FREE of a rule row right behind  ilx_alloc keeps each accepted ACL free        alloc unit test (ACL double free: repeat
                the first, while keys are in flight: both     {pool, base} in one of 16 pending slots       swept across the release; a repeat of
                complete OK (the map changes only at the      (ilx_alloc_acl_pend) until its release has    another order or offset); top
                deferred release), the row is queued twice    written the map; a free that matches one is   acl_double_free and its _stall, _hold,
                and later handed out to two owners.           BAD_BLOCK, nothing queued.                    _after_cpl, _released, _between, _pools,
                                                                                                            _tree, _rpb4 runs; acl_free_pending_*
                                                                                                            (rebuild, claims, overlapping frees,
                                                                                                            allocations of every order behind a
                                                                                                            pending free); proof alloc_acl_pend;
                                                                                                            checkers ilx_alloc_chk,
                                                                                                            ilx_alloc_acl_pend_chk; random
                                                                                                            acl_alloc_random and its _stall,
                                                                                                            _slot16, _ecc runs
P2    major     ROUTE_RECLAIM, then a REPLACED insert with    The checker counts only visible VRF writes,   lpm_upd unit test (reclaim, then insert,
                no visible write (or an ACL_FLIP during the   as it does for node words.                    with a flip under its request); top
                next command): the route engine's checker                                                   route_reclaim_same_nh,
                took the reclaim walk's VRF reads for a                                                     route_reclaim_insert_flip,
                visible write and fired on legal input.                                                     route_reclaim_next_*, random
                                                                                                            route_reclaim_random (two seeds) and
                                                                                                            _dense. The same mix-up
                                                                                                            in ilx_em_upd_chk (an epoch step after a
                                                                                                            read) and a missing ECC_ERROR in
                                                                                                            a_cpl_invisible are mended too.
P3    major     ilx_top reset alone between clock edges:      The phase flop has no asynchronous reset: it  slot_gen unit test (resets between edges);
                slot_phase_o rose at once, with no clock      is cleared at every clock edge in reset and   slot-phase monitor in every top-level run;
                edge, and stayed high through the reset, so   changes only at edges.                        top sys_reset_phase; joint
                ilx_em_top (PHASE_EXT 1) reserved every                                                     em_joint_top_reset and
                cycle and its reserved flop saw an                                                          em_joint_reset_random (not in make test);
                asynchronous edge.                                                                          the monitor fails any change off a clock
                                                                                                            edge, a fall as rst_ni drops too (resets
                                                                                                            inside a pulse in sys_reset_phase)
P4    major     make pnr port delays of 500 ps late and       Early delays of their own (35 ps in, -50 ps   make pnr, units run with this SDC (Ilex-LPM
                early: every hold check at a port had 500 ps  out), a driving cell and a load, counted      results, Layout: 19 of 19 pass)
                of margin, so no port path's hold was         from the clock at one of the unit's
                checked (e.g. the cut stage's bank address    registers.
                and write data from input ports).
====  ========  ============================================  ============================================  ============================================

Review of later changes
-----------------------

Two later changes were each given to reviewers with no part in them, with only the
requirements, the plan and the change's own text (the interface and microarchitecture
sections it touched): the pending ACL frees with the ACL pool repair (S6, P1; two readings),
and the slot-phase flop with the per-level node bank depths (P3, D1 to D4). They worked the
cases through step by step and reported only faults they could show. Cases they worked that
hold: two frees of one block back to back, a free of a block around or inside a pending one,
frees with the slots or the list full, a flip between a free and its release, a rebuild
start with frees pending, claims of pending, freed and allocated blocks, frees and
allocations during a rebuild, reset mid-operation; resets of either block at every phase of
the slot counter, pulse width and spacing, SLOT_RATIO limits, both blocks' update-slot
accounting; every bank depth, superblock count, free-word figure and pointer width
recomputed. None of the faults is in the logic; each is a gap in the text or a limit of the
design:

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix or reason for none                        covered by
====  ========  ============================================  ============================================  ============================================
L1    minor     rst_ni falls in the setup window of the edge  None: the flop has no asynchronous reset, so  none (metastability is not simulated)
                before a slot_phase_o pulse: the counter's    it changes only at edges; the assertion edge
                asynchronous reset drops the phase flop's     has no synchronizer (README, Known issues).
                input there, so the flop can go metastable
                for one period before ilx_em_top samples it.
L2    major     CONTROL.PHASE_EXT written with ilx_top in     Exact-match block interface, Registers:       text only; no test switches PHASE_EXT during
                reset: read as taking effect at the next      PHASE_EXT takes effect in the cycle after     a command
                slot cycle, a switch back to the own counter  the write (the register drives the select);
                never lands, and commands hang under          a switch during a command can reserve two
                saturating keys; a switch to 1 while a        cycles within SLOT_RATIO.
                command runs can reserve two cycles within
                64.
L3    major     NODE_DEPTH 16K gives bank 3 32K words and     None: 1K to 16K is NODE_DEPTH's range, the    lint, elab and the top-level suite at
                banks 4 and 7 24K; NODE_DEPTH 1K gives banks  banks are shares of it (D2, D4; README,       NODE_DEPTH 1K and 16K builds
                8 to 10 512: bank depths outside the          Known issues).
                requirements' 1K to 16K.
L4    major     4,096 VRFs, each with IPv4 routes under two   None: the shares are sized for the Synthetic  not run
                /6s and one IPv6 route past /12: banks 1 and  route table (R13, D3); such tables get
                2 need 12,288 words each and have 12,224      OUT_OF_MEMORY with nothing changed (README,
                free; IPv6 /61 to /64 routes in more than     Known issues).
                8,128 distinct /60s overflow bank 10; bank 0
                never uses more than 8,288 of its 16,384
                words.
L5    minor     A SLOT_RATIO write whose access lands in the  Ilex-LPM interface, Timing: the counter       text only
                cycle before a slot cycle takes effect one    reloads at each slot cycle with the ratio in
                period later than 'from the next slot         force the cycle before.
                cycle'.
L6    minor     The cycle in which update work is sampled     Both interfaces: the reserved cycle follows   text only
                for a reserved cycle is not given: work       a cycle with work pending.
                taken or finished in the phase cycle.
L7    minor     CONTROL.PHASE_EXT resets to 0, while the      None: alone out of reset the block needs its  em_params_phase_ext; joint tests
                exact-match plan makes the external phase     own counter (with PHASE_EXT 1 and no pulse,
                the usual mode.                               commands make no progress under saturating
                                                              keys); a parser feeding both blocks sets the
                                                              bit.
L8    minor     A node word with three or more flipped bits   None: the read returns an unspecified word,   not run
                that SECDED miscorrects can point past the    as a miscorrected pointer inside the bank
                last tile of a 12K or 24K bank.               returns a wrong one (Ilex-LPM
                                                              microarchitecture, Node bank depths; README,
                                                              Known issues).
L9    minor     ACL_CLAIM with a base past the pool or order  Ilex-LPM interface, ACL commands and the      text only
                7: BAD_BLOCK by the claim step, BAD_COMMAND   status table: pool or order > 6 is
                by the field rule.                            BAD_COMMAND, checked first; a base past the
                                                              pool is BAD_BLOCK.
L10   minor     ACL_REBUILD end meets a rebuilt superblock    Ilex-LPM interface, ACL commands, and         text only
                whose map word reads back with an error:      microarchitecture, Allocator: logged as any
                what is logged, counted and left out is not   map read; an uncorrectable one is left out,
                given.                                        a corrected one goes back in use.
L11   minor     An ACL_ALLOC waits for the release of the     Ilex-LPM interface, ACL commands:             alloc unit test (a release that reads an
                only room, and that release finds the map     OUT_OF_MEMORY in that case.                   unreadable map word)
                word unreadable: 'waits and returns it'
                against an OUT_OF_MEMORY.
L12   minor     ACL_CLAIM with no repair open into a          Ilex-LPM microarchitecture, Allocator:        text only
                superblock out of use: BAD_BLOCK or           BAD_BLOCK with no read, as the interface
                ECC_ERROR.                                    says.
L13   minor     The recount after one bad map word meets a    Ilex-LPM microarchitecture, Allocator: it     text only
                second one: whether it is counted, logged or  goes out of use too, is logged and is not
                taken out of use is not given.                counted.
L14   minor     RB_OPEN waits for the pool's queued frees     None in the design: RB_OPEN is not taken at   alloc unit test and top
                while being the pool's one operation, so the  the pool's port while a free is queued, and   acl_free_pending_rebuild
                releases it waits for could never run.        the releases run meanwhile; the
                                                              microarchitecture now says so.
L15   minor     The status table's ECC_ERROR and BAD_BLOCK    Ilex-LPM interface, status table: both        text only
                rows leave out ACL_FREE into a superblock     added.
                under an open rebuild and ACL_CLAIM of an
                unaligned block or one past the pool.
====  ========  ============================================  ============================================  ============================================

Exact-match block
-----------------

The exact-match plan (Exact-match table architecture) was reviewed the same
way before design work; each fault was shown with its failing case and the
plan fixed. X6 to X8 were found while writing the Exact-match block interface
and are fixed there. Test names are those of the Exact-match block
microarchitecture (Test plan); their results
are in Ilex-LPM results (ilx_em_top).

====  ========  ============================================  ============================================  ============================================
id    severity  failing case                                  fix                                           covered by
====  ========  ============================================  ============================================  ============================================
X1    major     EM_FLUSH of 1,000 labels under saturating     A flush is one change: a (kind, table)        em_flush_lookups (keys of the table and of
                lookups: each clear advanced the epoch in an  filter compared in the observation cycle      another looked up every cycle, one epoch,
                order set by insert history, so no model      forces misses, the epoch advances once, rows  single-epoch answers); em_ecc_flush;
                could give the set at a result's epoch; a     are cleared behind it. EM_CLEAR_ROW returns   em_ecc_probe (clear of an uncorrectable row,
                lookup pause let the epoch pass 256 and       the entry it removed, or says the word was    state 2, re-insert)
                alias. EM_CLEAR_ROW removed a key the model   uncorrectable or empty; completions carry
                could not name.                               ``changed``.
X2    critical  Insert x on x->R1[E1]->R2[E2]->R3[empty]: E2  An uncorrectable re-read after a copy first   em_ecc_midpath (after one copy and at the
                is copied into R3, then R1's re-read is       clears the source of the entry copied last,   first re-read); em_ecc_drain_path (mid-path
                uncorrectable; stopping left E2 in two rows   then completes ECC_ERROR; delete and replace  in a drain); upd checker (E2 at every
                for good: a later delete cleared one copy     act on every matching readable row.           probe); SymbiYosys E1/E2 proof with
                and E2 still hit; a replace changed one.                                                    uncorrectable re-reads
X3    critical  A path that revisits a row (R4 = R1 at depth  The search drops a child equal to one of its  ilx_em_upd unit test (search order against
                5, with a larger EM_SEARCH or in the small    ancestors; a re-read entry must be valid and  the model in the 3-way x 4-row build, where
                proof build) moved E3 into a row that is not  hash to its new row; EM_SEARCH (16..256) and  revisits are common); em_table_full;
                its candidate and overwrote it: E3 lost, a    a depth limit of 8 bound the search.          SymbiYosys E1/E2 proof
                stale valid word left.
X4    major     Both blocks with update work, each reserving  ilx_top gains ``slot_phase_o``; ilx_em_top    em_joint_ilx_top (joint acceptance >= 63/64
                one cycle in 64 at its own phase: a parser    reserves in the cycles ``slot_phase_i``       in every window, both reserved in one
                offering an IP key to both gets 62 of 64.     names; CONTROL.PHASE_EXT selects its own      cycle); em_params_ratio16, _ratio256 (own
                                                              counter for use alone. One ``ilx_slot_gen``   counter), em_params_phase_ext (phase
                                                              for both blocks.                              input); ilx_slot_gen unit test
X5    minor     Memory 15.1 Mb, not 14.7; a drain's search    Corrected and stated in the interface: drain  em_rehash_fail (TABLE_FULL partway, nothing
                about 32 slots, not 26; a drain cannot        limit, flush skips uncorrectable rows and     lost); em_ecc_flush; em_bad_command (seed
                succeed above 80% fill, unstated; a flush     completes ECC_ERROR, seed 0 is BAD_COMMAND.   0); em_rehash_each_way (rehash time
                meeting an uncorrectable word unspecified;                                                  reported)
                seed 0 expands to a zero matrix.
X6    major     ``slot_phase_i`` high in the slot cycle       The phase leads by one cycle: ilx_top's       em_joint_ilx_top; ilx_slot_gen unit test
                itself: ilx_em_top must drop key_ready_o in   ``slot_phase_o`` is high in the cycle before  (reserved only in the cycle after a phase
                that same cycle, a combinational path from    its slot cycle, from a flop; both blocks      pulse)
                an input to an output across both blocks and  reserve from a flop in the slot cycle.
                the parser; registering it reserves one
                cycle late and both blocks lose 2 of 64
                again.
X7    minor     Fill at the first TABLE_FULL: the plan        None in the design: the figure is an aim and  em_load_targets_1k; em_load_targets at 16K
                expects about 95% with EM_SEARCH 128; a       is reported; the Exact-match block            rows (fill at the first TABLE_FULL
                Python model of the exact search gives 91 to  microarchitecture states the model figures    reported)
                95% (92.8% at 16K rows).                      (96% at EM_SEARCH 256).
X8    minor     The flush cleared "one row per way per        Stated: a flush takes about EM_ROWS + the     em_flush_lookups (flush time reported)
                update slot"; a scan read and a clear are     clears of the busiest way in update slots.
                two accesses of one bank, so a slot cannot
                do both.
====  ========  ============================================  ============================================  ============================================
