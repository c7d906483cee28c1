Test plan
=========

Every test is self-checking and runs in the simulator and in Verilator on a fixed seed, from ``dv/tests.list`` through ``make test``. Expected values come from reference models written from the specification and the interface note by engineers who did not read the RTL. Bound checkers in ``rtl/checkers`` carry the assertions on handshakes, queues and invariants and are on in every run.

A checker rule that spans cycles starts no attempt on an edge at which the sampled ``rst_n`` is low, and a reset that falls inside it either disables it or excuses it. Disable iff alone does not give this in the simulator, which evaluates it on the current ``rst_n``, so the last edge of a reset released in the same time step could start an attempt on values from before the reset. Verilator evaluates it on the sampled value. To show the difference we planted a one-cycle reset at a chosen cycle in copies of ``tb_cache`` and ``tb_decoder`` and ran them in the simulator. The earlier forms of ``rebuild_kept`` (cache checker) and ``limit_pass_done`` (decoder checker) fired after that reset and the present forms did not. The present forms still fired on a fault planted in a copy of the unit, a rebuild line dropped during its commit and a decoder done one cycle late.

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
   * - ``tb_learner``
     - ``bs_stuck_learner`` alone, with a cache model that answers every outcome with random delays and write errors, and a slot buffer model with the two-cycle read latency. A reference model (``dv/tb_learner/tb_learner_model_pkg.sv``) predicts every committed entry beat for beat, or the abandon, and the testbench checks the learned flag and the statistic pulses of every job.
   * - ``tb_gate_reset``
     - the synthesized netlist of ``bs_ldpc_top`` at Z = 16 from unknown state, with every input idle: each valid, ready, irq, pready and pslverr output must be 0 or 1 from the last reset cycle on, for 256 cycles (``make gate-sim``)
   * - ``tb_top``
     - ``bs_ldpc_top`` through its flat ports, with an APB master, a flash channel controller model (Gaussian threshold-voltage model with stuck cells, faults on request), an output sink with random backpressure and an AXI4 slave that can also hold the last beat of a chosen entry's read or every write response until the test releases it. The block reference model (``dv/model/bs_ref_model_pkg.sv``) predicts every job's completion and output packet, and the register model (``dv/model/bs_ref_regs_pkg.sv``) every APB response. The testbench keeps the decoder's X writes per slot and checks the syndrome of the word at every successful decode under the loaded matrix, and every job that completes OK must have had that check.

