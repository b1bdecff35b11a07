Ilex-LPM code coverage
======================

``make coverage`` measures line and branch coverage of the RTL and fails if either total
is under 90 %.

How
---

- Verilator ``--coverage-line --coverage-user`` builds of every unit test (``dv/unit/*``,
  each Makefile's own builds and runs) and of the top-level suite (``make -C dv run``: the
  reduced ``small`` build and the 4-rule ACL build; the full-size build is not used).
- Each simulator run writes its own data file; ``verilator_coverage`` merges them into an
  lcov info file and an annotated source tree (``build/coverage/``).
- Counted: ``rtl/*.sv``. Not counted: ``rtl/checkers/``, ``dv/``, SRAM models.
- Line: a source line with a coverage point, hit if any point on it is hit. Branch: each
  if/else/elsif/case item and ``?:`` arm, per instance, so a branch must be taken in every
  instance of a module.
- Exclusions: ``dv/coverage/exclusions.txt``, one ``file:line`` each with its reason. The
  script drops every point on an excluded line.
- Cover points: ``--coverage-user`` is on, but the tests hold no ``cover`` properties or
  covergroups yet, so no cover-point figure exists.
- Three jobs at a time: the top-level suite takes two, unit tests one, then three.

Exclusions
----------

=============================== ============ ==============================================
file                            lines        reason
=============================== ============ ==============================================
``ilx_pkg.sv``                  77-81,       constant functions: every call sets a
                                540-541,     localparam, so they run at elaboration only
                                543-544
``ilx_alloc_pool.sv``           228          ``default`` of a case that lists every state
``ilx_lpm_upd_ctrl.sv``         238          of its enum; the state flop is reset and only
``ilx_lpm_upd_result_copy.sv``  67           loaded with listed states, so an unencoded
``ilx_regs_framer.sv``          146          value needs a bit upset
=============================== ============ ==============================================

Figures
-------

``make coverage`` run of 19 December 2026 (exclusions applied; 29 minutes on three jobs of
a shared machine): the top-level suite (24 runs, 21 passed; ``acl_commit_churn``,
``ecc_inject`` and ``fit_layout`` failed, their data is still counted) and all nine unit
tests, passing. Files without a point (type-only packages) are not listed.

========================== ============= ======= =============== =======
file                       lines         %       branches        %
========================== ============= ======= =============== =======
ilx_acl_bucket.sv          81/81         100.0%  349/352         99.1%
ilx_acl_cut_stage.sv       75/75         100.0%  759/816         93.0%
ilx_acl_pipe.sv            59/59         100.0%  98/98           100.0%
ilx_acl_prio_sel.sv        8/8           100.0%  28/28           100.0%
ilx_alloc.sv               43/48         89.6%   86/98           87.8%
ilx_alloc_dfl.sv           14/14         100.0%  68/68           100.0%
ilx_alloc_pool.sv          250/250       100.0%  8379/9044       92.6%
ilx_commit.sv              136/138       98.6%   259/270         95.9%
ilx_commit_stage.sv        19/19         100.0%  100/100         100.0%
ilx_fifo.sv                36/36         100.0%  493/510         96.7%
ilx_key.sv                 52/52         100.0%  12/12           100.0%
ilx_lpm_node_stage.sv      107/107       100.0%  2417/2541       95.1%
ilx_lpm_pipe.sv            7/7           100.0%  6/6             100.0%
ilx_lpm_result_stage.sv    76/76         100.0%  174/174         100.0%
ilx_lpm_upd.sv             32/32         100.0%  82/84           97.6%
ilx_lpm_upd_ctrl.sv        295/295       100.0%  628/668         94.0%
ilx_lpm_upd_node_copy.sv   56/56         100.0%  123/126         97.6%
ilx_lpm_upd_plan.sv        204/204       100.0%  425/426         99.8%
ilx_lpm_upd_result_copy.sv 74/74         100.0%  160/162         98.8%
ilx_lpm_upd_walk.sv        83/83         100.0%  189/190         99.5%
ilx_lpm_vrf_stage.sv       77/77         100.0%  159/159         100.0%
ilx_pkg.sv                 6/6           100.0%  0/0             100.0%
ilx_ram_1r1w.sv            6/6           100.0%  28/28           100.0%
ilx_ram_sp_ecc.sv          6/6           100.0%  56/56           100.0%
ilx_regs.sv                8/8           100.0%  0/0             100.0%
ilx_regs_apb.sv            96/96         100.0%  186/186         100.0%
ilx_regs_counters.sv       31/31         100.0%  64/64           100.0%
ilx_regs_cpl_merge.sv      8/8           100.0%  4/4             100.0%
ilx_regs_ecc_log.sv        79/79         100.0%  136/138         98.6%
ilx_regs_framer.sv         123/123       100.0%  229/230         99.6%
ilx_regs_queue.sv          11/11         100.0%  108/120         90.0%
ilx_regs_rr_arb.sv         22/22         100.0%  28/28           100.0%
ilx_rst_sync.sv            3/3           100.0%  2/2             100.0%
ilx_secded_cor.sv          3/3           100.0%  0/0             100.0%
ilx_secded_enc.sv          3/3           100.0%  0/0             100.0%
ilx_secded_syn.sv          3/3           100.0%  0/0             100.0%
ilx_top.sv                 14/14         100.0%  0/0             100.0%
total                      2206/2213     99.7%   15835/16788     94.3%
========================== ============= ======= =============== =======
