Ilex-LPM code coverage
======================

``make coverage`` measures line and branch coverage of each block's RTL, ``ilx_top`` and
``ilx_em_top`` apart, and fails if either total of either block is under 90 %, or if a
test-plan cover point of either block is not hit and not listed as a known miss.

How
---

- The data of ``make test``: every unit-test build (``dv/unit/*``), every reduced
  top-level build of ``ilx_top`` (``dv/Makefile``: ``small``, the 4-rule ACL build and the
  other parameter builds its runs name; the full-size build of ``make -C dv perf`` is not
  instrumented) and the three 1K-row builds of ``ilx_em_top`` (``dv/em/Makefile``:
  ``small``, ``search16``, ``search256``; the 16K build of ``make -C dv/em perf`` is not
  instrumented) is a Verilator ``--coverage-line`` build with assertions on
  (``--coverage-user`` too, except in ``dv/em``), and each run of ``make test`` writes its
  own data file beside its log. ``make coverage`` builds and runs nothing: it fails if
  ``make test`` left no run list, if a source changed since, or if a passing run left no
  data.
- Each block is measured over its own runs and its own file list, checkers left out:
  ``ilx_top`` over ``rtl/ilx.f`` with the ``dv/`` runs and every unit test but
  ``em_hash`` and ``em_upd``; ``ilx_em_top`` over ``rtl/ilx_em.f`` (``rtl/em/`` and the
  ``rtl/common/`` files it instantiates) with the ``dv/em`` runs and the ``em_hash``,
  ``em_upd`` and ``slot_gen`` unit tests. A shared file is counted in both blocks, each from
  its own runs. Not counted: ``rtl/checkers/``, ``dv/``, SRAM models.
- ``verilator_coverage`` merges each block's data files into an lcov info file
  (``build/coverage/ilx_top/``, ``build/coverage/ilx_em_top/``) and both into an annotated
  source tree (``build/coverage/annotate``). Sources are named relative to each build's
  folder; the script drops the leading ``../`` so that the unit and top-level points of a
  file meet.
- Line: a source line with a coverage point, hit if any point on it is hit. Branch: each
  if/else/elsif/case item and ``?:`` arm of the source, hit if any instance in any build
  takes it (points merged over instances, parameterizations and builds). Counted per
  instance, a build that runs one test adds instances that are mostly unexercised; that
  per-instance figure is printed too but not gated.
- Exclusions: ``dv/coverage/exclusions.txt``, one ``file:line`` each with its reason. The
  script drops every point on an excluded line, in both blocks for a shared file.
- Cover points of ``ilx_top``: the ``cover`` statements of ``dv/tb/ilx_tb_cover.sv`` (user
  points, ``--coverage-user``), summed over every top-level run. Cover points of
  ``ilx_em_top``: the list ``dv/coverage/em_cover_points.txt``, one point per test-plan
  item (Exact-match block microarchitecture, Test plan), each counted from the
  ``COVER <point> <count>`` lines that the block's testbench prints at the end of every run
  (and the ``em_hash`` unit test for its vectors), summed over runs. The script lists hit /
  total and each miss per block; a miss fails the target unless
  ``dv/coverage/cover_known_misses.txt`` names it with a reason.

Test plan
---------

``ilx_tb_cover`` is bound into the testbench top and sees only the ``ilx_top`` ports. It
keeps its own port-level state: the keys in flight (results are matched to them in order),
commands by tag until their completion, the route set and per-node child counts as the
completions change them, the ACL cut nodes and roots the host wrote, the epochs that
completions carry, and the ECC log and FREE_WORDS reads of the host. A point counts each
cycle its condition holds. Unit tests do not count here.

An epoch that no completion carries is the move-out write of a delete built in the reserved
block (the only visible write without a completion); it is judged 1,024 cycles after a
later epoch's completion.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_delete_output_stalled``   ROUTE_DELETE completes OK while the output has been      route_stall_delete
                               stalled (result valid, ready low) for 64 cycles or more
``cp_grow64_looked_up``        ROUTE_INSERT OK gives a node its 64th child (route set   route_grow64
                               kept from the completions) while a key in flight walks
                               through that node
``cp_delete_last_prefix``      ROUTE_DELETE OK leaves its (vrf, af) with no route of    route_cases_v4,
                               length 1 or more                                         route_cases_v6,
                                                                                        route_grow64,
                                                                                        route_reclaim_root
``cp_acl_oom_partway``         ACL_ALLOC completes OUT_OF_MEMORY after an ACL_ALLOC OK  acl_exhaust
                               since the last ACL_FLIP
``cp_acl_oom_freed``           ACL_FREE OK after that, before the next flip (the host   acl_exhaust
                               frees what it allocated)
``cp_node_ue_lookup``          result with lpm_ecc and route_hit: only an uncorrectable ecc_inject
                               node word leaves a route answer beside lpm_ecc
``cp_node_ue_logged``          uncorrectable-log record of a node bank (RAM id 1..11)   ecc_inject, ecc_log
                               read
============================== ======================================================== ============================

Commands (first beat accepted with the code)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_cmd_route_insert``        ROUTE_INSERT                                             route_*
``cp_cmd_route_delete``        ROUTE_DELETE                                             route_*
``cp_cmd_route_flush``         ROUTE_FLUSH                                              route_flush_walk,
                                                                                        route_churn, ecc_inject
``cp_cmd_acl_alloc``           ACL_ALLOC                                                acl_*
``cp_cmd_acl_free``            ACL_FREE                                                 acl_replace, acl_exhaust
``cp_cmd_acl_write_node``      ACL_WRITE_NODE                                           acl_*
``cp_cmd_acl_write_rule``      ACL_WRITE_RULE (two beats)                               acl_*
``cp_cmd_acl_flip``            ACL_FLIP                                                 acl_*
``cp_cmd_route_reclaim``       ROUTE_RECLAIM                                            route_reclaim_root,
                                                                                        route_reclaim_deep,
                                                                                        route_reclaim_vrf,
                                                                                        route_map_ecc
``cp_cmd_acl_rebuild``         ACL_REBUILD                                              ecc_acl_rebuild,
                                                                                        ecc_acl_rebuild_free,
                                                                                        cmd_hostile
``cp_cmd_acl_claim``           ACL_CLAIM                                                ecc_acl_rebuild,
                                                                                        cmd_hostile
``cp_cmd_unknown_code``        a packet starting with code 0 or 12..14                  cmd_hostile
``cp_cmd_stray_continuation``  a packet starting with the continuation code 0xF         cmd_hostile
============================== ======================================================== ============================

Completion statuses (any opcode)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_cpl_ok``                  OK                                                       route_*, acl_*
``cp_cpl_replaced``            REPLACED                                                 route_cases_v4, route_churn
``cp_cpl_not_found``           NOT_FOUND                                                route_cases_v4, route_churn
``cp_cpl_out_of_memory``       OUT_OF_MEMORY                                            route_exhaust, acl_exhaust
``cp_cpl_bad_length``          BAD_LENGTH                                               cmd_hostile
``cp_cpl_bad_vrf``             BAD_VRF                                                  cmd_hostile
``cp_cpl_bad_command``         BAD_COMMAND                                              cmd_hostile, acl_node_range
``cp_cpl_ecc_error``           ECC_ERROR                                                ecc_inject, ecc_acl_map,
                                                                                        route_reclaim_root
``cp_cpl_bad_block``           BAD_BLOCK                                                cmd_hostile
============================== ======================================================== ============================

Command outcomes
~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_insert_ok``               ROUTE_INSERT OK                                          route_*
``cp_insert_replaced``         ROUTE_INSERT REPLACED (next-hop change)                  route_cases_v4, route_churn
``cp_insert_oom``              ROUTE_INSERT OUT_OF_MEMORY                               route_exhaust
``cp_insert_bad_length``       ROUTE_INSERT BAD_LENGTH                                  cmd_hostile
``cp_insert_bad_vrf``          ROUTE_INSERT BAD_VRF                                     cmd_hostile
``cp_insert_ecc_error``        ROUTE_INSERT ECC_ERROR                                   ecc_inject
``cp_delete_ok``               ROUTE_DELETE OK                                          route_*
``cp_delete_not_found``        ROUTE_DELETE NOT_FOUND                                   route_cases_v4, route_churn
``cp_delete_ecc_error``        ROUTE_DELETE ECC_ERROR                                   ecc_inject
``cp_default_insert``          ROUTE_INSERT of length 0 (VRF default) OK or REPLACED    route_cases_v4,
                                                                                        route_cases_v6
``cp_flush_ok``                ROUTE_FLUSH OK                                           route_flush_walk
``cp_acl_alloc_ok``            ACL_ALLOC OK                                             acl_*
``cp_acl_alloc_oom``           ACL_ALLOC OUT_OF_MEMORY                                  acl_exhaust
``cp_acl_free_ok``             ACL_FREE OK                                              acl_replace
``cp_acl_free_bad_block``      ACL_FREE BAD_BLOCK                                       cmd_hostile
``cp_acl_free_ecc_error``      ACL_FREE ECC_ERROR: free into a superblock whose map     ecc_acl_map
                               word is unreadable
``cp_acl_node_bad_command``    ACL_WRITE_NODE BAD_COMMAND (field out of range)          cmd_hostile, acl_node_range
``cp_acl_flip_ok``             ACL_FLIP OK                                              acl_*
``cp_bad_command_framing``     BAD_COMMAND of anything but ACL_WRITE_NODE (framing,     cmd_hostile
                               unknown code, ACL field)
============================== ======================================================== ============================

Reclaim, allocator map errors, scratch, level-5 cuts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_reclaim_ok``              ROUTE_RECLAIM OK with data (words held by the live       route_reclaim_root,
                               tries) > 0                                               route_reclaim_deep,
                                                                                        route_reclaim_vrf
``cp_key_during_reclaim``      a key accepted while a ROUTE_RECLAIM is outstanding      route_reclaim_*
``cp_full_rate_reclaim``       64-cycle window, a reclaim outstanding throughout, 63 or route_reclaim_*
                               more keys accepted
``cp_reclaim_after_route_ue``  ROUTE_RECLAIM OK after an uncorrectable route-table or   route_reclaim_*,
                               route-map error was seen (lpm_ecc result, route          route_map_ecc
                               ECC_ERROR, or UE record of RAM id 0..12 or 27..38)
``cp_reclaim_returns_words``   a FREE_WORDS read of pool 0..11 after a reclaim is       route_reclaim_*,
                               higher than the quiet read of the same pool before it    route_map_ecc
                               (STATUS route idle, no other route command between)
``cp_reclaim_after_map_ue``    ROUTE_RECLAIM OK after a route-pool map record (RAM id   route_map_ecc
                               27..38) was read
``cp_insert_after_map_ue``     ROUTE_INSERT OK after a route-pool map record was read   route_map_ecc
                               (allocation went elsewhere)
``cp_map_ue_route_logged``     uncorrectable record of a route-pool map (RAM id 27..38) route_map_ecc,
                               read                                                     route_map_ecc_result
``cp_map_ue_acl_logged``       uncorrectable record of an ACL-pool map (RAM id 39..45)  ecc_acl_map
                               read
``cp_delete_scratch``          an epoch that no completion carries: the move-out write  route_exhaust,
                               of a delete built in the reserved block                  route_scratch_reuse
``cp_delete_scratch_again``    a second such epoch after the first, without reset (the  route_scratch_reuse
                               reserved block used again)
``cp_acl_level5_cut_written``  ACL_WRITE_NODE OK of a level-5 node of kind cut          acl_deep_cut
``cp_acl_level5_hit``          ACL hit of a key whose walk of the host-written tree     acl_deep_cut,
                               ends at a level-5 cut                                    acl_deep_cut_rpb4
============================== ======================================================== ============================

ACL allocator repair, queue errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_acl_rebuild_start_ok``    ACL_REBUILD start OK with data (superblocks) > 0         ecc_acl_rebuild,
                                                                                        ecc_acl_rebuild_free
``cp_acl_rebuild_end_ok``      ACL_REBUILD end OK with data (free words) > 0            ecc_acl_rebuild,
                                                                                        ecc_acl_rebuild_free
``cp_acl_rebuild_bad_command`` ACL_REBUILD BAD_COMMAND (start twice, end without start, ecc_acl_rebuild, cmd_hostile
                               pool 7)
``cp_acl_claim_ok``            ACL_CLAIM OK                                             ecc_acl_rebuild
``cp_acl_claim_bad_block``     ACL_CLAIM BAD_BLOCK                                      ecc_acl_rebuild, cmd_hostile
``cp_acl_claim_ecc_error``     ACL_CLAIM ECC_ERROR (map word bad again under the        ecc_acl_rebuild,
                               rebuild)                                                 ecc_acl_claim_again
``cp_result_fifo_marked``      result with lpm_ecc, acl_ecc and every answer field 0    ecc_result_fifo
``cp_cmd_fifo_ue_packet``      ACL_WRITE_RULE ECC_ERROR (a beat uncorrectable in the    ecc_cmd_fifo
                               command FIFO)
``cp_cpl_fifo_ecc``            completion with bit 88 (ecc) set                         ecc_cpl_fifo
``cp_fifo_ue_logged``          uncorrectable record of a FIFO (RAM id 46..48) read      ecc_result_fifo,
                                                                                        ecc_cmd_fifo, ecc_cpl_fifo
============================== ======================================================== ============================

ECC log (register reads)
~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_ce_log_nonempty``         ECC_CE_STATUS read with records held > 0                 ecc_inject, ecc_log
``cp_ce_log_overflow``         ECC_CE_STATUS read with overflow set                     ecc_log
``cp_ue_log_nonempty``         ECC_UE_STATUS read with records held > 0                 ecc_log
``cp_ue_log_overflow``         ECC_UE_STATUS read with overflow set                     ecc_log
``cp_ce_repeat_filtered``      ECC_CE_STATUS read, no overflow set or cleared since     ecc_log
                               reset, and the last ECC_CORR_COUNT read at least 16
                               above records held plus pops: repeats filtered
``cp_ue_repeat_filtered``      the same for the uncorrectable log and ECC_UNCORR_COUNT  ecc_log
``cp_ce_relogged_after_clear`` a corrected record (RAM id, address) read again after    ecc_log
                               ECC_FILTER_CLEAR[0]
``cp_ecc_ctx_route``           HEAD2 with table valid read for a record of RAM id 0..12 ecc_inject, ecc_log
``cp_ecc_ctx_v6``              the same with af = 1                                     ecc_log
``cp_ecc_ctx_none``            HEAD2 with table valid clear for a record of RAM id 13   ecc_inject, ecc_acl_map,
                               or above                                                 route_map_ecc
============================== ======================================================== ============================

Traffic
~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_key_during_route_cmd``    a key accepted while a route command is outstanding      route_*
``cp_full_rate_route_churn``   64-cycle window, route commands outstanding throughout,  route_churn
                               63 or more keys accepted
``cp_key_during_acl_flip``     a key accepted while an ACL_FLIP is outstanding          acl_replace,
                                                                                        acl_commit_churn
``cp_full_rate_acl_flip``      64-cycle window with an ACL_FLIP outstanding in it and   acl_replace
                               63 or more keys accepted
``cp_no_credit_stall``         output stalled 64 cycles or more and a valid key refused route_stall_delete,
                               8 cycles in a row (result FIFO full, no credit)          route_latency
``cp_reset_keys_in_flight``    reset asserted after init with keys accepted and their   route_reset
                               results not yet delivered
``cp_reset_cmd_outstanding``   reset asserted after init with a command not yet         route_reset
                               completed
``cp_slot_ratio_16``           a route command completes at SLOT_RATIO 16 (CTRL) with   route_churn_r16
                               32 or more keys in the last 64 cycles
``cp_slot_ratio_64``           the same at 64                                           route_churn
``cp_slot_ratio_256``          the same at 256                                          route_churn_r256
============================== ======================================================== ============================

Results (matched to their keys in order)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_v4_hit``                  IPv4 key, route_hit, route_len > 0                       route_*
``cp_v6_hit``                  IPv6 key, route_hit, route_len > 0                       route_cases_v6, route_churn
``cp_v4_hit_32``               IPv4 /32 match                                           route_cases_v4
``cp_v6_hit_deep``             IPv6 match longer than /60 (level 10)                    route_cases_v6
``cp_vpn_hit``                 route match in a VRF other than 0                        route_churn,
                                                                                        route_stall_delete
``cp_default_hit``             VRF default answer (route_hit, route_len 0, no error)    route_cases_v4,
                                                                                        route_cases_v6
``cp_route_miss``              no route and no default (route_hit 0, no error)          route_*
``cp_acl_hit``                 acl_hit                                                  acl_*
``cp_acl_miss``                no rule matched in a valid table (acl_hit 0, no acl_ecc, acl_replace
                               no bad_acl_table)
``cp_acl_hit_rpb4``            acl_hit in the 4-rules-per-bucket build                  acl_replace_rpb4,
                                                                                        acl_deep_cut_rpb4
``cp_lpm_ecc``                 lpm_ecc                                                  ecc_inject
``cp_acl_ecc``                 acl_ecc                                                  ecc_inject
``cp_bad_vrf``                 bad_vrf                                                  route_cases_v4,
                                                                                        route_cases_v6, regs_access
``cp_bad_acl_table``           bad_acl_table                                            route_*
============================== ======================================================== ============================

Registers
~~~~~~~~~

============================== ======================================================== ============================
point                          observed                                                 tests
============================== ======================================================== ============================
``cp_apb_error``               an APB access answered with pslverr                      regs_access
``cp_irq_high``                irq_o high                                               regs_access, ecc_inject
============================== ======================================================== ============================

ilx_em_top
~~~~~~~~~~

The block's testbench counts its points from what it sees at the ports and from the
reference model (``tb_cover``, printed as ``COVER`` lines at the end of each run); a
completion or result counts only where it matches the model. The list and each point's
test-plan item are in ``dv/coverage/em_cover_points.txt``.

============================================ ============================================================ ==============================
point                                        observed                                                     tests
============================================ ============================================================ ==============================
``init_done``                                STATUS.init_done read 1 after a reset                        every run
``rows_1k``                                  init done in a 1K-row build                                  every run
``rows_16k``                                 the same in the 16K build                                    known miss: em_params_16k is
                                                                                                          in make -C dv/em perf
``hit_kind_0..2``                            a result that matches the model's hit, per kind              most runs
``miss``                                     a result that matches the model's miss                       most runs
``bad_kind``                                 a kind-3 key's result (bad_kind, no hit, payload 0)          most runs
``masked_value_equal``                       INSERT REPLACED of a key differing only in bits below its    em_smoke
                                             kind's width
``lat_7_kind_0..3``                          latency 7, per kind, with the output ready 16 cycles before  most runs
                                             the accept and since
``lat_after_stall``                          latency above 7 with the output ready since the accept       em_latency
                                             (after a stall)
``credits_zero``                             200 cycles of output stall with no key accepted              em_latency
``fifo_ram_path``                            a result first valid more than 7 cycles after its accept     most runs
                                             (queued in the FIFO)
``move_depth_1..4``                          INSERT OK, as the model says, whose data reports 1 .. 4      em_insert_moves, em_collide;
                                             moves                                                        4: em_collide_chain4
``lookup_during_move``                       a hit as the model says for a key that the insert in         em_insert_moves
                                             progress moves, accepted while it is sent and not completed
``path_through_own_way``                     an OK insert whose model path enters the way of its empty    em_insert_moves
                                             end again
``replaced_same, replaced_new``              INSERT REPLACED with changed 0, 1                            em_replace_delete
``delete_moved``                             DELETE OK of a key that an insert had moved                  em_replace_delete
``not_found``                                DELETE NOT_FOUND                                             em_replace_delete
``table_full``                               INSERT TABLE_FULL as the model says                          em_table_full, em_collide,
                                                                                                          em_load_targets_1k,
                                                                                                          em_params_search*
``search_reads_em_search``                   that completion with data = EM_SEARCH                        as table_full
``search_list_exhausted``                    that completion with data < EM_SEARCH                        known miss
``rehash_ok_way0..4``                        REHASH OK of each way at 67.5%                               em_rehash_each_way
``drain_move_depth_ge_2``                    a drain whose model path moved another entry first           em_rehash_each_way
``seed_load_under_lookups``                  REHASH OK with keys accepted in 48 or more of its last 64    em_rehash_each_way and 10
                                             cycles                                                       other runs
``seed_readback``                            the ten SEED registers equal the model's, one of them a      em_rehash_each_way,
                                             loaded seed                                                  em_collide, em_ecc_drain,
                                                                                                          em_matrix_race
``rehash_table_full``                        REHASH TABLE_FULL                                            em_rehash_fail
``rehash_moved_count_gt_0``                  that completion with data > 0                                em_rehash_fail
``filter_forced_miss``                       a result checked as forced miss under an open flush of its   em_flush_lookups,
                                             table                                                        em_ecc_flush, em_intake
``flush_count, epoch_once``                  FLUSH with data > 0; its epoch one above the last, changed 1 em_flush_lookups
``seed_0 ... tlast_0``                       each BAD_COMMAND case of the interface, counted when its     em_bad_command
                                             completion matches the model (seed 0; kind 3 on insert,
                                             delete, flush; way 5..7 on each way command; row >= EM_ROWS
                                             on each row command; codes 0, 7..15; beats 0, 2, 3, 2 with
                                             one beat; tlast 0)
``cpl_order_after_bad``                      a good command's matching completion right after a matching  em_bad_command, em_random
                                             BAD_COMMAND
``lookup_uncorr_miss, _hit``                 result with ecc (key absent) or the hit (key elsewhere)      em_ecc_lookup (miss: other
                                             beside an uncorrectable candidate                            em_ecc_* too)
``lookup_corr, log_filter_hit``              corrected records read; fewer records than errors (filter)   em_ecc_lookup
``probe_uncorr_insert, _delete``             INSERT, DELETE ECC_ERROR of an uncorrectable candidate       em_ecc_probe
``clear_row_uncorr, reinsert_ok``            CLEAR_ROW returning state 2; the re-insert OK                em_ecc_*
``search_row_skipped``                       insert as the model says with an uncorrectable search row    em_ecc_search
``midpath_uncorr_first, _after_copy``        INSERT ECC_ERROR at the first re-read, after one copy        em_ecc_midpath
``midpath_no_key_twice``                     rows equal the model's after such a stop                     em_ecc_midpath
``drain_uncorr``                             REHASH ECC_ERROR of an uncorrectable row of the draining way em_ecc_drain
``drain_search_skip``                        REHASH as the model says, whose searches skipped an          em_ecc_drain
                                             uncorrectable row (found on copies of the model)
``drain_midpath_uncorr``                     REHASH ECC_ERROR when a re-read of a drain's path fails      em_ecc_drain_path
                                             after its first copy
``flush_uncorr_skip``                        FLUSH ECC_ERROR with one row skipped                         em_ecc_flush
``result_fifo_uncorr``                       a result damaged in the result FIFO: ecc, hit 0, payload 0,  em_ecc_fifos
                                             in its place
``cmd_fifo_uncorr, cpl_fifo_uncorr``         ECC_ERROR of a command damaged in the command FIFO;          em_ecc_fifos
                                             completion with bit 88
``log_damaged``                              HEAD0 damaged bit read                                       em_ecc_fifos
``reset_mid_drain``                          reset with a REHASH in its drain                             em_reset_rehash
``reset_near_seed_load``                     reset within 40 cycles of an empty way's scan end, where its em_reset_rehash
                                             seed load starts (not seen inside the load)
``key_hashed_cycle_before_load,``            a key accepted in the cycle before the load; an insert into  em_matrix_race
``first_write_after_quiet``                  the new way right after the quiet window
``joint_accept_63_64,``                      both blocks on one key stream                                known misses: em_joint_ilx_top
``both_reserved_same_cycle``                                                                              is in make -C dv/em/joint run
``search_16, search_256``                    the EM_SEARCH 16, 256 builds run                             em_params_search16, _256
``ratio_16, ratio_256, phase_ext``           CONTROL written with SLOT_RATIO 16, 256, PHASE_EXT 1, read   em_params_ratio*, _phase_ext
                                             back
``phase_own``                                em_intake with the own slot counter                          em_intake, em_params_ratio*
``accept_insert, _delete, _flush, _rehash``  keys per 64 cycles at the target over at least one window,   em_intake, em_params_ratio*,
                                             per command kind                                             _phase_ext
``load_no_full``                             synthetic table to 67.5% without TABLE_FULL                  em_load_targets_1k
``insert_time_histogram``                    insert times of that load in power-of-two bins (METRIC       em_load_targets_1k
                                             lines)
``first_full_fill``                          random keys after it up to a TABLE_FULL                      em_load_targets_1k
``hash_vector_keys``                         the interface's worked-vector keys on both ports of the hash em_hash unit test
                                             unit, results checked
``collide_cluster_full, collide_drain_full`` TABLE_FULL of a closed cluster; a drain stopped at its       em_collide
                                             member
``reset_under_traffic``                      reset with keys and commands in flight                       em_random
``irq_cmd_error``                            irq_o with the command-error cause                           em_regs
============================================ ============================================================ ==============================


Exclusions
----------

=============================== ============ ==============================================
file                            lines        reason
=============================== ============ ==============================================
``ilx_pkg.sv``                  66, 68-69,   constant functions ``node_bank_depth``,
                                72-77,       ``node_bank_max_depth`` and ``secded_check_w``:
                                102-106      called only with constant arguments
                                             (localparams, genvars), so they run at
                                             elaboration only
``ilx_lpm_upd_result_copy.sv``  67           ``default`` of a case that lists every state
``ilx_cmd_framer.sv``           126          of its enum; the state flop is reset and only
``ilx_em_upd_move.sv``          185          loaded with listed states, so an unencoded
``ilx_em_upd_search.sv``        501          value needs a bit upset (``ilx_em_hash.sv``:
``ilx_em_upd_ctrl.sv``          573          its 2-bit enum has all four values listed)
``ilx_em_hash.sv``              140
``ilx_em_upd_ctrl.sv``          403-405      ``default`` of the opcode case: the framer
                                             completes every unknown code BAD_COMMAND
                                             itself, so only the six opcodes reach it
=============================== ============ ==============================================

The scratch-base functions of ``ilx_pkg.sv`` now run at simulation time and are counted.
The case defaults once excluded in ``ilx_alloc_pool.sv`` and ``ilx_lpm_upd_ctrl.sv`` moved
when those files changed; their new lines are not excluded, so they count as misses.

Figures
-------

ilx_top
~~~~~~~

``make coverage`` as run by ``.ci/run`` on a clean clone of commit e2da5f2, over that run's
``make test`` (129 data files: the 113 top-level runs and the 16 unit runs of ``ilx_top``'s
list, all passing; 11 s for both blocks): lines 99.4% (2,839 of 2,856), branches 99.1% (1,188
of 1,199; merged per source point), cover points 107 of 107; branches per instance, printed for
information, 84.4%. Files without a point (packages of types only, and ``ilx_acl_rule_match``
and ``ilx_cmd_intake``, which hold only continuous assignments and instances) are not listed.
The figures come from the lcov files, not from the annotated source tree
(``build/coverage/annotate``), which can lack a unit testbench's includes, named from its own
folder (on e2da5f2 the annotation step reported no error). After this run the pending ACL free
slots moved out of ``ilx_alloc.sv`` into ``ilx_alloc_acl_pend.sv`` (commit 8f92bc8): the totals
of 2135035 count both (Ilex-LPM results, Coverage, proofs, mutants); their per-file figures are
not on record.

==========================  =============  =======  ===============  =======
file                        lines          %        branches         %
==========================  =============  =======  ===============  =======
ilx_acl_bucket.sv           99/99          100.0%   52/52            100.0%
ilx_acl_cut_stage.sv        79/79          100.0%   24/24            100.0%
ilx_acl_pipe.sv             59/59          100.0%   24/24            100.0%
ilx_acl_prio_sel.sv         8/8            100.0%   6/6              100.0%
ilx_alloc.sv                73/78          93.6%    42/48            87.5%
ilx_alloc_dfl.sv            17/17          100.0%   13/13            100.0%
ilx_alloc_pkg.sv            53/53          100.0%   4/4              100.0%
ilx_alloc_pool.sv           231/232        99.6%    86/86            100.0%
ilx_alloc_pool_sb.sv        172/172        100.0%   70/70            100.0%
ilx_cmd_framer.sv           72/73          98.6%    27/28            96.4%
ilx_commit.sv               160/168        95.2%    58/58            100.0%
ilx_commit_rule_stage.sv    84/84          100.0%   40/40            100.0%
ilx_commit_stage.sv         19/19          100.0%   18/18            100.0%
ilx_ecc_evt_reg.sv          12/12          100.0%   4/4              100.0%
ilx_fifo.sv                 49/49          100.0%   38/38            100.0%
ilx_key.sv                  52/52          100.0%   12/12            100.0%
ilx_lpm_node_stage.sv       107/107        100.0%   32/32            100.0%
ilx_lpm_pipe.sv             7/7            100.0%   2/2              100.0%
ilx_lpm_result_stage.sv     72/72          100.0%   21/21            100.0%
ilx_lpm_upd.sv              73/73          100.0%   26/26            100.0%
ilx_lpm_upd_ctrl.sv         219/220        99.5%    142/143          99.3%
ilx_lpm_upd_node_copy.sv    56/56          100.0%   38/38            100.0%
ilx_lpm_upd_plan.sv         228/229        99.6%    72/72            100.0%
ilx_lpm_upd_pools.sv        35/35          100.0%   21/21            100.0%
ilx_lpm_upd_probe.sv        33/33          100.0%   12/12            100.0%
ilx_lpm_upd_result_copy.sv  74/74          100.0%   41/41            100.0%
ilx_lpm_upd_scratch.sv      13/13          100.0%   7/7              100.0%
ilx_lpm_upd_walk.sv         131/131        100.0%   89/89            100.0%
ilx_lpm_vrf_stage.sv        71/71          100.0%   18/18            100.0%
ilx_pkg.sv                  10/10          100.0%   0/0              100.0%
ilx_ram_1r1w.sv             6/6            100.0%   6/6              100.0%
ilx_ram_sp_ecc.sv           6/6            100.0%   6/6              100.0%
ilx_regs.sv                 9/9            100.0%   0/0              100.0%
ilx_regs_apb.sv             38/38          100.0%   4/4              100.0%
ilx_regs_apb_core.sv        83/83          100.0%   19/19            100.0%
ilx_regs_counters.sv        17/17          100.0%   10/10            100.0%
ilx_regs_cpl_merge.sv       8/8            100.0%   2/2              100.0%
ilx_regs_ecc_log.sv         132/132        100.0%   52/53            98.1%
ilx_regs_framer.sv          80/80          100.0%   15/15            100.0%
ilx_regs_queue.sv           11/11          100.0%   14/16            87.5%
ilx_regs_rr_arb.sv          22/22          100.0%   4/4              100.0%
ilx_rst_sync.sv             3/3            100.0%   2/2              100.0%
ilx_secded_cor.sv           3/3            100.0%   0/0              100.0%
ilx_secded_enc.sv           3/3            100.0%   0/0              100.0%
ilx_secded_syn.sv           3/3            100.0%   0/0              100.0%
ilx_slot_gen.sv             22/22          100.0%   13/13            100.0%
ilx_top.sv                  25/25          100.0%   2/2              100.0%
total                       2839/2856      99.4%    1188/1199        99.1%
==========================  =============  =======  ===============  =======

ilx_em_top
~~~~~~~~~~

``make coverage`` in the same ``.ci/run`` of commit e2da5f2, over the block's runs of its
``make test`` (39 data files: the 34 runs of its three 1K builds and the five unit runs of
``em_hash``, ``em_upd`` and ``slot_gen``, all passing): lines 99.2% (1,630 of 1,643), branches
97.2% (627 of 645) over ``rtl/ilx_em.f`` (34 files, 29 with points), cover points 107 of 111
with the four known misses; branches per instance, printed for information, 98.3%.

=========================  =============  =======  ===============  =======
file                       lines          %        branches         %
=========================  =============  =======  ===============  =======
``ilx_cmd_framer.sv``      63/73          86.3%    20/28            71.4%
``ilx_ecc_evt_reg.sv``     12/12          100.0%   4/4              100.0%
``ilx_em_hash.sv``         102/102        100.0%   40/40            100.0%
``ilx_em_pipe.sv``         142/142        100.0%   48/48            100.0%
``ilx_em_pkg.sv``          13/13          100.0%   0/0              100.0%
``ilx_em_regs.sv``         19/19          100.0%   5/5              100.0%
``ilx_em_regs_apb.sv``     43/43          100.0%   7/7              100.0%
``ilx_em_regs_framer.sv``  39/39          100.0%   7/7              100.0%
``ilx_em_top.sv``          7/7            100.0%   2/2              100.0%
``ilx_em_upd_ctrl.sv``     246/246        100.0%   86/87            98.9%
``ilx_em_upd_drain.sv``    103/103        100.0%   40/40            100.0%
``ilx_em_upd_flush.sv``    67/67          100.0%   22/23            95.7%
``ilx_em_upd_move.sv``     88/88          100.0%   53/55            96.4%
``ilx_em_upd_ports.sv``    38/38          100.0%   19/19            100.0%
``ilx_em_upd_probe.sv``    27/27          100.0%   14/14            100.0%
``ilx_em_upd_search.sv``   280/280        100.0%   112/112          100.0%
``ilx_fifo.sv``            49/49          100.0%   38/38            100.0%
``ilx_ram_1r1w.sv``        6/6            100.0%   6/6              100.0%
``ilx_ram_sp_ecc.sv``      2/2            100.0%   2/2              100.0%
``ilx_regs_apb_core.sv``   81/83          97.6%    19/19            100.0%
``ilx_regs_counters.sv``   17/17          100.0%   10/10            100.0%
``ilx_regs_ecc_log.sv``    119/120        99.2%    40/44            90.9%
``ilx_regs_queue.sv``      11/11          100.0%   14/16            87.5%
``ilx_regs_rr_arb.sv``     22/22          100.0%   4/4              100.0%
``ilx_rst_sync.sv``        3/3            100.0%   2/2              100.0%
``ilx_secded_cor.sv``      3/3            100.0%   0/0              100.0%
``ilx_secded_enc.sv``      3/3            100.0%   0/0              100.0%
``ilx_secded_syn.sv``      3/3            100.0%   0/0              100.0%
``ilx_slot_gen.sv``        22/22          100.0%   13/13            100.0%
total                      1630/1643      99.2%    627/645          97.2%
=========================  =============  =======  ===============  =======

Not reached by the block's runs, from the annotated tree of an earlier run (commit cee3425,
lines 1,625 of 1,640); the files below have not changed since. On e2da5f2 two more lines of
``ilx_regs_ecc_log.sv`` are hit (119 of 120), which of those listed here its summary does not
say. Each is reachable in a shipped build unless said:

- ``ilx_cmd_framer.sv``: the two-beat paths (lines 61, 89-92, 102-111, 142-144), not
  reachable in ``ilx_em_top``, which ties ``code_two_beats_i`` to 0 (no two-beat command);
  ``ilx_top`` reaches them. An uncorrectable beat in the middle of a dropped packet (157-158)
  and a gap between the beats of a dropped packet (119).
- ``ilx_regs_ecc_log.sv``: log overflow (310-313) and the saturated error counters (394,
  395); the context arm of 329 is not reachable (the block's logs have no context source).
- ``ilx_regs_apb_core.sv``: reads of ECC_CE_HEAD2 and ECC_UE_HEAD2 (150, 168).
- ``ilx_regs_queue.sv``: the one-entry arm of 44-45, not reachable (the queues are deeper).
- ``ilx_em_upd_flush.sv``: the skipped-count saturation (163), past 32K uncorrectable rows.
- ``ilx_em_upd_move.sv``: a copy or an error step that finds the previous copy still pending
  (154, 176).
- ``ilx_em_upd_ctrl.sv``: the init sweep waiting on a way's ack (339).