``make gate-sim`` also runs the ``smoke`` test of ``tb_top`` on the synthesized netlist at Z = 16.
The netlist has no inner links, so under ``BS_GATE_LEVEL`` the order monitor sees them idle and
checks nothing, the meeting tests that probe inside the block are left out, and no bound checker is
bound. The block reference model still checks every completion and output packet.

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
     - a flip in the layer pass after the ending pass (DR2), on four frames of the team's base matrix with every shift zero (``dv/tests/cases/flip_frames.hex``, written by ``dv/fer/flip_frames.py``), each run once with a frame waiting behind it and once alone. The model must show the flip, and X must equal the model's word at the ending pass.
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
     - all-erased input, the all-ones word, maximum-magnitude tables, table entries of -8
   * - ``dec_statistics``
     - the decoder's statistic pulses against the model
   * - ``dec_throughput``
     - cycles a codeword at 10 iterations with early termination off, back to back, against 6,547
   * - ``dec_miscorrection``
     - three frames of the FER study (``dv/tests/cases/miscorrection_frames.hex``, written by ``dv/fer/study.py --cases``) that check-node magnitudes of 15 ended with success on the complement of the word sent, each of which must decode to the word sent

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
   * - ``learn_unit_rebuild``
     - a corrupt answer fetched again: corrupt twice rebuilds from this job alone (with evidence, with none, with more than 64 positions, with a write error), corrupt then present or absent updates or abandons as usual, corrupt then an error abandons. Each lookup's second-fetch mark and the ``DEFECT_REBUILDS`` pulse are checked
   * - ``learn_unit_write_error``
     - an error response, then an OKAY one, with the learned flag and both statistics
   * - ``learn_unit_reliability``
     - hard, 2-bit and 3-bit latest reads with every reliability threshold and random tables, the soft planes a read did not write returned unknown
   * - ``learn_unit_reset``
     - reset at six points of a job before its commit, then jobs that must match the model
   * - ``learn_unit_random``, ``learn_unit_random_init``
     - random entries, planes, outcomes (corrupt once or twice among them), delays and settings on fixed seeds, once from a random initial state
   * - ``learn_unit_*_z16``, ``learn_unit_*_z32``
     - promotion, ageing, capacity, high columns, reliability and random runs with the learner built at Z = 16 and Z = 32, whose fixed cases keep their column and take their lane modulo Z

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
   * - ``regs_reset_cut``
     - a one-cycle reset in the setup phase, decode cycle, wait cycles and last cycle of a write, a read, a ``JOB_SUBMIT`` and a matrix window read, and a read and a write in the first cycle after reset. Each must end two cycles after the first cycle after reset, five for the window read, judged on the state after reset, with ``pready``, ``irq`` and ``sense_flush_req`` low in the reset cycle and ``sense_flush_req`` high in the first cycle after it
   * - ``regs_write_effect``
     - ``irq`` sampled in the last cycle of an ``IRQ_ENABLE`` write and of a W1C clear and in the cycle after it, and a ``MATRIX_STATUS`` read right behind a ``MATRIX_COMMIT``, after a failed and after a passing check, that must find ``CHECKING`` set and ``VALID`` clear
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
   * - ``tid_wrap_late``
     - a hard read of slot 0 times out at a ``SENSE_TIMEOUT`` of 1,500 with its packet held, and 63 jobs through slot 0, each cut short by a one-beat packet, bring the slot's generation round to the timed-out identifier. The held packet then starts in the cycle after the next request of slot 0 is taken, and that request's own packet follows 400 idle cycles after it. The late packet must be dropped and counted once in ``TID_DROPS``, the next request must not carry its identifier, and the next job must end OK in the hard step with every data beat equal to its own word
   * - ``tid_late_random``, ``tid_late_random_s2``
     - 600 hard, 2-bit and 3-bit jobs at a ``SENSE_TIMEOUT`` of 2,000. About one first read in six times out with its packet held until 0 to 200 later requests of its slot have been taken, a quarter of them exactly 64 so that the packet is ready when the generation comes round, and some later reads do the same. The other reads are cut short after 1 to 4 beats, stall under the timeout, come after a stray packet, come late at once or arrive whole, with the latency, gaps and backpressure changed every 40 jobs. Held packets still waiting when the jobs have ended are sent then. ``TID_DROPS`` must equal the packets the flash model sent to be dropped, every scheduler lookup must carry the identifier of its 3-bit request, and in every slot some held packet must outlive 64 later requests of that slot
   * - ``tid_all_owed``
     - 63 reads of slot 0 time out with their packets held, and the slot's next read (generation 0) is cut short. The request of the next job in slot 0 must then wait while six jobs end OK in slots 1 and 2 and four timeouts pass. After one held packet has been sent, the request must carry that packet's generation. Once the other 62 have been sent, the next request of slot 0 must carry the generation after it, and ``TID_DROPS`` must count 63
   * - ``tid_ring_after_all_owed``
     - every generation of slot 0 times out with its packet held, the slot's last one too, at a ``SENSE_TIMEOUT`` of 1,000. In 19 rounds a job waits in slot 0 while a job of slot 1 runs, and the late packet of one generation is released 0 to 126 cycles after the take in steps of 7, one or three generations ahead of the slot's stepping place, just behind it or 20 behind. The request must carry the freed generation, never the slot's last one, and be offered at most 130 cycles after the handshake of the late packet's first beat, the bound of the interface note, and some rounds must find it only on the next trip round the ring. The job of slot 1 must offer its request no more than 2 cycles later than with slot 0 reading, which the test measures first. Each waiting read times out with its packet held again, so every round starts with all 64 generations owed. ``TID_DROPS`` must count all 83 late packets, and once they have been sent the next request must carry the generation after the slot's last
   * - ``tid_expiry_first_beat``
     - at a ``SENSE_TIMEOUT`` of 1,500 the first beat of a hard read of slot 0 is taken from 6 cycles before its timeout cycle to 3 after it, a round each. Then the first beat of a 2-bit read of slot 0 is offered from 7 cycles before that cycle to 1 before, right behind a truncated 2-bit read of slot 1 of 20 beats, whose reads of old H and D the receiver is still retiring, so that it holds the beat back after its handshake, and behind that read and a one-beat truncated 2-bit read of slot 2, so that it also holds the beat at the port. Both kinds of hold must occur. The take of each first beat, the first cycle after its handshake with ``s_sense_tready`` high, is seen at the port. A read whose first beat is taken by its timeout cycle must go on, and any other must time out with its packet late, ``TIMEOUT`` and ``TID_DROPS`` each counting 1. Slot 0 then goes once round the ring, and every generation of the rounds must be issued again, so that none was left owed
   * - ``tid_stepping_other_slot``
     - with slot 0 waiting 300 cycles for its packet, jobs of slots 1 and 2 are submitted three times to measure the cycles from ``JOB_SUBMIT`` to their requests. Then 40 reads of slot 0 time out with their packets held and 24 are cut short, so that the next request of slot 0 steps past 40 owed generations, and later all 64 generations of slot 0 are owed. In both states a job is taken into slot 0 and jobs of slots 1 and 2 are submitted behind it. Their requests must come before slot 0's and no more than 2 cycles later than measured, and while slot 0 waits with all generations owed they must end OK and slot 0 must offer nothing until one late packet has been sent
   * - ``tid_two_timeouts``
     - at a ``SENSE_TIMEOUT`` of 400 the hard packet of slot 0 stops for 800 cycles after its 100th beat, and the flash model takes the request of slot 1 only in the cycle of that beat, so both timers end in one cycle. The packet of slot 1 is held. Both jobs must end TIMEOUT, ``TIMEOUT`` must count 2 and ``TID_DROPS`` 0. Then 64 pairs of jobs take slots 0 and 1 once round the ring, the first of each pair waiting 150 cycles for its one-beat packet so that the second takes slot 1. Slot 0's timed-out generation must be issued again and slot 1's must be skipped, the only skip. Once the held packet has been sent, ``TID_DROPS`` must count 1
   * - ``flow_hazard_top``
     - the reordered schedules of ``dec_hazard`` and ``dec_shapes`` at the top level, ``STALL_CYCLES`` exact for frames that run alone and bounded below back to back
   * - ``flow_stats_saturate``
     - every statistic preloaded three counts under 2^32-1, then jobs one at a time with every kind of event (CRC-32 failures, DRAM read errors, learner commits and write errors among them) on the reordered schedule of ``flow_hazard_top``, all sixteen read after each job against the model, ``DEFECT_HITS`` exactly, and ``STAT_CLEAR`` of saturated counters
   * - ``flow_order_contested``
     - the output sink holds its first beat while every slot finishes, so that slots queue for the formatter, with status-only jobs mixed in
   * - ``flow_order_tie``
     - a MASK_NONE result of one slot and a truncated read end of another ask the formatter in the same cycle, with the lower slot on either side. The result's fill is held at its last beat and released across the truncation, which follows a planned gap, and a first trial measures the offset that makes the two meet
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
   * - ``meet_idle_matrix``
     - a matrix window write and ``MATRIX_COMMIT`` swept across the cycle in which the last job leaves its slot, placed by the handshake of its held status beat, then a ``JOB_SUBMIT`` that is refused when the write or commit was taken and otherwise decodes on the unchanged matrix
   * - ``meet_idle_locked``
     - a write to each of the 20 locked registers swept across the same cycle, the register read back and a job after it whose outcome shows the value in force
   * - ``meet_submit``
     - each locked register, a matrix window write and ``MATRIX_COMMIT`` back to back with a ``JOB_SUBMIT`` on either side, with no idle cycle and with one, and the submitted job on the configuration the transfer left
   * - ``meet_take``
     - the same transfers swept across the take of a queued job into the slot that a held status beat frees, every one refused
   * - ``meet_check``
     - a ``JOB_SUBMIT`` after a matrix write and before its commit, then ``JOB_SUBMIT``, a matrix window write and ``MATRIX_COMMIT`` swept across the cycle in which a passing check ends, placed from the commit's last cycle
   * - ``meet_push_pop``
     - ``CPL_POP`` swept across a completion push placed by its status beat, with one entry queued and with none, so that the push falls in the pop's last cycle, and ``CPL_LEVEL``, ``CPL_HEAD`` and ``JOBS_DONE`` after each
   * - ``learn_promote``
     - cells stuck against the data, promoted after ``LEARN_CFG.PROMOTE`` retried jobs of one page (at 3 and at 5), and the next read of the page fails its 3-bit decode and decodes masked
   * - ``learn_matching``
     - cells stuck at the written value are never evidence, and slots on them only age, promoted or not
   * - ``learn_opposite``
     - evidence against a slot's stuck value restarts it at count 1, promoted or not, and the scan column wraps from 143 to 0
   * - ``learn_ageing``
     - unpromoted slots without evidence age by one a job and are dropped at ``AGE_LIMIT`` (set to 3), promoted slots stay, and dropped slots do not count as overflow
   * - ``learn_capacity``
     - a full list meets 90 new positions: 64 taken in scan order from the entry's scan column, survivors by promoted, count, age and position, the overflow count saturating
   * - ``learn_parity_columns``
     - more than 64 consistent errors a job, with cells stuck in block columns 128 to 143 that are taken once the scan column reaches them and then promoted (DR5). The errors sit at fixed positions, one a block column, so that every job decodes whatever the simulator's random stream
   * - ``learn_miscorrection``
     - the all-ones codeword read from pages that are not erased decodes with zero syndrome and fails the CRC-32, and nothing is written to the table
   * - ``learn_write_error``
     - a write-back answered with an error: ``LEARN_ERRORS``, ``DEFECT_ERROR``, learned flag clear, and the next run reads the old entry from DRAM again
   * - ``learn_set_race``
     - learning and mask-step jobs on nine keys of one cache set with slow DRAM, so that prefetches fill and evict the set while the learner holds its line (R3, DR4)
   * - ``learn_two_jobs``
     - learning and mask-step jobs on one codeword, whose commits move counts but keep the promoted set, so every mask expansion overlapping a commit must give the same mask (DR4). Three more rounds run commits that promote a whole entry while a slot joined to the same fill must expand the old one, so that a mixed expansion shows as a mask applied
   * - ``learn_wait_same_codeword``
     - two and then three learning jobs on one codeword end their packets while the write response of the first run is held, so that one slot holds the learner and the others wait for it with the same key. Only one run may start, each later run must start from the entry the one before committed, and the third commit promotes the page's stuck cells
   * - ``learn_reset``
     - reset after the packet of a learning job, at its lookup, its write burst and its response, an APB access in the first cycle after reset, and learning on the same codeword afterwards
   * - ``learn_promote_then_mask``
     - the learner promotes 48 stuck cells of a page over three jobs, after which reads of the worn page fail their 3-bit decode and decode with the mask
   * - ``learn_wait_run``
     - two learning jobs of different codewords whose packets both end while DRAM reads are held, so the second waits in its slot while the learner runs for the first. A probe requires such cycles, and both entries must match the model
   * - ``learn_soft3_reads``
     - learning jobs on a noisy page whose latest read is 3-bit, with ``RELIABILITY`` at the strongest table entry and above it
   * - ``learn_*_soft3``
     - the learner tests but ``learn_two_jobs`` and ``learn_miscorrection`` again, with the 2-bit limit at one iteration so that the latest read of every learning job is 3-bit
   * - ``defect_hit``, ``defect_miss``
     - a second job on one codeword hits (exactly one read, three hits), and misses of every lookup outcome: present, absent, another key's entry, no promoted slot
   * - ``defect_wait_fill``
     - two jobs on one codeword and two keys sharing an entry, each pair answered by one slow read
   * - ``defect_eight_reads``
     - prefetches of twelve entries in different sets with DRAM held, so exactly eight reads are open and the rest are dropped
   * - ``defect_pinned_set``
     - four slow fills pin a set, the fifth entry's prefetch is dropped and its lookup waits until a way is free
   * - ``defect_corrupt``
     - an entry with one flipped bit in each of the 17 beats, a bad slot count, slots out of order, a position out of range and a bad scan column, each dropped with ``DEFECT_BAD``, the defect-bad flag and ``DEFECT_ERROR``
   * - ``defect_axi_error``
     - error responses on every beat, the first, the last and a middle beat of a good entry
   * - ``defect_capacity``, ``defect_stuck_match``
     - 64 slots including positions 0 and 36,863, some unpromoted, and stuck values equal to the written data, masked all the same
   * - ``defect_slot_reuse``
     - a job that starts at the mask step in the slot a masked job just left decodes unmasked (DR3)
   * - ``defect_stale_lookup``, ``defect_result_at_end``
     - a lookup that outlives its timed-out job, and results that arrive around the end of their job at a sweep of fill latencies, never reach the slot's next job (DR8)
   * - ``defect_stale_on_port``
     - a lookup held on the scheduler's port by a pinned set while its job's read is cut short, taken only after the slot's next job has its own lookup waiting. The slot must not be live in the cycle after the stale lookup is taken, and every job ends as the model expects (FP1)
   * - ``defect_generation_wrap``
     - a stale lookup still waiting when the slot's generation comes round to its value again
   * - ``defect_shared_commit``
     - two keys of one table entry learned in turn, each commit starting from an empty entry because the other key owns the line, one DRAM read for both keys, and mask jobs of both keys after every commit (DM1)
   * - ``defect_fill_end_lookup``
     - the last beat of a prefetch's fill released at offsets of 0 to 9 cycles after a lookup of the same entry, one DRAM read and a hit at every offset, counts exact (T7)
   * - ``defect_bad_fill_owners``
     - two slots and the learner joined to a fill that ends with SLVERR: both slots get MASK_BAD, the learner abandons, one read and one ``DEFECT_BAD`` (T8)
   * - ``defect_join_writeback``, ``defect_writeback_error_owners``
     - a lookup joins a write-back whose response is held while a hit of another entry is served, then gets the new entry after OKAY, or the old entry from a second read after SLVERR (T9, T10)
   * - ``defect_commit_waits_owner``
     - a slot and the learner joined to one fill whose last beat arrives while a hit keeps the expander busy. The commit promotes every slot, so the slot must show the old entry's mask (T11)
   * - ``defect_writeback_replace``
     - a lookup joined to a write-back answered OKAY while a hit keeps the expander busy and three misses fill the set, after which the owner must get the new entry (T12)
   * - ``defect_lookup_held_line``
     - a job that starts at the mask step is submitted at a sweep of delays after the learner's answer, so that its lookup hits the line the learner holds before the commit. The entry has no promoted slot and the commit promotes them all, so the lookup must decode without the mask and a lookup after the commit with it. At least one lookup must fall between the answer and the first commit beat on the learner's link
   * - ``mask_wait_highest``, ``mask_wait_just_in_time``, ``mask_wait_middle``
     - one slot's lookup waits on a held fill while the other two slots run jobs that start at the mask step, each ended by a one-beat truncated read released at its mask result, so that the slot's next job joins a fresh fill at once. ``mask_wait_highest`` queues 40 such jobs while slot 2 waits, ``mask_wait_just_in_time`` 10 while slot 2 waits and ``mask_wait_middle`` 10 while slot 1 waits. For every lookup that waited on its fill, the waiting slot's and each later one, the wait from the fill's last R beat to the mask result must stay within the specification's bound, and a lower slot must become an owner while the first waiting slot waits. ``mask_wait_just_in_time`` places the end of every later fill 231 cycles after the slot's previous result and fails on a lap that misses that cycle while the first waiting slot waits, or when no lap ends in that time (MW1)
   * - ``defect_table_size``
     - every ``DEFECT_SIZE`` from 0 to 20, two reserved sizes and bases that wrap at 2^40, every read address checked (DR11)
   * - ``defect_reset``
     - reset with fills in flight, their remaining beats and a write response delivered after reset, then changed entries at the same addresses
   * - ``defect_prefetch_no_wait``, ``defect_fill_vs_hits``, ``defect_learner_bad_fill``
     - a prefetch of a filling entry never holds up a hit, fills that end during a run of hits, a learning job whose corrupt entry is rebuilt among misses into its set
   * - ``rebuild_corrupt_entry``, ``rebuild_corrupt_entry_s2``
     - an entry corrupted in DRAM, by a flipped bit of the CRC-16, of the overflow count or of a slot beat, or by a failed form check (slot count, order, range, scan column), is rebuilt by a learning job on its codeword. The learner joins the prefetch's fill in odd rounds and reads the entry itself in even ones (two or three reads). ``DEFECT_REBUILDS`` must count each rebuild, and the entry in DRAM must be valid with a good CRC-16, the job's key, next scan column 1, overflow 0 and only the job's slots at count 1 and age 0. A later mask step must hit the rebuilt line and decode with its mask. A last round whose job gives no evidence must write an entry with no slot
   * - ``rebuild_bad_beat_no_rebuild``, ``rebuild_bad_beat_no_rebuild_s2``
     - one flipped bit or one SLVERR beat on a fill of a good entry, at a chosen beat, on the fill the learner joined and on the fill a mask lookup joined. Nothing is rebuilt. ``DEFECT_BAD`` must count exactly the one fill. After a flipped bit the learner's second read passes and it updates the entry, every slot counted once more, after SLVERR it abandons and DRAM holds the entry as placed, and a mask lookup that joined the fill gets MASK_BAD. A later mask step must decode with the entry's mask. Then SLVERR on the second fetch of a corrupt entry abandons the run with DRAM untouched, and the next learning job rebuilds it
   * - ``rebuild_wrong_key``
     - a corrupt entry whose key field is flipped as well, and the corrupt entry of another key that shares the address (``DEFECT_SIZE`` 4). Either is rebuilt for the learning job's key, a mask step of that key then decodes with the mask, and one of the other key finds no entry
   * - ``rebuild_meets_lookup_prefetch``
     - mask jobs, each with its prefetch and lookup, meet a rebuild from other slots: one while the learner's second fetch is held at its last beat, which must get MASK_BAD, or one just after that fetch has ended and before the commit, and one while the rebuilt entry's write response is held, which must wait and get the rebuilt entry. No read of the address may be issued meanwhile, so exactly two reads are seen. The last round answers the write with SLVERR, so both lookups must read the entry again and get MASK_BAD, and the next learning job rebuilds it again. The cache checker's ``line_unique`` assertion must stay quiet
   * - ``defect_hit_no_cycle``
     - with early termination off, a masked decode on a hit takes as many cycles from the last sense beat to the first output beat as the unmasked decode of the same planes
   * - ``defect_random``
     - good, corrupted, erroring and absent entries among ordinary jobs with sense faults and backpressure on every port, three seeds
   * - ``flow_step_faults``
     - a truncated, an overrun and a timed-out read at each step, the mask step as the first, and an all-ones read at the 2-bit and 3-bit steps, whose CRC-32 fails there and again in the masked decode
   * - ``defect_bad_after_pass``
     - a corrupted entry answered at a sweep of fill latencies around a 3-bit decode that passes, on both sides of the status beat
   * - ``stress_mix``, ``stress_mix_s2``
     - what a controller does at once, in three phases of random traffic between changes of the locked registers (iteration limits, offset, early termination, learner settings, erased threshold, timeout, reset or random LLR tables). Jobs of every page type run from any first to any last step, with and without learning, on eleven codewords whose entries fill two cache sets past their four ways, two of the keys sharing one entry. The entries are promoted, partly promoted, absent, corrupted in DRAM, answered with SLVERR on reads or answered with SLVERR on writes, and every page has stuck cells. Erased pages, sense faults, backpressure on every port and a completion queue left full for a while come with them. Alongside, DRAM reads are held for 1,000 to 10,000 cycles and released, and a flipped bit or SLVERR is placed on one beat of the first fill of an entry no read has touched, its last beat held until the job's lookup or the learner has joined it. Registers and statistics are read every 300 to 3,000 cycles and checked against the model's registers and its bounds. Every job must complete once with the model's completion and data, every entry in DRAM must end as the model's table, the block must go idle with the statistics matching, and each run must see a masked decode, a learner write-back, two fault episodes and a hold. The model decides a lookup on the table as it stands at the request, so a job whose lookup could meet another job's learner write of the same entry, or whose learner write could meet another job's lookup, is sent without its lookup and learn enable
   * - ``stress_reset``, ``stress_reset_s2``
     - the traffic of ``stress_mix`` cut by two resets, one at a random point and one while a learner write-back is on the DRAM port when one comes within 200,000 cycles, with old sense packets and the rest of abandoned DRAM reads delivered after it. After each reset the table settings are loaded again, some entries are corrupted in DRAM, which no cached line can then hide, and the traffic goes on with the same codewords
   * - ``stress_learn``, ``stress_learn_s2``
     - the traffic of ``stress_mix`` with more than half of the jobs learning, so that learning jobs of one codeword can be in flight together and meet mask jobs on the other entries of the two sets

