Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Features not yet built
----------------------

- The defect-map cache, the mask expander and the AXI4 master are not built. The DRAM port is held idle, and every defect lookup behaves as if the codeword had no entry, so the mask step never applies a mask.
- The stuck-cell learner is not built. The learn enable of a job is accepted and has no effect, and the learned flag of every completion is zero.
- The mask-assisted FER target (32 learned stuck cells) and the rule that a defect-map hit adds no cycle cannot be measured until the two units above exist.
- The make targets formal and pnr are not built and fail when called. Coverage runs (``make coverage``) but is not yet part of CI. Its one run gave 74.9% of lines and 77.4% of branches, counted over the testbench and models as well as the RTL, with no exclusion yet, against the required 90% of the RTL.

Failing tests
-------------

- ``flow_timeout_edges`` (xfail): before the first beat of a read, the block times the read out after ``SENSE_TIMEOUT`` - 1 idle cycles, one cycle early. In mid-packet the timer is exact.
- ``regs_meet_take_submit``, ``regs_meet_push_pop`` and ``regs_meet_locked_idle`` (xfail): a ``JOB_SUBMIT`` to a queue that a take has just left with room, a ``CPL_POP`` of an entry pushed in the cycle before, and a locked write in the first cycle ``STATUS.BUSY`` reads as clear are all refused for one more cycle. ``STAT_CLEAR`` and the W1C clears act on the same cycle as the registers show it. Either the block judges these writes in their setup phase, or the interface note should say that a transfer meets an event in its setup cycle.

Verification weaknesses
-----------------------

- The team's matrix stalls the decoder only at a frame switch after an early end, because layers that share a column are at least three apart in its schedule. Only ``dec_hazard`` and ``dec_shapes``, which reorder the matrix, exercise the scoreboard within a frame.
- The decoder takes a second frame while one runs, so with three slots a ready slot never waits behind another ready slot in the tests, and the decoder half of the order monitor only checks that the slot dispatched is a ready one. The formatter half is contested in ``flow_order_contested``, and hardly at all in the random tests. No test makes two slots ask the formatter in the same cycle, so the lowest-slot rule is unchecked. The monitor does not check the learner's order.
- ``STALL_CYCLES`` is exact only for frames that start with the decoder idle. Back-to-back frames, whose stalls depend on the frame switch, give only a lower bound. On the team's matrix such frames do stall at the switch.
- Statistic saturation is tested by preloading the counters inside the register block, because reaching 2^32-1 by events would take hours. ``CRC_FAILS`` and the defect and learner counters see no event in that test.
- The DRAM slave model's read and write paths have not been exercised, because the port is idle.
- Mutant M021 (a reset value in the receiver) is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, because eqy's partition that holds it did not finish in ten minutes. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded, so they hold from the first reset on.
- The defect-map cache testbench and its transaction model were written by the cache's designer, so a misreading of the specification shared by both would pass. Its random test accepts either the entry before or after a concurrent learner commit, and MASK_BAD for any lookup while error responses are injected, so it checks those results loosely.

Design weaknesses
-----------------

- Layout has not been run. After synthesis the whole block meets 480 MHz at the slow corner with only 67 ps of raw slack (153 ps by the synthesis tool's layout estimate), and small figures move between runs because the tool trades spare time for area. The decoder alone has 193 ps of raw slack and 270 ps by the layout estimate, since the coarse select of its rotators is decoded a stage earlier. Its latest path now runs from the last front-end stage into the check node.

- At the FER operating point the decoder ends 6 of 1,000 frames (seed 7002, and 6 of seed 7001) with success on a codeword other than the one sent, where the floating-point rules of the study end none so. The CRC-32 check catches such a frame and the job moves to its next step. The cause in the fixed-point arithmetic has not been found.
- Only the TLC middle-page 3-bit table was measured under the companded channel entry. The hard and 2-bit tables and the other pages follow the rule of the channel model note without a FER run.
- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
- The defect-map cache writes an entry back at about one beat every four cycles, because each beat is read from the line RAM only when the previous one has left. The expander also reads all 17 beats of an absent entry before it reports MASK_NONE.
