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
   * - ``tb_learner``
     - ``bs_stuck_learner`` alone, with a cache model that answers every outcome with random delays and write errors, and a slot buffer model with the two-cycle read latency. A reference model (``dv/tb_learner/tb_learner_model_pkg.sv``) predicts every committed entry beat for beat, or the abandon, and the testbench checks the learned flag and the statistic pulses of every job.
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

Learner tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``learn_unit_promote``
     - stuck cells that err in the same direction job after job, counted up to promotion
   * - ``learn_unit_match_data``
     - stuck cells whose value matches the decoded data, never counted, with promoted and unpromoted slots
   * - ``learn_unit_opposite``
     - errors against the stored stuck value, and a count saturated at 15
   * - ``learn_unit_ageing``
     - ageing without evidence, drops at the age limit, promoted slots left alone, age 15 and the scan column wrap from 143
   * - ``learn_unit_capacity``
     - a full entry with more evidence than room, the survivors and the overflow count, its saturation, promotion thresholds of 0 and 1, equal ranks on both sides of the scan wrap
   * - ``learn_unit_high_columns``
     - stuck cells in block columns 128 to 143 at a high error rate over 60 jobs with a rotating scan column (DR5)
   * - ``learn_unit_absent``
     - absent entries with and without evidence, an entry held by another key
   * - ``learn_unit_bad``
     - bad answers and present answers with a header out of range, both abandoned
   * - ``learn_unit_write_error``
     - an error response, then an OKAY one, with the learned flag and both statistics
   * - ``learn_unit_reliability``
     - hard, 2-bit and 3-bit latest reads with every reliability threshold and random tables, the soft planes a read did not write returned unknown
   * - ``learn_unit_reset``
     - reset at six points of a job before its commit, then jobs that must match the model
   * - ``learn_unit_random``, ``learn_unit_random_init``
     - random entries, planes, outcomes, delays and settings on fixed seeds, once from a random initial state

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

Invariants checked in every top-level test: declared success implies the output equals the transmitted information block and the model's X has zero syndrome, no job is lost or completed twice, every packet has the right length, identifier and status beat, the completion entry equals the status beat, and the DRAM port stays idle.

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