Reduced-size builds
~~~~~~~~~~~~~~~~~~~

Layout and formal run the block at Z = 16, so the top-level testbench also builds at that size (``dv/tb_top/tb_top_z16.f``). It then loads the Z = 16 matrix image of ``dv/tests/cases`` and reads the pool ``build/code/pool_z16.hex``, which ``make test`` encodes from it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``smoke``, ``smoke_z16``
     - a hard job, a 3-bit job, and the mask step on a defect-map miss and then on a hit, at Z = 256 and at Z = 16, short enough to run on a synthesized netlist
   * - ``learn_promote_z16``
     - the learner counts stuck cells up to promotion at Z = 16, and the next read decodes only with the mask
   * - ``tid_wrap_late_z16``
     - ``tid_wrap_late`` at Z = 16, where the next job sends 16 data beats

The other top-level tests run at Z = 256 only, because their error rates and stuck-cell counts are set for the full-size code. At Z = 16 ``flow_escalate`` finds too few jobs that need the 3-bit step, and the first job of ``learn_capacity`` is uncorrectable.

Every entry the block writes to DRAM is compared field by field, CRC-16 included, with the learner model (``dv/model/bs_ref_learner_pkg.sv``), which also predicts the learned flag, ``LEARN_COMMITS`` and ``LEARN_ERRORS`` and keeps the model's copy of the table that later mask steps use. Random flow tests submit jobs with random learn enables, so they check the learner too.

Invariants checked in every top-level test: declared success implies the output equals the transmitted information block and the model's X has zero syndrome, no job is lost or completed twice, every packet has the right length, identifier and status beat, and the completion entry equals the status beat but for the learned flag, which is known only after the learner has run. The DRAM slave checks the master's side of the AXI4 protocol on every cycle (burst shape, strobes, IDs, one write at a time, stable payloads), and every read address must be the entry address of a job submitted since the table settings last changed. ``DEFECT_MISSES`` must equal the reads seen, ``DEFECT_BAD`` the fills that were dropped, and ``DEFECT_HITS`` plus ``DEFECT_MISSES`` must lie between the lookups whose job waited for the result and all lookups with every prefetch and one more read for every failed write-back, the learner's second lookups of a corrupt entry counted with the lookups, because hits depend on cache timing, the cache drops the lookups of jobs that have left their slot, and a failed write-back with joined owners reads its entry again.

The block reference model also checks the generation of every sense request. A generation is owed from the timeout of a read whose packet had not started up to the cycle after the handshake of that packet's first beat. No request may carry a generation that was owed in any cycle it was offered, and a request steps its slot's generation by one, past owed generations only. A skipped generation must have been owed at some time since the slot's last request, because the block may choose the generation before it loads the request.

The flash model plans the outcome of a read at its request. For a read whose first beat comes near its timeout or may be held back by the block, it decides in the read's timeout cycle instead, ``SENSE_TIMEOUT`` cycles after the cycle that follows the request. The read goes on when its first beat has been taken by then, in the first cycle after the beat's handshake with ``s_sense_tready`` high. Otherwise it times out, and its packet is dropped as a late packet and counted once in ``TID_DROPS``.

Two more checks run in every top-level test.

- An order monitor watches the scheduler's links to the receiver, the decoder and the formatter inside the block. Ready slots must reach the decoder in the order they became ready (a tie of one cycle in any order), and the formatter must serve slots in the order they asked, lowest slot first within a cycle. The CRC check and the data packet are two requests. No request may be left unserved at the end of a test. The monitor follows the scheduler's defect lookups, so a slot after a failed 3-bit decode becomes ready when its live lookup answers MASK_BUILT, and a mask-start read becomes ready once its read has ended and its result has arrived. The end of each test prints how many dispatches and commands were served while another slot waited, and how many formatter requests came in the same cycle as another, because only those test the order. The monitor also checks the learner's place in the completion order: entries are pushed in the order the output packets ended, and the entry of a job whose learner writes its entry is pushed only after the write response. The scheduler's bound checker asserts the same order on the slot table in every build that contains the scheduler.
- Statistics are compared exactly whenever the block is idle. In the job-flow tests they are also read after every finished job, and each must then lie between the model's count at the newest moment whose jobs in flight have all finished and the model's count now. ``STALL_CYCLES`` is predicted per frame from the hazard timing of the specification. A frame that starts with the decoder idle for 200 cycles runs alone and its prediction is exact. Other frames only give a lower bound.

The meeting tests first sweep a register read across the event to place it in a cycle, then sweep the transfer under test and judge it against that cycle. Each asserts that at least one run met the event in its own cycle. Both sweeps name a transfer by its decode cycle, the cycle after its setup phase, in which the block judges it. Where the event is a handshake of the job or completion queue, the last read to show the old level must be judged in the handshake's own cycle. ``STAT_CLEAR`` and the W1C clear act at the end of their transfer, so those two are named by its last cycle.

Register header
---------------

