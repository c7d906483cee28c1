Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a known weakness, with its reason. Work may land with these, but a release has every feature and no known data corruption or hang.

Features not yet built
----------------------

- The defect-map cache, the mask expander and the AXI4 master are not built. The DRAM port is held idle, and every defect lookup behaves as if the codeword had no entry, so the mask step never applies a mask.
- The stuck-cell learner is not built. The learn enable of a job is accepted and has no effect, and the learned flag of every completion is zero.
- The mask-assisted FER target (32 learned stuck cells) and the rule that a defect-map hit adds no cycle cannot be measured until the two units above exist.
- The make targets formal, pnr and model are not built and fail when called. Coverage runs (``make coverage``) but is not yet part of CI. Its one run gave 74.9% of lines and 77.4% of branches, counted over the testbench and models as well as the RTL, with no exclusion yet, against the required 90% of the RTL.

Verification weaknesses
-----------------------

- The team's matrix stalls the decoder only at a frame switch after an early end, because layers that share a column are at least three apart in its schedule. Only ``dec_hazard`` and ``dec_shapes``, which reorder the matrix, exercise the scoreboard within a frame. ``STALL_CYCLES`` is not predicted by any testbench.
- The top-level testbench does not check that ready slots reach the decoder in ready order or that the formatter serves slots in request order. ``STALL_CYCLES`` is measured but never predicted, and statistics are compared only when the block is idle.
- The flash model keeps 64 cycles clear on each side of the sense timeout, so an off-by-one in the timer would not be caught.
- The same-cycle rules of the interface note (a take meeting a submit, a push meeting a pop) are reached only by chance, and statistic saturation is not tested.
- The DRAM slave model's read and write paths have not been exercised, because the port is idle.
- The APB master's tasks that start a transfer in the first cycle after reset wait for that reset to end. If another process holds the bus when reset comes, they miss it and only the cycle watchdog ends the test, so every caller must take the harness's bus lock first.
- Mutant M021 (a reset value in the receiver) is proved equivalent with a SymbiYosys miter by k-induction instead of eqy, because eqy's partition that holds it did not finish in ten minutes. The eqy proofs of M006 and M017 take the original's registers as unknown until they are first loaded, so they hold from the first reset on.

Design weaknesses
-----------------

- Layout has not been run. After synthesis the whole block meets 480 MHz at the slow corner with only 67 ps of raw slack (153 ps by the synthesis tool's layout estimate), and small figures move between runs because the tool trades spare time for area. The decoder alone has 193 ps of raw slack and 270 ps by the layout estimate, since the coarse select of its rotators is decoded a stage earlier. Its latest path now runs from the last front-end stage into the check node.

- At the FER operating point the decoder ends 6 of 1,000 frames (seed 7002, and 6 of seed 7001) with success on a codeword other than the one sent, where the floating-point rules of the study end none so. The CRC-32 check catches such a frame and the job moves to its next step. The cause in the fixed-point arithmetic has not been found.
- Only the TLC middle-page 3-bit table was measured under the companded channel entry. The hard and 2-bit tables and the other pages follow the rule of the channel model note without a FER run.
- The decoder's back end holds one pass record at a time, so a pass whose layer is shorter than the previous one can wait at issue. It never happens on the team's matrix, where every layer has 36 edges.
- The receiver drops ``s_sense_tready`` for about three cycles when a later read starts right after a truncated or timed-out later read.
