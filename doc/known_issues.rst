Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Missed targets
--------------

- FER against floating-point BP (``make fer``): on 1,000 fixed-seed TLC middle-page frames with 3-bit reads at 20 iterations, the RTL fails 686 frames and the floating-point sum-product reference fails 63, which is 10.9 times against the required 1.5 times. The RTL matches the bit-exact model frame by frame, so the miss lies in the specified arithmetic. The operating point sits on a very steep waterfall, where a small gap to floating-point BP is worth many times the failures. A floating-point layered offset min-sum already fails 88 of these frames (1.4 times), which leaves almost nothing for quantization. Two attempts were made within the customer's formats. The first chose the table scale and the offset (the figure above). The second tried other tables, a channel LSB worth two APP LSBs, companded channel values and an offset that never zeroes a nonzero magnitude. Its best table for today's arithmetic gives 488 failures (7.7 times) in the bit-exact model and is not applied yet. Its best variant (companded channel values with the offset floor) gives 132 failures (2.1 times) and needs a change of the specified arithmetic. The channel model note gives every figure. Meeting the target needs wider formats than the customer fixed, which needs the customer's agreement.

Features not yet built
----------------------

- The defect-map cache, the mask expander and the AXI4 master are not built. The DRAM port is held idle, and every defect lookup behaves as if the codeword had no entry, so the mask step never applies a mask.
- The stuck-cell learner is not built. The learn enable of a job is accepted and has no effect, and the learned flag of every completion is zero.
- The mask-assisted FER target (32 learned stuck cells) and the rule that a defect-map hit adds no cycle cannot be measured until the two units above exist.
- The make targets formal, pnr and model are not built and fail when called. Coverage runs (``make coverage``) but is not yet part of CI. Its one run gave 74.9% of lines and 77.4% of branches, counted over the testbench and models as well as the RTL, with no exclusion yet, against the required 90% of the RTL.

Verification weaknesses
-----------------------

- The decoder takes a second frame while one runs, so with three slots a ready slot never waits behind another ready slot in the tests, and the decoder half of the order monitor only checks that the slot dispatched is a ready one. The formatter half is contested in ``flow_order_contested``, and hardly at all in the random tests. No test makes two slots ask the formatter in the same cycle, so the lowest-slot rule is unchecked. The monitor does not check the learner's order.
- ``STALL_CYCLES`` is exact only for frames that start with the decoder idle. Back-to-back frames, whose stalls depend on the frame switch, give only a lower bound. On the team's matrix such frames do stall at the switch.
- Statistic saturation is tested by preloading the counters inside the register block, because reaching 2^32-1 by events would take hours. ``CRC_FAILS`` and the defect and learner counters see no event in that test.

- The three frames of ``dec_flip`` come from an offline seed search on the all-zero codeword. If the matrix image changes, the test fails and the search must be repeated.
- The DRAM slave model's read and write paths have not been exercised, because the port is idle.
- Mutant M021 (a reset value in the receiver) is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, because eqy's partition that holds it did not finish in ten minutes. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded, so they hold from the first reset on.

Design weaknesses
-----------------

- Layout has not been run. After synthesis the whole block meets 480 MHz at the slow corner with only 67 ps of raw slack (153 ps by the synthesis tool's layout estimate), and small figures move between runs because the tool trades spare time for area. The decoder alone has 242 ps of raw slack but only 39 ps by the layout estimate, on the coarse select of the forward rotator, which should be decoded a stage earlier.

- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