``make lint`` holds the firmware's header ``sw/bs_ldpc_regs.h`` to the interface note with ``dv/regs_header.py`` (step ``lint-regs``), which needs no simulator. From the register map and the tables of jobs, completion entries, statistics and matrix checks it compares with the header every register's offset and strides, access and lock, the position and width of every field, the reset value of every writable register and of ``ID`` and ``VERSION``, the statistic numbers, the status and matrix error codes, and the ranges of ``DEFECT_SIZE``, the statistics and the matrix window. Against the register model of the testbenches it compares the offsets, the access and lock of each register, the field masks and reset values of the writable registers, the ``STATUS`` and ``IRQ_STATUS`` bits, ``ID``, ``VERSION`` and the statistic numbers of ``bs_pkg``. A header macro that is neither compared nor on the script's list of helpers fails the check, so that a new field cannot pass unread. ``regs_reset_values`` reads ``VERSION`` over APB and expects 0x00010000, version 1.0.

Coverage
--------

Coverage is collected from the Verilator half of ``make test``, so the suite runs once. Every Verilator test build is instrumented for line, branch and user coverage (``--coverage-line --coverage-user``) and each run writes its own data file into ``build/test/coverage``. A run of the whole list starts that folder afresh, and a run with ``ONLY`` replaces the files of the tests it runs. ``make coverage`` then merges the files with ``verilator_coverage`` and checks three things:

- the line and the branch figure of the RTL, counted over ``rtl/`` without the checkers, must each reach 90%,
- every line and arm in the exclusion file ``dv/coverage_exclusions.txt`` must still exist, and each has its reason there,
- every cover point in the table below must be hit at least once.

It prints the figures of every RTL file and of every cover point, and fails when a check fails or when there is no data at all. It also fails when a test of the list left no data file, when a file of the shipped build that holds a module has no point in the data, and on a line of the data that it cannot parse, because each of these would otherwise shrink the count without a trace. A test that the list marks as a known failure in Verilator (``xfail`` or ``xfail=verilator``) is the exception. A failing Verilator run stops before it writes its data, and such a test stays in the list as a known issue, so it is named in the output as a known failure without data and does not fail the check. The simulator runs count no coverage. Testbenches, models and the bound checkers are not counted, and the SRAM macro models are excluded because layout replaces them. The top's own file (``bs_ldpc_top.sv``) holds only continuous assignments and instances, on which Verilator places no point, so it is listed in the exclusion file and not expected in the data.

The instrumentation adds about 15% to the CPU time of a Verilator build (``tb_decoder``, 114.6 s without and 132.1 s with it, at three build jobs), and no run-time cost we could measure (``dec_throughput``, 10.9 s to 11.9 s of CPU time either way). ``make coverage`` itself takes about a second.

``make coverage`` runs in CI right after ``make test``, so every CI run must hit every cover point of the table below and hold both figures at 90%. A clean-clone run of ``.ci/run`` gave 100.0% of lines (1,456 of 1,456) and 99.7% of branches (1,155 of 1,159) over the RTL, with all 60 cover points of the table as it then stood hit. The nine rebuild points were added after that run. The branches not taken are an ``else`` of the register file's write decode, a condition of the matrix check's scan and one of the receiver's. The 22 lines of the constant functions that build the CRC-32 update matrices run only during elaboration, so they are in the exclusion file.

Cover points
------------

The cover points are cover properties in ``dv/cover``, bound into the units next to their checkers and built into every testbench that contains the unit. Verilator counts each one in its data file. A covergroup would not serve, because Verilator's ``get_coverage()`` returns 0.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Hit when
   * - ``bs_job_scheduler_cover.hard_read_error``
     - a read of the hard step ends truncated, overrun or timed out
   * - ``bs_job_scheduler_cover.hard_erased``
     - the first read of a job is taken as an erased page
   * - ``bs_job_scheduler_cover.hard_uncorrectable``
     - the hard decode fails
   * - ``bs_job_scheduler_cover.hard_crc_failed``
     - the hard decode passes and its CRC-32 check fails
   * - ``bs_job_scheduler_cover.hard_corrected``
     - the hard decode passes its CRC-32 check
   * - ``bs_job_scheduler_cover.soft2_read_error``
     - a read of the 2-bit step ends in an error
   * - ``bs_job_scheduler_cover.soft2_uncorrectable``
     - the 2-bit decode fails
   * - ``bs_job_scheduler_cover.soft2_crc_failed``
     - the 2-bit decode passes and its CRC-32 check fails
   * - ``bs_job_scheduler_cover.soft2_corrected``
     - the 2-bit decode passes its CRC-32 check
   * - ``bs_job_scheduler_cover.soft3_read_error``
     - a read of the 3-bit step ends in an error
   * - ``bs_job_scheduler_cover.soft3_uncorrectable``
     - the 3-bit decode fails
   * - ``bs_job_scheduler_cover.soft3_crc_failed``
     - the 3-bit decode passes and its CRC-32 check fails
   * - ``bs_job_scheduler_cover.soft3_corrected``
     - the 3-bit decode passes its CRC-32 check
   * - ``bs_job_scheduler_cover.mask_read_error``
     - the read of a job that starts at the mask step ends in an error
   * - ``bs_job_scheduler_cover.mask_none``
     - a live lookup of the mask step answers MASK_NONE
   * - ``bs_job_scheduler_cover.mask_bad``
     - a live lookup of the mask step answers MASK_BAD
   * - ``bs_job_scheduler_cover.mask_uncorrectable``
     - the masked decode fails
   * - ``bs_job_scheduler_cover.mask_crc_failed``
     - the masked decode passes and its CRC-32 check fails
   * - ``bs_job_scheduler_cover.mask_corrected``
     - the masked decode passes its CRC-32 check
   * - ``bs_job_scheduler_cover.meet_same_codeword``
     - two jobs on one codeword in slots at once
   * - ``bs_job_scheduler_cover.meet_same_tag``
     - two jobs with one tag in slots at once
   * - ``bs_job_scheduler_cover.meet_learn_same_codeword``
     - two learning jobs on one codeword wait for or hold the learner
   * - ``bs_job_scheduler_cover.meet_mask_bad_after_pass``
     - MASK_BAD for a live lookup whose job passed its 3-bit decode
   * - ``bs_job_scheduler_cover.generation_skipped``
     - a slot waiting to send a request steps past a generation whose packet is still owed
   * - ``bs_apb_regs_cover.meet_submit_full``
     - ``JOB_SUBMIT`` with the job queue full
   * - ``bs_apb_regs_cover.meet_pop_empty``
     - ``CPL_POP`` with the completion queue empty
   * - ``bs_apb_regs_cover.meet_push_at_pop``
     - a completion pushed in the cycle a ``CPL_POP`` takes effect
   * - ``bs_apb_regs_cover.meet_take_at_submit``
     - a job taken from the queue in the decode cycle of a ``JOB_SUBMIT``
   * - ``bs_apb_regs_cover.meet_matrix_write_busy``
     - a matrix window write while busy
   * - ``bs_apb_regs_cover.meet_matrix_commit_busy``
     - ``MATRIX_COMMIT`` while busy
   * - ``bs_apb_regs_cover.meet_submit_matrix_invalid``
     - ``JOB_SUBMIT`` while the matrix is not valid
   * - ``bs_apb_regs_cover.meet_locked_busy``
     - a write to a locked register while busy
   * - ``bs_apb_regs_cover.request_after_response``
     - a setup phase in the cycle after the end of the previous transfer
   * - ``bs_sense_rx_cover.rx_truncated``
     - a read ends truncated
   * - ``bs_sense_rx_cover.rx_overrun``
     - a read ends overrun
   * - ``bs_sense_rx_cover.rx_timeout``
     - a read times out
   * - ``bs_sense_rx_cover.rx_tid_drop``
     - a packet whose identifier matches no outstanding read is dropped
   * - ``bs_sense_rx_cover.meet_late_packet``
     - the dropped packet carries the identifier of a read that timed out
   * - ``bs_sense_rx_cover.late_packet_clears_owed``
     - the first beat of a late packet clears its owed identifier
   * - ``bs_ldpc_top_cover.meet_beat_in_flush``
     - a sense beat taken before the reset flush has ended
   * - ``bs_dec_term_cover.term_early``
     - a frame ends early on a zero syndrome
   * - ``bs_dec_term_cover.term_limit_success``
     - a frame ends at its iteration limit with a zero syndrome
   * - ``bs_dec_term_cover.term_limit_failure``
     - a frame ends at its iteration limit without one
   * - ``bs_defect_tags_cover.lookup_hit``
     - a lookup finds its line valid and starts the expander or answer stream
   * - ``bs_defect_tags_cover.lookup_miss``
     - a lookup allocates a line and a miss-status register
   * - ``bs_defect_tags_cover.lookup_join_fill``
     - a lookup joins the fill of its line
   * - ``bs_defect_tags_cover.lookup_join_write_back``
     - a lookup joins the learner's write-back of its line
   * - ``bs_defect_tags_cover.lookup_bad_entry``
     - a fill ends with the entry dropped by its checks or an error
   * - ``bs_defect_tags_cover.lookup_stale``
     - a lookup reaches the tag stage after its job left the slot
   * - ``bs_defect_tags_cover.mshr_all_busy``
     - all eight miss-status registers busy
   * - ``bs_defect_tags_cover.set_all_pinned``
     - a lookup meets a set with every way pinned
   * - ``bs_defect_tags_cover.meet_two_lookups_one_fill``
     - two lookups wait on one fill
   * - ``bs_defect_tags_cover.meet_prefetch_in_fill``
     - a prefetch of an entry whose fill is in flight
   * - ``bs_defect_tags_cover.meet_prefetch_in_write_back``
     - a prefetch of an entry whose write-back is in flight
   * - ``bs_defect_tags_cover.meet_lookup_at_fill_end``
     - a lookup in the cycle the last beat of its entry's fill is checked
   * - ``bs_defect_tags_cover.meet_lookup_held_line``
     - a lookup hits the line the learner holds before its commit
   * - ``bs_defect_tags_cover.meet_reset_outstanding``
     - reset with a DRAM read or a write-back outstanding
   * - ``bs_defect_tags_cover.rebuild_line``
     - a corrupt second fetch of the learner leaves a rebuild line
   * - ``bs_defect_tags_cover.rebuild_lookup_waits``
     - a lookup joins a rebuild line
   * - ``bs_defect_tags_cover.rebuild_prefetch_hit``
     - a prefetch completes on a rebuild line
   * - ``bs_defect_tags_cover.rebuild_write_error``
     - the write-back of a rebuilt entry ends with an error response
   * - ``bs_defect_tags_cover.meet_lookup_at_rebuild_end``
     - a lookup in the cycle the corrupt second fetch ends finds the rebuild line
   * - ``bs_defect_cache_cover.axi_read_error``
     - an error response on a read beat
   * - ``bs_defect_cache_cover.axi_write_error``
     - an error response to a write-back
   * - ``bs_mask_expander_cover.expander_stale_drop``
     - the expander holds a lookup whose job has left the slot
   * - ``bs_mask_expander_cover.meet_shared_address``
     - the entry at a key's address holds another key's header
   * - ``bs_stuck_learner_cover.learn_new_list_full``
     - the list of new positions holds 64, which halts the scan
   * - ``bs_stuck_learner_cover.learn_overflow``
     - more than 64 positions meet in the merge, so the overflow count grows
   * - ``bs_stuck_learner_cover.learn_second_fetch_passes``
     - the second fetch of a corrupt entry is answered present or absent
   * - ``bs_stuck_learner_cover.learn_second_fetch_error``
     - the second fetch ends with an error response
   * - ``bs_stuck_learner_cover.learn_rebuild``
     - the second fetch is corrupt too and the learner rebuilds
   * - ``bs_stuck_learner_cover.learn_rebuild_empty``
     - a rebuild with no slot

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
   * - the tag stage's count of readers on the held line leaving out owners of a write-back
     - ``cache_wb_owner_commit``
     - the cache checker's ``commit_after_owner`` and the testbench's M-plane check of the joined lookup
   * - the tag stage serving ready owners lowest slot first
     - ``cache_wb_reread_order``
     - the test's check of the result order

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
   * - ``cache_wb_owner_commit``
     - a lookup joins a write-back answered OKAY while a hit keeps the expander busy, and the learner looks the line up again and offers a second commit before the lookup is served. The commit waits, the lookup gets the M plane of the entry its write-back wrote, and DRAM ends with the second entry.
   * - ``cache_wb_reread_order``
     - a lookup of slot 1 joins a write-back answered with an error, and slot 2 misses on another entry whose fill ends after the error response and before the slow re-read, both behind a hit in the expander. The test fails unless both are waiting with their transactions ended when the first is served, and slot 2 must be served before slot 1.
   * - ``cache_reset``
     - reset with reads and a write in flight, stray R and B after it, a lookup in the first cycle after reset
   * - ``cache_random``
     - a random mix of lookups, prefetches and learner transactions with corrupt entries and error responses, on fixed seeds and from a random start state
   * - ``cache_rebuild``
     - an entry corrupt in DRAM read twice by the learner and rebuilt, with a lookup and a prefetch of it waiting without a DRAM read until the write response, a bit flipped on the bus in the first read of a good entry (second read present, no rebuild line), an error response on the second read (abandoned, line not kept), a corrupt entry whose key field names another key rebuilt with no slot, and a second read through a slot's fill whose rebuild write fails (the slot gets MASK_BAD, the lookup on the rebuild line reads the entry again)

