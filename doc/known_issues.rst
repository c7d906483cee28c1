Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Missed targets
--------------

- Layout of the whole block at Z = 16 (``make pnr``, build ``top_z16``), after two attempts, has no routed result. The first attempt, with the ports timed on ``clk``, was stopped after the clock tree: latency 240 to 501 ps and 261 ps of skew put about 60,000 endpoints into hold repair, which stopped at its cap of 55,556 buffers, and the worst setup slack fell from +289 to -24 ps. The second, with the ports on ``clk_ports`` and the hold hook, was stopped in global placement after 20 minutes on a shared machine. Synthesis of this build gives 252,092 cells and 33 macros. There is no DRC count, no slack after routing and no equivalence proof of the top's routed netlist.
- Coverage (``make coverage``) is not yet in CI, because two cover points of the test plan are not hit: ``meet_learn_same_codeword`` (a learner run and a job of the same codeword meeting in the scheduler) and ``meet_lookup_held_line`` (a lookup of a line the learner holds). The figures are met: over the RTL, the Verilator half of a whole run of ``make test`` gave 97.9% of lines and 98.7% of branches with 56 of 60 cover points, and 98.9% of branches with 58 of 60 once ``cache_stale_sweep`` had run as well.

Failing tests and proofs
------------------------

- ``dec_flip`` (xfail): with check-node magnitudes of 7 its search finds no frame whose pass after the ending pass flips a hard decision, in 4,000 seeds of 2-bit reads at 0.5 to 0.7 % errors, and an offline search of about 700 3-bit frames near the threshold found none either. The rule that drops the X writes of later passes (DR2) has no test until such frames are found. The syndrome check of every success in the decoder and top-level testbenches still holds X to the checked word.
- ``make formal``, proof ``job_scheduler-lookup`` (listed as a known failure): a lookup loaded onto the defect port in the cycle its job completes is accepted after the slot's next job has started, so two lookups of one slot are outstanding. The cache drops the stale one by its generation, so no wrong mask is built, but the checkers' ``one_lookup_per_slot`` and ``one_lookup_a_slot`` do not hold in that case. No simulation test reaches it.

Features not yet built
----------------------

- Not proved formally: the learner's lists (no position twice, at most 64 slots) and that it writes an entry only inside a run, the decoder's end of a frame at its iteration limit, the bound on a lookup's answer once DRAM responds, and the cache's write-backs (the learner port is idle in the cache proof). The receiver and cache proofs are bounded at 10 cycles, and two cache assertions (``read_id_free``, ``line_not_in_flight``) cannot fail within that bound.

Verification weaknesses
-----------------------

- ``defect_fill_end_lookup`` and ``defect_commit_waits_owner`` place the last R beat by a sweep of release times, not at a cycle seen inside the cache. The cache timing cases are forced at the cycle only in the cache testbench (``cache_meet_*``). At the top level (``learn_set_race``, ``defect_fill_vs_hits``, ``defect_result_at_end``, ``defect_eight_reads``) they are still reached by choice of latencies.
- In ``learn_two_jobs`` only the rounds with a held fill change the promoted set. In its random rounds the entry a lookup gets depends on when the commit starts, which the ports do not show.
- The protocol models run at one set of two ways with two miss-status registers and take statistics and entry contents as abstract. The messages model never replaces a line, and liveness is checked as reachability, not as freedom from starvation. The models were not checked again after the abandon was made to release the learner's pin in its own cycle.
- ``DEFECT_HITS`` is checked exactly only where jobs run alone (``defect_hit``, ``flow_stats_saturate``, ``defect_fill_end_lookup``) and within bounds elsewhere, because hit and miss counts depend on cache timing.
- The decoder takes a second frame while one runs, so a ready slot never waits behind another ready slot in the tests, and the decoder half of the order monitor only checks that the slot dispatched is a ready one.
- ``STALL_CYCLES`` is predicted exactly only for frames that start with the decoder idle. Only ``dec_hazard``, ``dec_shapes`` and ``flow_hazard_top``, which reorder the matrix, exercise the scoreboard within a frame.
- The matrix-write and defect-map rows of the interface note's table of requests that meet are not forced at the cycle, and a locked write meeting a job start is tested only as a locked write right after a submit.
- ``|=>`` assertions other than the handshake rules, for example ``failed_owner_reread`` in the cache checker and the decoder checker's ``done_valid`` rule, can still start a check on the last edge of a one-cycle reset, with values sampled before it.
- The cache testbench and its model, and the learner testbench and its model, were written by each unit's designer. The top-level models were written apart from the RTL but from the same specification text.
- Gate-level runs (``make gate-sim``) bind no checker, and the order monitor sees the inner links idle. The result of ``make gate-sim`` comes from a netlist synthesized before the latest scheduler, cache and learner changes.
- Mutant M021 is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, and its control is refuted on the miter's internal assertion. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded.
- The simulator once restarted itself after an internal fault in ``defect_bad_after_pass`` and ran past the 300 s limit. The test passed in 6.8 s when run again.

Design weaknesses
-----------------

- Only the TLC middle-page 3-bit table was measured by ``make fer``. The hard and 2-bit tables and the other pages follow the rule of the channel model note without a FER run, and none was measured again under the check-node limit of 7.
- A corrupted defect entry is dropped on every lookup and every learner run abandons it, so its codeword never gets a mask again, and a flipped valid bit makes an entry silently absent (DM9).
- A promoted slot never sees evidence against it, so a position whose reads agree with the decoded data in every job stays masked (DM10).
- The cache's stages judge a slot's live bit on the previous cycle, so a lookup that has just gone stale can still count a hit or a miss, or issue a read, in its last cycle.
- The cache writes an entry back at about one beat every four cycles, reads all 17 beats of an absent entry before it reports, serves waiting lookups lowest slot first rather than oldest first, and holds an error write response while no miss-status register is free even when no lookup joined the write-back.
- The learner holds its lists in about 7,000 flops, and the merge shift fans out to about 2,700 of them.
- The sense port offers at most one request every two cycles, because the acceptance reaches the slot table a cycle late. A read takes 288 beats or more, so this costs no throughput.
- The ready queue takes one slot a cycle, so a mask step that becomes ready in the cycle a read ends enters a cycle later.
- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
- Z = 16 is the smallest reduced size: at Z = 8 the decoder's flip and parity reductions read 16 lanes of an 8-lane word, and the base matrix cannot be lifted without 4-cycles. At Z = 16 only ``smoke_z16`` and ``learn_promote_z16`` run at the top level, because the other tests' error rates and stuck-cell counts are set for Z = 256.
- Synthesis leaves the whole block only a few picoseconds of margin in its own estimate of layout, on the formatter's CRC path, so the full-size block may miss 480 MHz after layout.
- The port delays are given against the virtual clock ``clk_ports``, which the layout aligns with the clock tree. The slot buffer alone then needs about 48,000 hold buffers on its port paths and a hold repair with a 60 % buffer cap.
- ``make -n pnr`` runs the builds and removes their build folders, because its recipe calls make.
