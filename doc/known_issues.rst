Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Missed targets
--------------

- FER against floating-point BP (``make fer``): on 1,000 fixed-seed TLC middle-page frames with 3-bit reads at 20 iterations, the RTL fails 686 frames and the floating-point sum-product reference fails 63, which is 10.9 times against the required 1.5 times. The RTL matches the bit-exact model frame by frame, so the miss lies in the specified arithmetic. The operating point sits on a very steep waterfall, where a small gap to floating-point BP is worth many times the failures. A floating-point layered offset min-sum already fails 88 of these frames (1.4 times), which leaves almost nothing for quantization. Two attempts were made within the customer's formats. The first chose the table scale and the offset (the figure above). The second tried other tables, a channel LSB worth two APP LSBs, companded channel values and an offset that never zeroes a nonzero magnitude. Its best table for today's arithmetic gives 488 failures (7.7 times) in the bit-exact model and is not applied yet. Its best variant (companded channel values with the offset floor) gives 132 failures (2.1 times) and needs a change of the specified arithmetic. The channel model note gives every figure. Meeting the target needs wider formats than the customer fixed, which needs the customer's agreement.

Failing tests
-------------


Features not yet built
----------------------

- The make targets formal, pnr and model are not built and fail when called. Coverage runs (``make coverage``) but is not yet part of CI. Its one run gave 74.9% of lines and 77.4% of branches, counted over the testbench and models as well as the RTL, with no exclusion yet, against the required 90% of the RTL.

Verification weaknesses
-----------------------

- The team's matrix never stalls the decoder, because layers that share a column are at least three apart in its schedule. Only ``dec_hazard`` and ``dec_shapes``, which reorder the matrix, exercise the scoreboard.
- The three frames of ``dec_flip`` come from an offline seed search on the all-zero codeword. If the matrix image changes, the test fails and the search must be repeated.
- The top-level testbench does not check that ready slots reach the decoder in ready order or that the formatter serves slots in request order. ``STALL_CYCLES`` is measured but never predicted, and statistics are compared only when the block is idle.
- The flash model keeps 64 cycles clear on each side of the sense timeout, so an off-by-one in the timer would not be caught.
- The same-cycle rules of the interface note (a take meeting a submit, a push meeting a pop) are reached only by chance, and statistic saturation is not tested.
- Hit and miss counts depend on cache timing, so ``DEFECT_HITS`` is checked only within bounds, and exactly only in ``defect_hit``. A prefetch that the block drops when it should not is therefore caught only through the read counts of the directed tests.
- The defect-bad flag of a job that ends before it needs its lookup result is accepted either way, because the specification does not say whether a result that arrives before the status beat is taken.
- The timing cases of the cache (a prefetch dropped for a pinned set, a fill ending during a run of hits, a result in the cycle its job ends) are reached by choice of latencies, not forced at the cycle, and the tests cannot see whether the exact cycle was hit.
- The APB master's tasks that start a transfer in the first cycle after reset wait for that reset to end. If another process holds the bus when reset comes, they miss it and only the cycle watchdog ends the test, so every caller must take the harness's bus lock first.
- Mutant M021 (a reset value in the receiver) is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, because eqy's partition that holds it did not finish in ten minutes. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded, so they hold from the first reset on.
- The defect-map cache testbench and its transaction model were written by the cache's designer, so a misreading of the specification shared by both would pass. Its random test accepts either the entry before or after a concurrent learner commit, and MASK_BAD for any lookup while error responses are injected, so it checks those results loosely.

- The status beat is sent before the learner runs, so the model expects its learned flag clear and checks the flag only in the completion entry. The specification does not say which it is.
- In ``learn_two_jobs`` the learner's commits keep the promoted set, so the mask of an overlapping expansion is the same whether it sees the old entry or the new one. An expander that mixed old and new slots with the same promoted positions would pass.
- ``learn_set_race`` reaches a same-set fill close to a learner write-back by timing, and only reports how often it did. It cannot tell whether a prefetch met the learner's pinned line at the very cycle of the lookup.
- The learner's reference model was written by the learner's designer, from the specification but not independently of the RTL, so a rule misread in both would pass. Its reading of "dropped when its age reaches ``AGE_LIMIT``" is an age at or above the limit after the increment, which also drops slots loaded with an age above a lowered limit.
- The learner testbench plays the cache from the interface definition alone, before the cache exists. The learner takes an answer only after the cycle of its accepted lookup, and its checker flags an earlier one, so the two units must agree on that when they meet.

Design weaknesses
-----------------

- Layout has not been run. After synthesis the whole block meets 480 MHz at the slow corner with only 67 ps of raw slack (153 ps by the synthesis tool's layout estimate), and small figures move between runs because the tool trades spare time for area. The decoder alone has 242 ps of raw slack but only 39 ps by the layout estimate, on the coarse select of the forward rotator, which should be decoded a stage earlier.

- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- A slot sends its defect lookup only after the result of the slot's previous lookup, even a stale one. A job that takes a slot just left by a job whose fill is still in flight therefore waits for that fill before its own lookup goes out.
- The ready queue and the completion order take one slot a cycle. A mask step that becomes ready in the cycle a read ends, or a learner run that ends in the cycle a packet ends, enters a cycle later.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
- The defect-map cache writes an entry back at about one beat every four cycles, because each beat is read from the line RAM only when the previous one has left. The expander also reads all 17 beats of an absent entry before it reports MASK_NONE.