Every test also checks the statistic pulses against the DRAM reads, and the bound checker watches the AXI handshakes, the line and register invariants, the owners of write-backs and every M-plane write.

The tag stage decides on compares made a cycle earlier in the address stage, patched with the allocation, the register write and the LRU use of the decision before and with the fill end, write response, pin and unpin of its own cycle. The ``cache_meet_*`` tests below place a lookup at the exact cycle of each such event. Requests are posted and DRAM responses released at the falling clock edge, so that both simulators see them in the same cycle, and the DRAM slave can hold the last beat of a burst. A probe on the tag stage's ports records the first decision of every lookup with the events of that cycle and of the one before, and each test fails unless its lookup met its event at the intended cycle. Outcomes are judged against the transaction model, the DRAM read log and the statistics.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Meeting and expected outcome
   * - ``cache_meet_alloc_join``, ``cache_meet_offer_join``
     - a lookup of the address that the lookup ahead allocated, in the next cycle, or two cycles later behind a bubble so that its compare was made while the register write was pending. It joins the fill, and the entry is read once.
   * - ``cache_meet_alloc_tag``, ``cache_meet_offer_tag``
     - the same two cycles for a lookup of the address that the lookup ahead evicted, with every other way of the set pinned by slow fills and the evicting fill ending first. It waits, misses and reads its entry again, and never hits the new line.
   * - ``cache_meet_alloc_pin``
     - a prefetch into the set in the cycle after a miss took its last unpinned way is dropped and not counted
   * - ``cache_meet_touch``
     - a prefetch hits the oldest way of a full set and a miss follows in the next cycle. The miss replaces the next oldest way.
   * - ``cache_meet_fill_end``
     - a lookup decided in the cycle its entry's fill ends hits the new line, and the entry is read once
   * - ``cache_meet_fill_pin``
     - a prefetch decided in the cycle a fill ends with its owner still waiting, every other way pinned, is dropped
   * - ``cache_meet_refill_join``, ``cache_meet_refill_prefetch``
     - a learner write-back ends in an error with a lookup joined. A lookup in the cycle after the response reaches the tag stage, or a prefetch in that cycle, joins the re-read, which counts once in ``DEFECT_MISSES``.
   * - ``cache_meet_write_error``
     - a failed write-back with no owner, and a lookup in the cycle of the response. It misses, reads the old entry again and never sees the failed one.
   * - ``cache_meet_unpin_commit``, ``cache_meet_abandon_cycle``
     - every way of the set but the learner's is pinned. A prefetch decided in the cycle the learner's pin ends (the OKAY response reaching the tag stage, or the abandon) takes that way.
   * - ``cache_meet_unpin_abandon``
     - the same prefetch decided in the cycle after the abandon also takes the way
   * - ``cache_meet_fill_hits``
     - a fill ends while the expander serves a hit and the next hit waits in the tag stage. The fill's owner is served before the waiting hit.
   * - ``cache_meet_result_live``
     - the slot's live bit falls in the cycle its result is due. No result is presented, and the slot's next lookup is answered.
   * - ``cache_meet_learn_prefetch``
     - the learner's lookup and a prefetch into the same set are offered in one cycle with one way unpinned. The learner goes first and takes the way, and the prefetch, decided in the next cycle, is dropped.
   * - ``cache_meet_eight_mix``
     - three lookups, the learner and four prefetches take all eight miss-status registers, and a prefetch decided in the next cycle is dropped
   * - ``cache_rebuild_meet``
     - a lookup decided one cycle before, in and one cycle after the cycle the learner's corrupt second read ends. Before, it joins the fill and gets MASK_BAD. In and after, it waits on the rebuild line and gets the rebuilt entry. The entry is read twice in every case.
   * - ``cache_meet_rebuild_okay``
     - a lookup of a rebuild line decided in the cycle the OKAY response of its write-back reaches the tag stage. It hits the rebuilt line, leaves the tag stage and gets the rebuilt entry, and the entry is read twice, both times by the learner. A lookup parked on the ended write-back would never be answered, which the wait for results fails.
   * - ``cache_meet_ready_tie``
     - slot 2 misses and slot 0 joins its fill in the next cycle, so both records rise to ready in one cycle. The probe checks that rise, and slot 0 must get its result first.

Every bypass of the tag stage also has a deliberate test bug in ``dv/tb_cache/patch_faults.tsv``, a one-line change that removes it in a copy of the RTL, with the test that must fail. One more row breaks the update of the age matrix, so that a record rising to ready no longer marks the records already waiting as older and the highest ready slot is served first. ``mask_wait_middle`` must catch it on the wait bound. Two rows break rules of their own cycle: the tie rule reversed, so that the higher slot goes first among records that became ready together (``cache_meet_ready_tie``), and a rebuild line left in its state at the OKAY response of its write-back, so that a lookup in that cycle parks on a write-back that has ended (``cache_meet_rebuild_okay``). ``make patch-faults`` applies each row to its own copy and runs its test in the simulator, and fails on a fault that survives. A row whose line has left the RTL stays in the table marked line gone, with the row that took its place. In the last ``make patch-faults JOBS=2`` all eighteen live rows were caught, in 75 s, most of it in ``cache_meet_rebuild_okay`` waiting out its 100,000-cycle guard on the parked lookup.

One change to the tag stage has no row, because no test catches it. It was run as a row of a scratch table by the same runner against the tests that come nearest. The held line's way taken from the kept copy in the cycle after an answer start passes ``cache_meet_unpin_commit``, ``cache_meet_abandon_cycle``, ``cache_meet_unpin_abandon``, ``cache_wb_pinned`` and ``cache_learn``.

Formal proofs
-------------

``make formal`` runs the harnesses of ``dv/formal`` with Yosys and sby at the sizes below. A harness drives its unit from free inputs and assumes only what the neighbouring units and the interface guarantee, most of it stated as checker assertions on those units, together with a locked configuration and the reductions named in the table. It states every property as an immediate assertion that names the concurrent assertion it mirrors. The checker of ``bs_sched_order`` is proved as it stands, because its assertions are single expressions. A proof passes only on sby's PASS. A counterexample, an undecided induction or the time-out (``FORMAL_TIMEOUT``, 3,600 s) fails the target after every proof has run. A proof that finds a fault in the design stays in and is named in ``FORMAL_XFAIL`` with its known issue. It must then end in a counterexample, and any other end fails the target.

Full proofs use abc pdr or k-induction and hold at every depth. Bounded proofs are BMC runs and show that no violation exists within the stated number of cycles after reset. A cover task passes only when every cover statement of its harness is reached within its depth.

