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
   * - ``tb_cache``
     - ``bs_defect_cache`` alone, with a scheduler and learner driver, an M-plane sink and an AXI4 DRAM slave (random latency, backpressure on all five channels, interleaved read data, error responses, a memory image). Expected results come from a transaction model of the entry format (``dv/tb_cache/tb_cache_pkg.sv``): entry encode, CRC-16 in software, lookup outcome and expected M plane.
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

Invariants checked in every top-level test: declared success implies the output equals the transmitted information block and the model's X has zero syndrome, no job is lost or completed twice, every packet has the right length, identifier and status beat, the completion entry equals the status beat, and the DRAM port stays idle.

Defect-map cache tests
----------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``cache_hit``, ``cache_miss``
     - entries read once and then hit, a cleared table, an invalid header, another key, no promoted slot, thresholds 0 and 15
   * - ``cache_pending``
     - lookups behind a prefetch of the same entry, two lookups of one entry on one DRAM read
   * - ``cache_inflight``
     - eight reads in flight with interleaved data, a lookup waiting for a register and a prefetch dropped
   * - ``cache_pinned``
     - every way of a set pinned by fills (prefetch dropped, lookup waits), then LRU replacement order
   * - ``cache_corrupt``, ``cache_error``
     - a flipped bit in each of the 17 beats, bad count, positions out of order or out of range, next column out of range, an error response on each beat, all counted in ``DEFECT_BAD`` and read again later
   * - ``cache_full64``
     - 64-slot entries with shared columns and both ends of the codeword
   * - ``cache_stale``
     - ``slot_live`` dropped mid-expansion, during the lookup's own fill and while it waits on a prefetch's fill, each with no M-plane word and no result afterwards
   * - ``cache_sizes``
     - table sizes 0 to 22 with a base that wraps, every AR address checked
   * - ``cache_learn``, ``cache_race``
     - learner lookup, commit, abandon and write error, lookups that join a write-back (answered with the new entry, or read again after an error response), a commit behind the expander and behind a waiting lookup, prefetches racing the learner's line in its set
   * - ``cache_wb_error``
     - two lookups join a write-back answered with an error while eight prefetches hold every register. The response waits with ``m_axi_bready`` low until a register is free, and one re-read then serves both lookups with the old entry and counts once in ``DEFECT_MISSES``
   * - ``cache_wb_pinned``
     - a lookup joins a write-back answered OKAY while a hit keeps the expander busy, then a miss into the same set finds the written-back line oldest and must take another way, and the joined lookup gets the new entry's M plane
   * - ``cache_reset``
     - reset with reads and a write in flight, stray R and B after it, a lookup in the first cycle after reset
   * - ``cache_random``
     - a random mix of lookups, prefetches and learner transactions with corrupt entries and error responses, on fixed seeds and from a random start state

Every test also checks the statistic pulses against the DRAM reads, and the bound checker watches the AXI handshakes, the line and register invariants, the owners of write-backs and every M-plane write.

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
