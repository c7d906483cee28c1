Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Missed targets
--------------

- Whole-block timing, after two attempts: synthesis of ``bs_ldpc_top`` at 480 MHz at the slow corner (``make synth SYNTH_TOP=bs_ldpc_top``) gives a worst setup slack of -210 ps and a total negative slack of -13.7 ns before layout. The worst path runs from the input port ``sense_req_ready``, whose late input delay is now a quarter of the period, through the scheduler's slot transitions into its completion-order FIFO. The first attempt with the cache and the learner in gave -356 ps in the defect-map cache's tag stage. The second moved the tag compares a stage earlier and writes tags and line state a cycle late with bypasses, which brought the tag stage to about -33 ps in the run that measured it. Figures move by tens of picoseconds between runs. The next steps are to take ``sense_req_ready`` out of the slot transitions (register the accept and apply it a cycle later) and to take the pending-write view out of the cache's pin and victim choice.

Failing tests
-------------

- ``learn_parity_columns`` (xfail in Verilator only): in Verilator the fifth job's decode fails on the simulator's own random stream, and the block and the model agree that it is uncorrectable, so the test's own condition that every job of the page decodes does not hold at its error rate. It passes in the simulator. Its stimulus must be retuned so that the condition holds whatever the random stream.

Features not yet built
----------------------

- The make targets formal and pnr are not built and fail when called. Layout has not been run.
- Coverage runs (``make coverage``) but is not part of CI, and it was not run on this design. Its last run, before the defect-map cache and the learner, gave 74.9% of lines and 77.4% of branches, counted over the testbench and models as well, against the required 90% of the RTL.

Verification weaknesses
-----------------------

- The directed tests T1 to T6 of the protocol model note have top-level tests (``defect_generation_wrap``, ``defect_reset``, ``defect_prefetch_no_wait``, ``defect_learner_bad_fill``, ``defect_fill_vs_hits``, ``defect_stale_lookup``). T7 to T12, the joins of fills and write-backs, the failed write-back with joined owners and the commit against a waiting owner, have no top-level test. The cache testbench covers joins of fills and write-backs (``cache_pending``, ``cache_race``, ``cache_wb_error``, ``cache_wb_pinned``).
- A learner commit through an entry that two keys share (DM1 of the design review) has no directed test.
- The protocol models run at one set of two ways with two miss-status registers and take statistics and entry contents as abstract. The messages model has one slot and never replaces a line, so a line left unpinned for waiting owners is found only by the pipeline model. Liveness is checked as reachability, not as freedom from starvation.
- Hit and miss counts depend on cache timing, so ``DEFECT_HITS`` is checked only within bounds, and exactly only in ``defect_hit``. A prefetch that the block drops when it should not is caught only through the read counts of the directed tests.
- The timing cases of the cache (a prefetch dropped for a pinned set, a fill ending during a run of hits, a result in the cycle its job ends, a learner lookup racing a prefetch into its set in ``learn_set_race``) are reached by choice of latencies, not forced at the cycle.
- ``defect_eight_reads`` fills the eight miss-status registers with prefetches only, not with a mix of prefetches and lookups.
- In ``learn_two_jobs`` the learner's commits keep the promoted set, so an expander that mixed old and new slots with the same promoted positions would pass.
- The cache's tag stage now works on compares made a stage earlier and patched with the events of the previous and the current cycle. The cache tests pass, but a deliberately broken tag-match patch still passed the random, miss, full and in-flight tests, so not every bypass is exercised.
- The cache testbench and its transaction model, and the learner testbench and its model, were each written by the unit's designer. The top-level defect and learner models were written apart from the RTL, but from the same specification text, so a rule misread the same way everywhere would pass.
- The decoder takes a second frame while one runs, so a ready slot never waits behind another ready slot in the tests, and the decoder half of the order monitor only checks that the slot dispatched is a ready one. No test makes two slots ask the formatter in the same cycle, so the lowest-slot rule is unchecked. The monitor does not check the learner's order.
- ``STALL_CYCLES`` is predicted exactly only for frames that start with the decoder idle. Back-to-back frames give only a lower bound. The team's matrix stalls the decoder only at a frame switch after an early end, so only ``dec_hazard``, ``dec_shapes`` and ``flow_hazard_top``, which reorder the matrix, exercise the scoreboard within a frame.
- The register meetings are forced at the exact cycle by the five ``regs_meet_*`` tests. The matrix-write rows and the defect-map rows of the interface note's table of requests that meet are not, and a locked write meeting a job start is tested only as a locked write right after a submit.
- Statistic saturation is tested by preloading the counters inside the register block. ``CRC_FAILS`` and the defect and learner counters see no event in that test.
- ``dec_flip`` searches its frames when it runs, over 2-bit reads with the default tables and offset 0 only.
- Mutant M021 (a reset value in the receiver) is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, because eqy's partition that holds it did not finish in ten minutes. Its control is refuted on the miter's internal assertion, not at an output port. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded, so they hold from the first reset on.

Design weaknesses
-----------------

- At the FER operating point the decoder ends 6 of 1,000 frames (seeds 7001 and 7002 alike) with success on a codeword other than the one sent, where the floating-point rules of the study end none so. The mask-assisted sweep shows such frames even at low wear (3 of 100 at w = 3.25). The CRC-32 check catches every one and the job moves to its next step, so no wrong data is sent, but the cause in the fixed-point arithmetic has not been found.
- Only the TLC middle-page 3-bit table was measured under the companded channel entry. The hard and 2-bit tables and the other pages follow the rule of the channel model note without a FER run.
- A corrupted defect entry is dropped on every lookup and every learner run abandons it, so its codeword never gets a mask again, and a flipped valid bit makes an entry silently absent (DM9).
- A promoted slot never sees evidence against it, so a position whose reads agree with the decoded data in every job stays masked (DM10).
- The cache's stages judge a slot's live bit on the previous cycle, so a lookup that has just gone stale can still count a hit or a miss, or issue a read, in its last cycle. The expander judges its writes on the current cycle.
- The cache writes an entry back at about one beat every four cycles, reads all 17 beats of an absent entry before it reports, serves waiting lookups lowest slot first rather than oldest first, and holds an error write response while no miss-status register is free even when no lookup joined the write-back.
- The learner holds its lists in about 7,000 flops, and the merge shift fans out to about 2,700 of them. It assumes Z = 256 when it forms positions, so a reduced-Z build for layout or formal does not serve the learner.
- The ready queue and the completion order take one slot a cycle. A mask step that becomes ready in the cycle a read ends, or a learner run that ends in the cycle a packet ends, enters a cycle later.
- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