.. list-table::
   :header-rows: 1
   :widths: 26 16 18 14 26

   * - Property
     - Unit and size
     - Proof
     - Mirrors
     - Result
   * - popped heads in push order, level and flags consistent
     - ``bs_fifo``, 2 bits by 3
     - full, pdr
     - ``head_in_order``, ``level_in_range``, ``full_matches_level``, ``empty_matches_level``
     - passes
   * - the oldest pending slot is served, ties by slot number, none lost
     - ``bs_sched_order``, 3 and 4 slots
     - full, pdr
     - ``oldest_first``, ``pending_of_asks``
     - passes
   * - a masked position enters stage 3 of the decoder as zero, and only a masked decode zeroes it
     - ``bs_dec_front`` with the mapper, Z = 256, one watched position of a modelled M plane
     - full, k-induction at depth 4
     - ``masked_lane_enters_zero`` (block checker)
     - passes
   * - receiver, decoder and formatter own a slot exactly while its state says so, one of each at a time, no sense request carries an owed identifier, a slot's generation passes over only generations owed since its last request was accepted, queues match the states, the learner starts only for an owed run after a successful decode whose CRC-32 passed, completions wait for the learner, no shared unit waits while a slot is ready for it
     - ``bs_job_scheduler``, 3 slots, keys, tags and iteration counts held at zero
     - full, k-induction at depth 4 with lemmas
     - ``armed_matches_table``, ``decoding_matches_table``, ``draining_matches_table``, ``arm_only_when_idle``, ``generation_steps``, ``request_not_owed``, ``one_decode_per_slot``, ``one_drain_per_slot``, ``dispatch_of_ready_slot``, ``drain_of_waiting_slot``, ``ready_queue_matches``, ``completion_queue_matches``, ``drain_requests_match``, ``live_only_in_use``, ``learn_start_owed``, ``learn_start_after_success``, ``learn_one_run``, ``learn_before_completion``, ``decoder_never_waits``, ``formatter_never_waits``, ``completion_offered``
     - passes
   * - no second lookup of a slot while one is outstanding, and a live slot's lookup carries the generation of its request
     - ``bs_job_scheduler``, 3 slots
     - full, pdr
     - ``one_lookup_per_slot``, ``lookup_of_issued_generation``
     - passes
   * - completion entries in the order the packets ended
     - ``bs_job_scheduler``, 3 slots
     - bounded, 20 cycles
     - ``completion_of_packet``, ``completion_in_packet_order``
     - passes
   * - a stalled read ends within ``SENSE_TIMEOUT`` cycles, counted from its last beat and leaving out cycles in which the receiver holds a beat back (one cycle tighter than the checker), its timer stays in range, an ended read is reported within 8 cycles (the checker allows 64), and an identifier is owed exactly from a timeout before its packet started to that packet's first beat, which is dropped, while the scheduler arms only a slot with no read from arm to report and no owed identifier
     - ``bs_sense_rx``, Z = 128, ``SENSE_TIMEOUT`` 1 to 3
     - bounded, 30 cycles
     - ``stalled_read_ends``, ``timer_bounded``, ``report_in_time``, ``owed_set_by_timeout``, ``owed_cleared_by_first_beat``, ``owed_packet_dropped``
     - passes
   * - no entry address in two miss registers or in two lines of a set, no valid line's address in a miss register, no read ID reused while its burst is in flight, one write at a time, with the scheduler's lookups and the whole learner port driven
     - ``bs_defect_cache``, 2 sets of 2 ways, 2 miss registers, line RAM read data free
     - bounded, 24 cycles (``defect_cache-ownership``)
     - ``mshr_unique``, ``line_unique``, ``line_not_in_flight``, ``read_id_free``, ``one_write``
     - passes
   * - the learner's answer at most 9 cycles after the R handshake of the last beat of the fill it waits on, and the rules of the row above with learner traffic alone
     - ``bs_defect_cache``, as above, scheduler idle
     - bounded, 40 cycles (``defect_cache-answer``)
     - ``learn_answer_after_fill`` and the five above
     - passes
   * - the mask expander is idle again at most 231 cycles after a start, a cycle in which its line read is refused not counted, with the load's reads, the data in flight and the expansion's columns and slots tied to the count as lemmas. A run whose lookup was seen not live keeps the expander only while it loads, and a run reports in its last busy cycle exactly when its lookup was live in every busy cycle
     - ``bs_mask_expander``, Z = 16, line read data, grants and live bits free, the port's 3-cycle read latency modelled, the header of a line counting at most 64 slots, a start only while idle
     - full, k-induction at depth 6, 3 s (``mask_expander``)
     - ``mask_result_bound`` (its expander part)
     - passes
   * - a scheduler lookup that becomes a waiting fill owner gets its result within 717 cycles of its fill's last beat, with the lemmas that its record stays ready until the expander takes it, that no tid is held twice by the tag stage, the join records and the expander, and that the work still ahead of it fits in the bound
     - ``bs_defect_tags`` at the product's 4 ways by 16 sets, 8 miss registers and 3 slots, the expander replaced by the contract of the row above, fills, write responses, the answer stream, the learner and live bits free
     - full, k-induction at depth 1, 9 s (``defect_serve-bound``)
     - ``mask_result_bound`` (its cache part)
     - passes
   * - the highest slot meets the bound of the row above exactly, and a higher slot whose owner became ready first goes ahead of a timed owner of slot 0
     - as above at 2 ways by 2 sets and 2 miss registers, the expander's 230 and 20 cycles cut to 4 and 2 (a bound of 21 cycles)
     - cover, 30 cycles, 107 s (``defect_serve-reach``)
     - ``mask_result_bound``
     - both reached, at cycles 23 and 6
   * - a frame issues no iteration past its limit, and the write-back of the last edge of its limit pass is followed by its done two cycles later
     - ``bs_dec_issue`` with ``bs_dec_term``, the pipeline between them an in-order queue of up to 4 edges with a free delay, matrix stream, hazards and records free
     - full, pdr
     - ``iteration_in_limit``, ``limit_pass_done``
     - passes
   * - the learner takes a start only when idle, looks up, commits and abandons only in the steps of its run, commits 17 beats whose header holds the run's key, and reads and reports only the run's slot
     - ``bs_stuck_learner``, Z = 16, outputs of the lists, the selection and the CRC cut to free values
     - full, pdr
     - ``start_when_idle``, ``lookup_in_order``, ``commit_in_order``, ``commit_length``, ``header_fields`` (key and valid terms), ``abandon_in_order``, ``done_in_order``, ``done_slot_of_run``, ``slot_reads_in_job`` (without the column range), ``slot_of_run``
     - passes
   * - the scan probes every old slot once, in index order, before it ends, and finds positions in strictly ascending scan order from c0, each in the code, flagged wrapped exactly when its column is below c0, and never one of the old entry
     - ``bs_learn_scan``, 4 slots, Z = 16, slot read data free, halt free
     - full, k-induction at depth 1 (``learn_scan``)
     - ``probe_in_order``, ``found_in_order``, ``insert_unstored`` (old entry only)
     - passes, 47 s
   * - an insert is in no list, the candidates hold no position twice, and the merged list is strictly ascending
     - ``bs_learn_lists``, 4 slots, Z = 16
     - full, k-induction at depth 1 (``learn_lists-order``)
     - ``insert_unstored``, ``candidates_distinct``, ``merged_in_order``
     - passes, 8 s
   * - no list holds more than its slots, and the merge never writes past the last slot
     - ``bs_learn_lists``, as above
     - full, pdr (``learn_lists-capacity``)
     - ``lists_within_capacity``
     - passes, 12 s
   * - a promoted old slot is still alive when the lists go to the merge, and at the end of the merge the merged list holds exactly the kept candidates
     - ``bs_learn_lists``, as above
     - full, k-induction at depth 1 (``learn_lists-keeps``)
     - ``promoted_not_aged``, ``merge_keeps_kept``
     - passes, 11 s
   * - the selection keeps only valid candidates, exactly the lesser of the slots and the valid candidates, and every candidate it drops ranks below every one it keeps
     - ``bs_learn_select``, 4 slots (8 candidates) with full 26-bit keys
     - full, k-induction at depth 1 (``learn_select``)
     - ``kept_within_capacity``, ``kept_all_that_fit``, ``kept_by_rank``
     - passes, 11 s

Each fault below was applied to a copy of the tree to show that its proof can fail, and never kept.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Fault applied to the copy
     - Proof that failed
   * - ``bs_fifo`` keeps its level on a pop
     - ``fifo``
   * - ``bs_fifo`` never returns entry 1 as its head
     - ``fifo``
   * - ``bs_sched_order`` orders a tie by the higher slot number
     - ``sched_order-count3``
   * - ``bs_sched_order`` forgets that a pending slot is older than one that asks later
     - ``sched_order-count3``
   * - the mapper gates the mask with the 2-bit flag instead of the mask flag
     - ``dec_front``
   * - the front end never reads the M plane
     - ``dec_front``
   * - every ready slot of the scheduler enters the decoding state at a dispatch
     - ``job_scheduler-ownership``
   * - the scheduler loads a request of the port's own slot in the cycle that slot's lookup is taken
     - ``job_scheduler-lookup`` in its earlier bounded form (16 cycles, counterexample at cycle 13). The pdr form had found no counterexample when it timed out after 1,800 s
   * - the receiver's timer limit one cycle longer than ``SENSE_TIMEOUT`` allows
     - ``sense_rx``
   * - the cache never joins a miss to the register that already holds its address
     - ``defect_cache-ownership``
   * - the learner reports done with the other slot number when its key's lowest bit is clear
     - ``stuck_learner``
   * - the issue stage flags the limit pass one iteration late
     - ``dec_term``
   * - the expander steps one column past the last before its flush
     - ``mask_expander`` (its induction fails), and a bounded run of its harness at cycle 166, where the expander reaches column 144
   * - the expander stays in its expansion when its lookup goes stale
     - ``mask_expander`` (its induction fails), and a bounded run of its harness at cycle 23
   * - the expander goes idle after the flush without its report
     - ``mask_expander`` (its induction fails), and a bounded run of its harness at cycle 167
   * - the tag stage lets a hit start the expander ahead of a waiting owner
     - ``defect_serve-bound`` (its induction fails), and a bounded run of its harness at the cover task's sizes, with every assertion but the bound removed, at cycle 21
   * - a lookup that waits on a transaction clears the ready flag of every join record
     - ``defect_serve-bound`` (its induction fails), and the same bounded run at cycle 21
   * - the tag stage serves waiting owners lowest slot first
     - ``defect_serve-bound`` (its induction fails on the bound). No bounded run was made, for lack of time before the release
   * - the end decision ignores the limit flag and ends a frame only on early termination
     - ``dec_term``
   * - the harness's bound on the learner's answer taken one cycle tighter, as 8 cycles
     - ``defect_cache-answer``, at cycle 31
   * - the lists age a promoted slot that had no evidence
     - ``learn_lists-keeps``, and a bounded run of its harness at cycle 3
   * - the merge drops a kept old head whose count is 3
     - ``learn_lists-keeps``, and a bounded run of its harness at cycle 6
   * - the merge's head compare reversed
     - ``learn_lists-order``, and a bounded run of its harness at cycle 4
   * - the selection sets a threshold bit only when more than the slots reach it
     - ``learn_select``, and a bounded run of its harness with 8-bit keys at cycle 4
   * - the scan's old-position filter passes every position
     - a bounded run of the ``learn_scan`` harness, at cycle 9
   * - the scan's extractor takes the highest lane of a column but clears the lowest
     - a bounded run of the ``learn_scan`` harness, at cycle 7

