Test plan
=========

Every test is self-checking and runs in the simulator and in Verilator on a fixed seed, from ``dv/tests.list`` through ``make test``. Expected values come from reference models written from the specification and the interface note by engineers who did not read the RTL. Bound checkers in ``rtl/checkers`` carry the assertions on handshakes, queues and invariants and are on in every run.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Scope
   * - ``tb_ram``
     - both RAM wrappers at ten shapes, against a shadow array
   * - ``tb_decoder``
     - ``bs_ldpc_decoder`` with the mapper, against the bit-exact decoder model (``dv/model/bs_dec_model_pkg.sv``), frame by frame: success, iteration count, and X on success, plus the syndrome of X on every declared success
   * - ``tb_top``
     - ``bs_ldpc_top`` through its flat ports, with an APB master, a flash channel controller model (Gaussian threshold-voltage model with stuck cells, faults on request), an output sink with random backpressure and an AXI4 slave. The block reference model (``dv/model/bs_ref_model_pkg.sv``) predicts every job's completion and output packet, and the register model (``dv/model/bs_ref_regs_pkg.sv``) every APB response.

Decoder tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``dec_smoke``
     - error-free and lightly corrupted frames in every read mode
   * - ``dec_random``
     - random frames at several error rates, every read mode and page type, early termination on and off, offsets 0 to 3, random tables
   * - ``dec_positions``
     - back-to-back frames that end at each of the 16 layer positions, with a cycle watchdog (DR1)
   * - ``dec_flip``
     - a flip in the layer pass after the ending pass (DR2)
   * - ``dec_hazard``
     - a schedule reordered so that consecutive layers share columns, forcing scoreboard stalls
   * - ``dec_full_limit``
     - error-free and low-error frames with early termination off at limits 10 and 20, all successful (DR9)
   * - ``dec_mask``
     - masked lanes enter with LLR zero, including a fully masked column and masks on erroneous bits
   * - ``dec_reset``
     - reset in mid-frame, then a frame started in the first cycle after reset
   * - ``dec_random_init``
     - ``dec_random`` from a random initial state
   * - ``dec_extreme``
     - all-erased input, the all-ones word, maximum-magnitude tables
   * - ``dec_statistics``
     - the decoder's statistic pulses against the model
   * - ``dec_throughput``
     - cycles a codeword at 10 iterations with early termination off, back to back, against 6,547

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``regs_reset_values``, ``regs_rw_fields``
     - reset values, every field with random strobes, reserved bits
   * - ``regs_access_errors``, ``regs_busy_errors``
     - every PSLVERR case, locked registers while busy
   * - ``regs_matrix_load``, ``regs_matrix_errors``
     - matrix load, readback and commit, each check error code
   * - ``regs_dr7``
     - a matrix write with a job queued and a submit between a matrix write and its commit (DR7)
   * - ``regs_cpl_full``, ``regs_pop_push``
     - queue levels, full and empty queues, pops around completions
   * - ``regs_stats_irq``
     - statistics, ``STAT_CLEAR``, interrupt status, enable and level
   * - ``regs_reset``, ``regs_random``
     - reset with registers written and an access in the first cycle after it, random register traffic
   * - ``flow_hard``, ``flow_random``, ``flow_stress``
     - hard and mixed jobs end to end with every slot busy, random sense latency and output backpressure
   * - ``flow_escalate``
     - escalation through 2-bit and 3-bit soft reads, uncorrectable jobs, per-step iteration limits
   * - ``flow_erased``
     - erased pages and a page just above the threshold
   * - ``flow_sense_errors``
     - truncation mid-codeword, overrun and wrong identifiers
   * - ``flow_timeout``
     - a timeout followed by the late packet and then the new request's packet (DR6)
   * - ``flow_mask_start``
     - a job that starts at the mask step in a slot just freed by another codeword (DR3, R2)
   * - ``flow_cpl_full``
     - more than 16 jobs finish while firmware does not pop
   * - ``flow_same_codeword``
     - two jobs on one codeword
   * - ``flow_reset_idle``, ``flow_reset_traffic``
     - reset alone, reset in mid-traffic, accesses in the first cycle after reset, an old packet during the flush window (R1)
   * - ``flow_random_init``
     - ``flow_random`` from a random initial state
   * - ``flow_generation_wrap``
     - generation numbers wrapping from 63 to 0
   * - ``flow_gaussian``
     - jobs on the Gaussian channel model with stuck cells, including stuck values that match the data
   * - ``throughput_top``
     - back-to-back hard jobs at 10 iterations with early termination off, cycles a codeword against 6,547
   * - ``flow_timeout_edges``
     - gaps of exactly ``SENSE_TIMEOUT`` - 1, ``SENSE_TIMEOUT`` and ``SENSE_TIMEOUT`` + 1 idle cycles before the first beat and in mid-packet
   * - ``flow_hazard_top``
     - the reordered schedules of ``dec_hazard`` and ``dec_shapes`` at the top level, ``STALL_CYCLES`` exact for frames that run alone and bounded below back to back
   * - ``flow_stats_saturate``
     - every statistic preloaded three counts under 2^32-1, then more events than that, and ``STAT_CLEAR`` of saturated counters
   * - ``flow_order_contested``
     - the output sink holds its first beat while every slot finishes, so that slots queue for the formatter, with status-only jobs mixed in
   * - ``regs_meet_take_submit``
     - ``JOB_SUBMIT`` swept across the first take after the flush, with 15 and 16 jobs queued
   * - ``regs_meet_push_pop``
     - ``CPL_POP`` swept across a completion push, with one entry queued and with none
   * - ``regs_meet_stat_clear``
     - ``STAT_CLEAR`` swept across the ``JOBS_DONE`` event
   * - ``regs_meet_irq_clear``
     - the W1C clear of ``SENSE_ERROR`` swept across the end of a truncated read
   * - ``regs_meet_locked_idle``
     - a locked write swept across the end of ``STATUS.BUSY``, and a locked write right after a submit

