Plan review
===========

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. Each worked concrete cases through
it: ordinary operation; limits, errors and mode changes; budgets. Each fault
below was shown with its failing case and the plan was fixed before RTL.

Tests named below are top-level tests (``make -C dv run TESTS=<name>``) or
unit tests (``dv/unit/<unit>``); all run in ``make test``.

==== ======== ============================================ ============================================ ==========================================
id   severity failing case                                 fix                                          covered by
==== ======== ============================================ ============================================ ==========================================
R1   critical Insert A completes while its node-3 visible  A command ends only after the bank has       ``lpm_upd`` unit test (completion, push and
              write still waits for a slot; insert B (same  performed its visible write and the epoch   next probe only after the epoch increments;
              /18) probes the old word: A's /24 is lost,   has incremented; only then the completion,   checker rule); top ``route_cases_v4/v6``
              its array leaks, the old array is freed       the deferred-free push and the next probe.   and ``route_churn`` (back-to-back commands
              twice.                                                                                     on one node)
R2   major    A route write granted at c0 lands at bank 8   The grant is held from request until the     ``commit`` unit test (grant held until the
              at c28; an ACL flip granted at c5 (V2 looked  bank writes and the epoch increments; one    increment, exclusivity); top
              only at keys); a key accepted at c3 reads     grant at a time.                             ``acl_commit_churn`` (flips under route
              the old ACL root and the new route word.                                                   churn, per-key single-epoch check)
R3   major    A next-hop change rewrote a result word in    REPLACED copies the result array with one    ``lpm_upd`` unit test (no write to a
              place while keys that can reach it were in    lane changed and rewrites node L.            reachable word); top ``route_cases_v4/v6``
              flight.                                                                                    with the macro-port write monitor
R4   critical FLIP(3, N) then FREE of the old tree O: the   ACL commands take effect in order; a flip    top ``acl_replace`` (FREE right after
              FREE runs while the flip waits on staged      holds later ACL commands until its epoch     FLIP); ``commit`` unit test (ordering)
              writes; O's rows are reallocated and          has incremented; ACL_FREE is deferred.
              overwritten while table 3 still walks O.
R5   major    Bank full; a delete of one entry from a       A delete-only scratch block per bank; a      ``lpm_upd`` unit test (scratch deletes on
              7-entry array needs a new 2-word block:       delete that cannot allocate builds in        full banks, move-out retry); top
              routes can never be withdrawn.                scratch and moves out once the old block     ``route_exhaust``
                                                            is released.
R6   major    Double-bit error in a VRF entry or node       ROUTE_FLUSH (vrf, af) rewrites the VRF       ``lpm_upd`` unit test (flush with and
              word: every later command touching it         entry without reading it, walks and frees    without an unreadable word); top
              aborts; only reset recovers.                  what it can read, counts the rest.           ``ecc_inject``
R7   major    ACL_FREE(2, base 10, order 1) inside an       The map holds block-start bits; a free must  ``alloc`` unit test (this exact case);
              allocated 4-row block at 8 passes the         match an allocated block exactly, else       ``formal/`` allocator proof
              occupancy check: rows handed out twice.       BAD_BLOCK.
R8   minor    ACL_WRITE_RULE with tlast on beat 1: beat 2   Header carries the beat count; later beats   ``regs`` unit test (every malformed kind);
              is parsed as a new command.                   carry a continuation code no opcode uses.    top ``cmd_hostile``
R9   critical Node stage cycle 3 held a 126-bit masked      Pointer sums are ORs (aligned blocks); ext   ``make synth`` (timing at WC and BC);
              popcount plus a 16-bit add, cycle 1 a 16K     popcount starts in cycle 2 with a mask from  ``lpm_pipe`` unit test and top
              tiled read plus full SECDED; a fourth cycle   the key; result-index popcount in a side     ``route_latency`` (fixed 40 cycles)
              per stage gives 51 > 48 cycles.               pipe; syndrome in cycle 1, correction in 2.
R10  major    64 credits: after a sink stall with           46 credits and a 48-entry FIFO: backlog at   top ``route_latency`` (latency after a
              saturating keys the backlog never drains;     most 6, latency at most 46.                  long stall); top checker (FIFO backlog
              latency stays up to 63 with the output                                                     bound)
              ready.
R11  major    Route commands queued behind an ACL           Host keeps at most ACL_STAGE_DEPTH writes    top ``acl_commit_churn`` (route command
              replacement in the one command stream exceed  per bank outstanding; per-class dispatch     time during a commit, reported)
              40,000 cycles.                                queues so route commands pass a commit.
R12  major    At SLOT_RATIO 16 intake is 60/64; at 256 the  Targets hold at the default ratio 64; the    top ``route_churn``, ``route_churn_r16``,
              mean command time exceeds 4,000 for large     ends are tested for function and their       ``route_churn_r256``
              copies.                                       figures reported.
R13  major    Bank 3 fit threshold leaves no headroom; the  Result bank 96K; fit criterion at most 85%   top ``fit_layout`` (layout model of the
              result bank near 87% of 64K.                  per bank including scratch, measured first.  synthetic table): the fit does not hold,
                                                                                                         see README known issues
==== ======== ============================================ ============================================ ==========================================