The learner's sequence proof runs at Z = 16, the smallest size the RTL supports. Its lists, selection and CRC are cut to free values, so the proof holds whatever they return. The scheduler's half of the learner's run rule is proved in ``job_scheduler-ownership``: a run starts only for an owed slot after a decode that succeeded and a CRC-32 that passed (``learn_start_owed``, ``learn_start_after_success``), one run at a time (``learn_one_run``). That proof assumes that the learner reports done only for its running slot, which ``done_in_order`` and ``done_slot_of_run`` give here.

The learner's scan, lists and selection take their slot count as a parameter whose default is the entry's 64 slots, and their proofs run at 4 slots and Z = 16. At 64 slots neither the earlier forms of the lists and selection harnesses nor the present ones decided (see the known issues). Each harness drives its unit from free inputs and assumes what its neighbours give it.

- ``learn_lists`` assumes a checked old entry at init, and the scan's side: each old slot is probed once in index order and all of them before the scan ends, and finds come in strictly ascending scan order from c0, flagged wrapped below c0, in the code and never one of the old entry. ``learn_scan`` proves each of these on the scan, with the slot buffer's read data free. The keep mask is assumed to keep valid candidates only and at most the slot count, which ``learn_select`` proves. The ``order`` and ``keeps`` tasks also assume the ``capacity`` task's result that the merge never writes past the last slot.
- ``learn_select`` assumes that the candidates are held from the start to the end of the search and that no two valid candidates share the key of the threshold prefix, which ``candidates_distinct`` implies because the key ends in the position.
- ``learn_scan`` assumes that the learner starts it only when it is idle, with c0 under 144 and at most the slot count of old slots, and holds them until it ends.

Together they give the learner's list rules: positions strictly ascending, no position stored twice, never more than the slots, the overflow's choice of the dropped slots by rank, and no promoted slot lost except by that choice, from the probe of the old slot to the merged list. The capture of the old entry and the commit's beats are outside these proofs and are checked against the testbench's model. The rank is the candidate key (promoted, count, lower age, scan order from c0), so ``kept_by_rank`` is the overflow policy of the specification's Learner section. Each property is also a concurrent assertion of the learner checker, which runs in every simulation of ``tb_learner`` and ``tb_top`` at 64 slots. The checker has no counterpart of three terms of the scan proof: the count of probes when the scan ends, the wrapped flag and the code range of a find. The times in the table for these five proofs are wall times of ``make formal JOBS=2`` on the shared machine at a load average of about 25, in which all 17 proofs passed. For the same run sby reports 4 to 6 s of process time for each of the lists and selection proofs and 28 s for the scan proof.

Four faults were also applied to copies of the tree and run in the simulator with ``learn_unit_random_z16``. Ageing a promoted slot fired ``promoted_not_aged``, dropping a kept old head with count 3 fired ``merge_keeps_kept``, a selection that keeps the candidates below each threshold bit fired ``kept_by_rank`` and ``kept_all_that_fit``, and the extractor fault of the table fired ``found_in_order``.

For the four faults in the lists and the selection, the proof itself failed its induction, and a bounded run of the same harness (depth 24, or 40 for the selection) found a counterexample at the cycle given. The two faults in the scan were run in the bounded form only (depth 20). In every one of them an induction lemma failed first, ahead of the property it supports.

The bound on the scheduler's mask result (specification, section Cache) is proved in two parts. ``mask_expander`` proves the expander's part. The header count of at most 64 slots is assumed, because a line the expander reads has passed the fill's checks or holds the learner's entry. A first run of that harness with abc pdr and no lemmas had not decided after about 4 minutes and was stopped. The second, with the lemmas above and k-induction, passes. The same harness proves the two rules the cache's part takes from the expander: a dropped lookup keeps it only while it loads, and it reports in its last busy cycle exactly when its lookup stayed live.

``defect_serve-bound`` proves the cache's part, that a waiting fill owner has at most the rest of a dropped lookup's line read and two expansions of other slots ahead of it. A run from reset cannot reach 3 x 231 cycles, so the harness drives the tag stage alone and replaces the expander with its proved contract: busy for at most 230 counted cycles after a start, and only while it loads (20 cycles) once its lookup has been seen not live. The induction rests on a lemma that weighs the work still ahead of a timed owner: the rest of the expander's run, 231 cycles for each ready owner that the tag stage's age order puts ahead of it, and 230 for its own run. Two more lemmas state that of two ready owners exactly one is older and that this order has no cycle among them. The proof decided on the first attempt, in k-induction at depth 1. The times in the table for the expander and serving-order proofs are wall times of a ``make formal JOBS=3`` limited to those three proofs by ``FORMAL_PROOFS``, run on the tag stage that serves owners oldest first. The other proofs were last run, all 20 passing in 11 minutes of a ``make formal JOBS=2``, on the tag stage that served the lowest slot first. It differs from the checker in two points.

- It times a lookup from its fill's end, taken as 4 cycles after the last beat as the checker does. The fill's pipeline from the beat to that end is not part of the proof.
- It times only an owner that the tag stage still holds live in the cycle its fill ends, with its slot live in that cycle. The checker starts on any slot that is live in that cycle, also one whose lookup the cache drops there because the slot was not live in the cycle before.

The scheduler is assumed to send no lookup whose tid is already in the tag stage, a join record or the expander, which holds because a slot has one lookup at a time (``job_scheduler-lookup``) and the cache never holds two lookups of one slot, because it drops them while the slot is not live (specification, section Mask step). Skipped generations can bring a tid back after fewer than 64 requests of its slot, so the rule does not rest on the generation. Fills, write responses, the answer stream, the learner and the live bits are free, so the proof holds for any order of fill ends. The cover task shows that the bound has no slack in the proof's model: with the expander's figures cut to 4 and 2 cycles, the highest slot gets its result exactly at the bound of 21 cycles, behind a dropped lookup's line read whose reads were refused and the expansions of both other slots. A run by hand that also held each slot's generation while it was live reached the same cycle. Both were made on the tag stage that served the lowest slot first, and on the present one the cover was reached at the same step, with its trace not read again. The faults in the table were run in copies, each through the proof and through a bounded run of the harness, except the lowest-slot-first fault, which went through the proof only. With the present harness the proof was run on copies with each of the three faults of the tag stage, the first two made again from their rows. Its induction failed on each, on the bound for the hit ahead of an owner and for the lowest slot first, and on the owner's own record for the cleared ready flags.

The cache checker's ``mask_result_bound`` checks the whole bound in every simulation that contains the cache. It counts from the fill's end (4 cycles after the beat) and leaves out the cycles in which the expander's line read is refused. With the bound lowered to 170 cycles in a copy of the checker, it fired in ``cache_miss``, ``cache_pending``, ``cache_inflight`` and ``cache_random``. The proofs of the cache's lines and miss registers are bounded. A fill cannot end within 24 cycles of reset, so ``line_not_in_flight`` and the reuse of an ID after its fill can fail only in ``defect_cache-answer``, with learner traffic alone. A learner write-back answered by DRAM needs well over 100 cycles by our count of its steps, past both bounds, so by the same count the learner's lookups and answers and the first beats of a commit fall within the answer task's bound, but not the write burst, its response or the re-read after a failed write-back. No cover run confirms these counts. The decoder proof bounds a frame in passes rather than cycles, because the time a pass takes depends on the hazards and the matrix stream.

The scheduler's ownership group is proved by k-induction at depth 4. Its harness asserts, in the same group, the lemmas that make the properties inductive: the reset values in the first cycle after a reset, the request register against the slot in its sense-held state and against the generation trackers, the next generation of a slot that does not wait to send a request, the generations a slot has passed over against the owed bits seen since its last arm, the ready and completion queues entry by entry against the slot states and the packet ranks, the order matrices of the formatter and the learner as a strict order among pending slots, no defect request due in a free slot, and the learner hand-off trackers against the slot states. The lemmas include the order task's ``completion_of_packet``, which is therefore proved in full, while the order task itself stays bounded. The earlier pdr form took 1,009 s in the last CI, and the present form passes in 15 s. A run of the pdr form on this machine, under a load average of up to 46 from other work, had not decided after 37 minutes (32 minutes of CPU) and was stopped. The dispatch fault of the table above still fails the proof, as does a request whose generation is not advanced, and a bounded run of the harness finds the two faults at cycle 10 and cycle 4. A cover run of the harness reaches a learner start, a completion taken with two packets ended and a dispatch with two slots queued.

Running the tests in CI
-----------------------

CI runs two sides at once. The foreground runs ``make test``, ``make coverage``, ``make mutants`` and ``make mutants-equiv`` with every job. The background runs ``make lint``, ``make elab`` and ``make formal`` with a quarter of the jobs (at least one), because they need nothing from the tests. On fewer than four cores the background starts only when ``make test`` has ended, so that the Verilator builds are not slowed by the proofs, and it then runs beside coverage and the mutants. The background log is printed after the foreground's.