Invariants checked in every top-level test: declared success implies the output equals the transmitted information block and the model's X has zero syndrome, no job is lost or completed twice, every packet has the right length, identifier and status beat, the completion entry equals the status beat, and the DRAM port stays idle.

Two more checks run in every top-level test.

- An order monitor watches the scheduler's links to the receiver, the decoder and the formatter inside the block. Ready slots must reach the decoder in the order they became ready (a tie of one cycle in any order), and the formatter must serve slots in the order they asked, lowest slot first within a cycle. The CRC check and the data packet are two requests. No request may be left unserved at the end of a test. The monitor follows the scheduler's defect lookups, so a slot after a failed 3-bit decode becomes ready when its live lookup answers MASK_BUILT, and a mask-start read becomes ready once its read has ended and its result has arrived. The end of each test prints how many dispatches and commands were served while another slot waited, because only those test the order.
- Statistics are compared exactly whenever the block is idle. In the job-flow tests they are also read after every finished job, and each must then lie between the model's count at the newest moment whose jobs in flight have all finished and the model's count now. ``STALL_CYCLES`` is predicted per frame from the hazard timing of the specification. A frame that starts with the decoder idle for 200 cycles runs alone and its prediction is exact. Other frames only give a lower bound.

The meeting tests first sweep a register read across the event to place it in a cycle, then sweep the transfer under test and judge it against that cycle. Each asserts that at least one run met the event in its own cycle. Both sweeps name a transfer by its setup cycle, in which the block judges it. ``STAT_CLEAR`` and the W1C clear act at the end of their transfer, so those two are named by its last cycle.

Deliberate test bugs
--------------------

Each fault below was applied to a copy of the tree and never kept. The check that caught it is given.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Fault applied to the copy
     - Test
     - Caught by
   * - the APB master no longer gives up a transfer held in reset for a transfer at release
     - ``flow_reset_idle``
     - the check that the transfer at release has its setup phase in the first cycle after reset, and the master's report of a bus still held then
   * - the block's sense timeout one cycle longer than the value the model holds
     - ``flow_timeout_edges``
     - a mid-packet gap of exactly ``SENSE_TIMEOUT`` cycles delivered instead of timed out (model and status beat mismatch, statistics with jobs in flight)
   * - the order monitor expecting the newest waiting slot first, as if the scheduler served the oldest out of turn
     - ``flow_stress``, ``flow_order_contested``
     - the formatter order check, once in ``flow_stress`` and in every round of ``flow_order_contested`` (the decoder order check did not fire, see the known issues)
   * - one spurious count added to ``STALL_CYCLES`` in the third frame
     - ``flow_hazard_top``
     - the exact ``STALL_CYCLES`` comparison at the next idle check
   * - ``DECODES`` counted again at every dispatch
     - ``flow_hard``
     - the statistics read after the first finished job, with jobs still in flight
   * - ``JOBS_DONE`` wrapping past 2^32-1 instead of saturating
     - ``flow_stats_saturate``
     - the saturation readback
   * - the meeting cycle placed one cycle late, so that the transfer in the event's own cycle is judged as one after it
     - ``regs_meet_irq_clear``, ``regs_meet_stat_clear``
     - the outcome of the clear that met the event
   * - ``JOB_SUBMIT`` judged on a registered copy of the job queue's full flag, one cycle older than the level that ``STATUS`` shows
     - ``regs_meet_take_submit``
     - the submit whose setup cycle follows the take, refused
   * - the M021 proof depth back at 2, which leaves its control undecided
     - ``make mutants-equiv``
     - the script, which now fails on a control without a counterexample

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Measured by
   * - 300 MB/s at 10 iterations
     - ``dec_throughput`` and ``throughput_top`` (in ``make test``)
   * - FER at most 1.5 times floating-point BP
     - ``make fer``
   * - mask-assisted FER
     - not measurable until the defect-map cache and learner exist
   * - a defect-map hit adds no cycle
     - not measurable until the defect-map cache exists

Planned for the defect map
--------------------------

These tests are specified now and are written with the units:

- two jobs on one codeword with the learner's commit and a mask expansion overlapping, with a checker that every expanded mask is ascending and complete (DR4)
- the learner with stuck cells in block columns 128 to 143 at a high error rate, and an entry at capacity (DR5)
- a truncated job with a slow DRAM fill, followed by a mask-step job in the same slot (DR8)
- a sweep of the table size with every AXI address checked against the model (DR11)
- a prefetch that misses in the set of the learner's line while the learner builds its entry (R3)
- a corrupted DRAM entry, an AXI error response, and a stuck cell whose stuck value matches the written data