``make test`` takes its work from one pool of ``JOBS`` jobs. A Verilator build is Verilated on one job, and its C++ is then compiled by make on a jobserver that the test runner shares with the runs, so ``make test`` never runs more than ``JOBS`` processes at once. The Verilator builds run one at a time, the largest testbench first, and no run starts while a build compiles, so each compile gets every job that it can use and each build keeps its own ``BUILD_TIMEOUT`` on two cores as on eight. Beside the builds go the first simulator run of each testbench, which fills its build cache, then the other runs, those of the largest testbenches first. The runner prints each build's Verilation and compile times on its ``BUILD`` line.

A CPU figure below is the user and system time of the processes, which we give where we could, because the machine is shared and its wall times are inflated.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Work
     - Figure
     - Measured by
   * - whole CI run on 8 cores, steps one after another
     - 2,500 s wall
     - CI
   * - whole CI run on 8 cores, two sides at once, with two FER runs and a synthesis running beside it
     - 30 min 8 s wall, 155 min CPU, the formal side ending on the ownership proof's time-out of 30 minutes then in force
     - ``.ci/run`` on a clean clone
   * - ``make test`` on 8 cores
     - 22 min wall, about 150 min CPU
     - CI
   * - ``job_scheduler-ownership`` (k-induction at depth 4)
     - 10 s wall, 8 s CPU (1,009 s in the last CI with pdr)
     - ``make formal``, the proof's own result target
   * - the five proofs of the learner's scan, lists and selection, summed
     - 89 s wall, 48 s of process time by sby's count
     - ``make formal JOBS=2``
   * - the other eight proofs, summed
     - 541 s wall (``job_scheduler-order`` 260 s, ``job_scheduler-lookup`` 198 s)
     - ``make formal``
   * - Verilation of ``tb_top`` with coverage, one thread
     - 34 s CPU, 46 MB of C++ (334 s and 139 MB with the lifetime passes, the testbench's coverage points and the APB transfer inlined at every call)
     - one build with the options of ``make test``
   * - simulator runs of 14 long tests (the mutants' tests, ``flow_stress``, ``flow_gaussian``, ``throughput_top``, ``defect_random``, ``dec_throughput``)
     - 217 s CPU in all, ``defect_random`` the longest at 39 s
     - ``dv/run_tests.py --simulators sim``, the runner of ``make test``
   * - the 17 decoder tests in both halves on 2 jobs, with a clean ``tb_decoder`` build
     - 1,019 s CPU, 682 s wall, the build 275 s of it (1,665 s CPU, 1,190 s wall and 836 s with the tests inlined into the main block)
     - ``make test ONLY='^dec_' JOBS=2``
   * - ``make lint``
     - 67 s CPU
     - ``make lint``
   * - ``make elab``
     - under 1 s
     - ``make elab``
   * - ``make mutants`` on 2 jobs
     - 1,131 s CPU, 233 s wall, each mutant's test ended at its first error. Run to the end of each test just before, the same table took 2,142 s CPU and 495 s wall. The runs of M013, M015, M016, M018, M022 and M023 in ``tb_top`` took 177 s of run time against 593 s, M013 2 s against 139 s
     - ``make mutants``
   * - ``make mutants-equiv`` on one job
     - 437 s CPU, 875 s wall at a load average above 20, the M017 control the longest at 291 s. The M006 proof decided all of its 645 partitions, 639 by induction and 6 by PDR, in 161 s
     - ``make mutants-equiv``

Each mutant's test runs with the plusarg ``+STOP_AT_ERROR``, with which ``tb_top``, ``tb_decoder``, ``tb_cache`` and ``tb_learner`` end the test at the first error that they count. The run prints the same ``TEST FAILED`` line and exits with the same status as a failed test, so it is judged a kill as before. The baselines and ``make test`` run without it. Without the plusarg ``tb_top`` runs on to the end of the test or to its watchdog of 4,000,000 cycles, and M013 and M016 ran for 8 ms of simulated time where they now end at 6.4 µs and 23 ns. M015 is caught only by the watchdog and M020 only at the end of its test, so these two still run in full, and M023 ends at its first error at 2.2 ms.

A failed assertion of a bound checker does not end a simulator run. The simulator reports it and fails the run at its end, while a Verilator run stops at the first failure. The mutants run in the simulator only, so a mutant that a checker sees first runs on until the testbench counts an error. M022 fails the receiver checker's ``report_in_time`` at 31.6 µs, but ``tb_top`` counts its first error at 2.2 ms, and the run takes 47 s.

Most of the top-level build's C++ is still testbench code, because Verilator inlines the testbench's module tasks and functions at every call, and the Z = 16 build carries the same testbench. The APB transfer, which made 24,846 of the build's 27,660 clock waits, and the register accesses are now class tasks, which are compiled once, and the reference model's entry functions are not inlined. Verilator's lifetime passes took 278 s of the 334 s of the old Verilation in the inlined test bodies and are turned off. Compiled alone, the largest test file of the old build took 150 s at ``-Os``, 62 s at ``-O1`` and 25 s at ``-O0``, and a file of the RTL's evaluation 21 s, 21 s and 12 s. The builds are therefore compiled at ``-O1``, and the C++ units that hold only test bodies, which run once a test, at ``-O0``.

Verilator writes a file that is too large for a group as a unit of its own, beside the groups, and the runner classifies these units as well. A unit that holds an initial block looping forever keeps ``-O1``, because such a block (the DRAM slave's cycle loop, the statistics monitor of the top-level testbench) runs every cycle. With the DRAM slave's unit at ``-O0``, ``defect_random`` ran 6 to 10 % slower in Verilator. Compiled alone with the build's own options, the units concerned took:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Unit
     - ``-O1``
     - ``-O0``
   * - Z = 256, DRAM slave's loop with a test body, 1.0 MB (stays at ``-O1``)
     - 69 s CPU
     - 24 s CPU
   * - Z = 256, group with the statistics monitor (now at ``-O1``)
     - 52 s CPU
     - 14 s CPU
   * - Z = 16, one of two units of test bodies outside a group (now at ``-O0``)
     - 32 s CPU
     - 16 s CPU
   * - ``tb_decoder`` with its tests inlined, the file with the test bodies and the top's evaluation (was at ``-O1``)
     - 733 s CPU
     - 55 s CPU

The Z = 256 build therefore compiles about 38 s of CPU longer than before. The Z = 16 build gains its two units outside a group at ``-O0`` and returns the two groups with such blocks to ``-O1``, and it was not timed as a whole. With the monitor's unit at ``-O1`` the Z = 256 binary ran ``defect_random`` in 83 s of CPU against 93 s, and ``flow_gaussian`` in 68 s against 77 s, with the same output, cycle counts included. Each pair ran at the same time on the shared machine.

The ``tb_decoder`` build is small enough to need no groups. Its tests were module tasks, which Verilator inlined into the main block, so one file of 4.5 MB held the test bodies (the main test's coroutine was 40,533 of its 42,821 lines) beside the top's evaluation functions, which run every cycle, and that file stayed at ``-O1``. Its 733 s of CPU alone at ``-O1`` were nearly all of the build's compile, against 55 s at ``-O0``. The tests and their helpers are now static tasks of the classes ``tests`` and ``mutant_tests``, which Verilator compiles once each in units of their own, and the runner compiles the units of such a class at ``-O0``. The build's C++ went from 10.8 MB to 8.8 MB. Compiled alone, the largest unit of the tests (1.6 MB) took 29 s of CPU at ``-O0``, and the top's evaluation, now 2.6 MB in the file of the testbench module, 17 s at ``-O1``. The slot memory class of the testbench package (0.8 MB) is now the longest unit at 69 s of CPU, and it keeps ``-O1`` because it serves the decoder's ports every cycle. The whole compile, run again by make on one job in a copy of each build folder, took 274 s of CPU against 898 s.

With the tests in classes, every decoder test prints the same lines as before in both simulators, apart from the line of ``$finish`` and the run times, and the 17 Verilator runs took 481 s of CPU against 535 s. Their coverage data holds the same 448 points of the RTL, and the same 352 are hit in the data of the 17 runs together. Three runs each miss one point of the LLR mapper's table select that they hit before (``dec_throughput``, ``dec_miscorrection``, ``dec_reset_random_init``). Verilator draws its random initial values in the order of the model's variables, which the new structure changed. With every initial value zero (``+verilator+rand+reset+0``), the two builds hit the same points in ``dec_throughput`` and ``dec_miscorrection``, so we take these points to be reached from the random state before reset.

We estimate the CI wall time as the larger of the total CPU time divided by the cores and the longest chain of work that cannot be spread. The last ``make test`` that ran to the end took about 150 CPU minutes, of which we put about 94 on its two top-level builds (Verilation, and a compile of 132 MB of C++ at ``-Os`` estimated from single units at 20 s a MB of test bodies). The present top-level build comes to about 12 CPU minutes, 34 s of Verilation and a compile estimated the same way (test bodies at ``-O0``, the rest at ``-O1``), so ``make test`` comes to about 80 CPU minutes. With about 20 for ``make formal``, about 26 for the mutants and their proofs, of which the mutants take 19, and 2 for lint and elaboration, the total is about 130 CPU minutes. The longest chains were the background side (lint, then the ownership proof in its pdr form, about 14 minutes) and, in the foreground, the two top-level builds one after the other followed by their runs.

- On 8 cores the estimate is about 16 minutes.
- On 2 cores it is about 65 minutes. A ``.ci/run`` limited to 2 cores, with the background's one job beside the builds, took 875 s for the Z = 256 build (51 s of Verilation, 823 s of compile), more than half of its 30-minute ``BUILD_TIMEOUT``. The background now waits for ``make test`` there, so each build has both cores to itself.

The figures of the old ``make test`` and of the ownership proof's pdr form come from the last CI run that ran the steps one after another, and the other proofs' wall times from an earlier ``make formal`` on this machine. Neither estimate has been checked by a CI run with the present builds.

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
   * - mask-assisted FER with 32 learned stuck cells, at most half the unmasked failures
     - ``make mask-fer``
   * - a defect-map hit adds no cycle
     - ``defect_hit_no_cycle`` (in ``make test``)
