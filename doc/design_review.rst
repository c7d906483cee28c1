Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. A second review of the plan added four more cases. The defect map was then settled, model-checked and reviewed again by a reviewer who read only the requirements and the changed specification, and the decoder's new arithmetic got the same review. The rows from DM1 on come from that work, except AR3, which the FER runs found. The rows from RZ1 on come from the review of the reduced circulant size, the sense-request timing and the check-node limit of 7, by a reviewer who read only the requirements and the changed specification. Rows CW1 and CW2 come from the review of the matrix check's column-weight rule, made the same way. Row FP1 was found by a formal proof of the scheduler, not by a review, and row MW1 by top-level tests of a waiting mask lookup. Rows RB1 and RB2 come from a review of the plan to rebuild corrupt defect entries, and rows RB3 to RB8 from a review of the changed specification by a reviewer new to it. The rows from AP1 on come from the review of the registered APB request by a reviewer who read only the requirements and the changed interface note. We worked each of them through the RTL, found the block sound in every case, and fixed the note to say what it does. Rows SO1 to SO4 come from a review of the oldest-first service of waiting owners by a reviewer who read only the requirements, the changed specification and the interface note's table of requests that meet. We worked each of them through the RTL, found that it does the safe thing in every case, and fixed the specification and the interface note to say what it does. Rows OW1 to OW7 come from a review of the owed sense identifiers by a reviewer who read only the requirements and the changed specification and interface note. We worked them through the RTL the same way, found no fault in the block, and fixed the text. Every other fault below but DM10 and the flipped valid bit of DM9 is fixed in the specification or the interface note, and the last column names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Early termination is decided while the next-but-one layer is half issued. Its record never finalizes, its scoreboard marks never clear, and the next frame's first touch of those columns waits forever.
     - high
     - Layers are atomic. The layer in progress finishes issuing before the frame switch.
     - decoder test ``dec_positions``
   * - DR2
     - A layer closes the termination window, but the next layer's first edges write X before the pipelined flip reduction reports. A flip there makes X differ from the checked word.
     - medium
     - X writes trail APP writes by the decision latency, and queued X writes of later layers are dropped.
     - decoder test ``dec_flip``, on frames of the team's base matrix with every shift zero, and the syndrome check on every declared success in the decoder testbench
   * - DR3
     - A job whose first step is mask-assisted gets a slot that still holds another codeword's planes and decodes them under its own tag.
     - high
     - The mask step uses only this job's own 3-bit read and issues one if none is held. A submit with the first step after the last is refused.
     - top tests ``flow_mask_start`` and ``defect_slot_reuse``
   * - DR4
     - The learner rewrites a cache line in place while the mask expander streams it for another job on the same codeword, so the expander sees old and new slots mixed.
     - medium
     - The learner builds in a private buffer and commits atomically, after current readers, while new readers wait.
     - top tests ``learn_two_jobs`` and ``learn_set_race``, and the cache checker's rule that every expanded mask is ascending and complete
   * - DR5
     - At a high error rate every job yields more than 64 evidence positions, so only low positions are kept and stuck cells in high columns are never learned.
     - medium
     - Known positions always count, new ones start at a scan column that advances per job, unpromoted slots age out, and overflow keeps promoted, then higher count, then younger, then earlier in the job's scan order.
     - learner test ``learn_unit_high_columns``, top tests ``learn_parity_columns`` and ``learn_capacity`` (the tie order was changed, see DM6)
   * - DR6
     - A sense request times out, the slot is reused, and the late packet of the old request carries the identifier the new request expects.
     - high
     - The identifier is {slot, generation}, and a packet whose identifier is not outstanding is dropped. A read that times out before its packet starts leaves its identifier owed until the first beat of that packet, and the slot's requests skip owed generations, so the late packet cannot match a new read after the generation has wrapped either.
     - top tests ``flow_timeout``, ``tid_wrap_late`` and ``tid_late_random``
   * - DR7
     - Firmware rewrites part of the matrix after a valid commit, and a queued job runs on a mixed matrix with a column twice in a layer.
     - high
     - Matrix writes are refused while a job is queued or in a slot, and any matrix write clears the valid flag until the next passing commit.
     - register test ``regs_dr7``
   * - DR8
     - A job's defect lookup is still pending when the job ends in error, and the slot's next job gets the old mask or is marked ready while its own mask is still being written.
     - medium
     - Lookups and results carry {slot, generation}, and stale results are discarded.
     - top tests ``defect_stale_lookup``, ``defect_result_at_end`` and ``defect_generation_wrap``
   * - DR9
     - The check-node magnitude equals the APP range. A saturated APP of 31 with an old message of 30 leaves Q = 1, and error-free frames collapse to sign flips.
     - high
     - The magnitude of Q is saturated before the minimum, to 15 at first and to 7 since AR3, so check-node magnitudes are 3 bits.
     - decoder test ``dec_full_limit``
   * - DR10
     - Offset min-sum at these widths failed 7.5 times as many frames as floating-point BP at one operating point, and the FER target had no reference or operating point.
     - medium
     - The reference is flooding sum-product on exact region LLRs, the operating point is chosen from its own sweep, and a fixed-point study sets offset and table scaling first.
     - ``make fer`` and the studies in the channel model note (met with the third study's arithmetic)
   * - DR11
     - The defect-table index was a hash modulo a programmable size, which is a divide on signals.
     - medium
     - The table holds a power of two entries and the hash is masked.
     - top test ``defect_table_size``
   * - R1
     - The engine alone is reset while a sense request is outstanding. Generation numbers restart, so the next job's request carries the same identifier, and the old packet is accepted as its data.
     - high
     - After reset the engine runs a flush handshake with the channel controller before any request and drops every sense beat until it ends.
     - top test ``flow_reset_traffic``
   * - R2
     - A job that starts and ends at the mask step finds no usable defect entry, so the mask step is skipped and the job is reported uncorrectable without any decode.
     - medium
     - The mask step is skipped only when the job has already failed an unmasked decode of the same 3-bit planes. Otherwise they are decoded with the mask off.
     - top test ``flow_mask_start``
   * - R3
     - The learner's cache line is not pinned between its lookup and its commit, so a prefetch can take the way and the commit overwrites another codeword's entry.
     - high
     - The learner pins its line from the lookup until the write response or until the update is abandoned.
     - top test ``learn_set_race``, cache test ``cache_race`` and the pinned-line rule of the cache checker
   * - R4
     - With column weight 4 every binary column of the parity part has four ones, so its rows add to zero and it can never be inverted. The planned encoder cannot exist.
     - high
     - The generator requires parity rank 4,095, fixes one parity bit at zero and encodes with the remaining system.
     - the code generator's rank check, and the syndrome check of every encoded word
   * - DM1
     - Cache lines were to be tagged by key. Two keys that share a table entry then get two lines, the learner's commit for one leaves the other line holding the old entry, and a later commit from that stale copy overwrites the newer entry in DRAM.
     - high
     - Lines are tagged by the entry's DRAM address, so one line serves every key of an entry, and the entry belongs to the key in its header.
     - top tests ``defect_wait_fill`` (two keys of one entry, one read) and ``defect_shared_commit`` (learner commits for both keys of one entry in turn)
   * - DM2
     - The 6-bit generation wraps while a lookup of a finished job still waits on its fill, so the lookup matches the slot's new live lookup and writes its mask into another job's M plane.
     - high
     - The cache drops every lookup of a slot in any cycle in which the slot's live bit is low and reports nothing for it, and the live bit is low for a cycle between two jobs.
     - top test ``defect_generation_wrap``, cache test ``cache_stale``, protocol models
   * - DM3
     - After a reset the cache reuses AXI IDs at once, so a late beat or write response of a transaction cut by the reset is taken for a new one. Write data carries no ID, so a cut write burst cannot be told apart at all.
     - medium
     - The interface note makes the AXI4 reset global: the interconnect and the DRAM slave are reset with the block.
     - top test ``defect_reset``, cache test ``cache_reset``
   * - DM4
     - A prefetch whose entry is filling waits in the tag stage and holds up lookups behind it, although a prefetch has no result.
     - medium
     - A prefetch never waits. It completes as a hit on a valid line, a fill or a write-back, and is dropped when it would need a way, a register or the busy address stage.
     - top test ``defect_prefetch_no_wait``, cache tests ``cache_inflight`` and ``cache_pinned``
   * - DM5
     - A lookup that waits in the tag stage on a fill or a write-back holds every later lookup, so a hit can wait out a DRAM read and the hit adds thousands of cycles to the LLR stream.
     - high
     - A lookup that finds its entry's fill or write-back in flight joins it and leaves the tag stage. Fill owners go ahead of tag-stage hits, and a commit waits for every waiting owner.
     - top tests ``defect_fill_vs_hits`` and ``defect_hit_no_cycle``, cache tests ``cache_pending``, ``cache_race``, ``cache_wb_error`` and ``cache_wb_pinned``
   * - DM6
     - With ties of the overflow order broken by lower position, a high error rate fills every list with new slots of equal rank and keeps the low columns for ever, so stuck cells in the highest columns are never learned.
     - medium
     - Ties are broken in the job's scan order, counted from the entry's next scan column.
     - learner test ``learn_unit_high_columns``, top test ``learn_parity_columns``
   * - DM7
     - A dropped fill of the learner's lookup leaves an invalid line pinned until the abandon, and the owners of a write-back that fails have left the tag stage, so nothing serves them.
     - medium
     - A dropped fill releases the learner's pin in its cycle. After an error write response the joined owners are served by a fresh read, and the response waits for a free register.
     - top test ``defect_learner_bad_fill``, cache test ``cache_wb_error``
   * - DM8
     - The status beat is sent before the learner runs, so it cannot carry the learned flag that the interface note gave it.
     - low
     - The status beat carries the completion entry with the learned flag clear, and only the completion entry carries the flag.
     - top tests ``learn_promote`` and ``learn_two_jobs`` (status beat and completion checked apart)
   * - DM9
     - A corrupted entry is dropped on every lookup and every learner run abandons it, so the codeword never gets a mask again. A flip of the valid bit makes the entry silently absent.
     - low
     - Fixed for a corrupt entry: a learning job that reads it corrupt twice rebuilds it from its own evidence (RB1, RB2). Not fixed for a flipped valid bit, which still makes the entry absent until a learning job with evidence writes a new one from empty, nor for a corrupt entry of a codeword that has no successful learning job, which stays dropped at every mask-step lookup.
     - top tests ``rebuild_corrupt_entry`` and ``rebuild_wrong_key``, learner test ``learn_unit_rebuild``, cache test ``cache_rebuild``. The flipped valid bit is listed in the known issues.
   * - DM10
     - A promoted slot never sees evidence against it, so a position whose reads agree with the decoded data in every job stays masked for ever.
     - low
     - Not fixed. Reliable reads that match the data and differ from the stuck value could clear the count.
     - listed in the known issues. Top test ``learn_matching`` checks that such slots only age, promoted or not
   * - AR1
     - The decoder text said that X writes trail the APP writes by the decision latency, while the hazard timing gives them the same cycle.
     - low
     - The same-cycle timing holds with a one-cycle margin, because the next pass's first write comes after the decision. The text was made one rule.
     - decoder tests ``dec_positions`` and ``dec_flip``
   * - AR2
     - The decoder text said that the team's matrix never stalls, but a frame that ends early leaves passes draining whose columns the next frame's first layer may share.
     - low
     - The specification and the known issues say that the matrix stalls only at a frame switch after an early end. The throughput budget still holds.
     - ``dec_throughput`` (no stall at the limit), ``flow_hazard_top``
   * - AR3
     - The decoder ended 6 of 1,000 frames of each FER seed with success on the complement of the word sent, a codeword because every row has even weight. Check-node magnitudes of up to 15 let the four messages of a column reach 56 against an APP limit of 31 (60 at offset 0), so a clipped APP could hold a channel share of -29, and a converged frame whose messages shrank drifted to the complement.
     - high
     - The magnitude of Q is saturated to 7, so four messages add up to at most 28 and a clipped APP keeps at least 3 of channel value with its own sign. The top-level testbench and the FER runs check the syndrome of every successful decode.
     - decoder test ``dec_miscorrection``, ``make fer`` and ``make mask-fer`` (no success on another word)
   * - RZ1
     - The reduced-size section of the interface note sat inside the DRAM port section, so the burst, ID and reset rules of the DRAM port read as rules of reduced builds only.
     - medium
     - The section follows the DRAM rules.
     - a read of the interface note's section order, since no test can show it
   * - RZ2
     - The specification fixed the information block at 4,096 bytes and the data packet at 256 beats, which do not exist at Z = 16.
     - medium
     - The block is 16 Z bytes with the CRC-32 in its last four, and the data and erased packets have Z beats.
     - top tests ``smoke_z16`` and ``learn_promote_z16`` (output packets and CRC at Z = 16 against the model)
   * - RZ3
     - The lifting rule still read (r + s) mod 256, so at Z = 16 a shift of 20 named lane 20 of a 16-lane column.
     - medium
     - Rows run from 0 to Z - 1 and a shift is taken mod Z, which is what the rotator does with the low bits.
     - top tests ``smoke_z16`` and ``learn_promote_z16`` (decodes at Z = 16 against the model)
   * - RZ4
     - The entry check bounded positions by 36,864 at every size, so at a reduced size an entry with a larger position would pass and be expanded out of range.
     - low
     - The check bounds positions by n = 144 Z, as the entry check of the cache does.
     - learner unit tests at Z = 16 and 32; no cache test at a reduced size
   * - AR4
     - The clipping bound of AR3 assumes column weight 4, but the matrix checks accept a column in five layers, for which a clipped APP can again hold a channel share of -4.
     - low
     - The matrix check refuses a column in more than four layers (code 6, judged after the scan), which the requirements' column weight of 4 allows.
     - top test ``regs_matrix_errors`` (code 6, and codes 1 and 5 ahead of it), and the valid matrices of ``regs_matrix_load`` and ``regs_random`` at most four edges a column
   * - SR1
     - The sense-request acceptance now reaches the slot table a cycle late. Worked through back-to-back requests with ready high and low, a request in the cycle of a reset or flush, and the generation wrap, the interface note and the specification agree.
     - none
     - No fault. The port offers at most one request every two cycles, which is negligible next to a read of 288 beats or more.
     - scheduler checker assertions ``accept_recorded``, ``one_held_slot`` and the top tests ``flow_stress`` and ``flow_generation_wrap``
   * - CW1
     - With the column-weight rule, the text said codes 5 and 6 are checked after the scan and code 1 at its end, which can be read with code 1 last. A matrix of 640 entries with 15 closed layers and an unused column then reports 1 or 5.
     - low
     - The interface note says code 1 is judged when the scan ends, ahead of codes 5 and 6.
     - top test ``regs_matrix_errors`` (code 1 on 640 entries whose columns reach five layers, code 5 with columns in five layers)
   * - CW2
     - The text did not say which entry of a long layer fails the size rule, nor whether the entry rules apply to a trailing run that never closes, so a layer of 60 edges with a bad column at its 55th edge could report 2 or 3.
     - low
     - The interface note says a layer fails at its 49th edge, and rules 2 to 4 apply to a trailing run.
     - the register model's rule, checked on every commit of the register tests. No test places a later fault in a long layer or a trailing run.
   * - FP1
     - A lookup waits on the scheduler's defect port while its job ends. The cache takes it in a cycle in which the slot's next job loads its own lookup, so the slot is live again in the next cycle and the cache holds two lookups of one slot. The stale one is dropped only by its generation.
     - low
     - The scheduler passes over the slot of the port's request until the cycle after that request is taken, so the slot is not live in that cycle and the cache drops the stale lookup before the next one arrives.
     - formal proof ``job_scheduler-lookup`` (``one_lookup_per_slot``) and top test ``defect_stale_on_port``
   * - RB1
     - A good entry is evicted, and the learner's fill of it gets one bad beat (an error response, or a bit flipped on the bus) while the DRAM copy is good. A rebuild from empty overwrites the good copy, so a page that needs its mask loses it for good, and the statistic counts a corruption that never happened.
     - high
     - The learner rebuilds only when a second read, with OKAY on every beat, finds the entry corrupt again. A read with an error response abandons the run as before, and a second read that passes is used as it is.
     - top test ``rebuild_bad_beat_no_rebuild``, learner test ``learn_unit_rebuild``, cache test ``cache_rebuild``
   * - RB2
     - After a failed fill its line and miss-status register are released. Another slot's lookup of the same key opens a new fill while the learner commits its rebuilt entry, and AXI does not order that read against the write, so the key ends in two ways, or the next learner run reads the corrupt copy and rebuilds again.
     - medium
     - The second read that decides a rebuild leaves its line allocated to the address and held by the learner, and the rebuilt entry is committed through it under the ordinary commit rule. Lookups of the address join it and wait for the write, so the key never sits in two ways and no read meets the write.
     - top test ``rebuild_meets_lookup_prefetch``, cache test ``cache_rebuild``, and the cache checker's ``line_unique`` (one address in one way at most) and rebuild assertions
   * - RB3
     - The rule that a commit starts only after every waiting owner has been served, read as written, includes lookups joined to a rebuild line, which wait for the rebuild's own write response, so the commit would never start.
     - medium
     - The rule names the owners of the fill. Lookups joined to a write-back or a rebuild line wait for the write response and never hold up a commit, which is what the RTL does.
     - cache test ``cache_rebuild`` (a lookup joins the rebuild line before the commit), top test ``rebuild_meets_lookup_prefetch``
   * - RB4
     - A read with a beat that is not OKAY, whose header has the valid bit clear, was both absent (valid bit clear, no other check) and a read error, and as absent it would let the learner write over the entry from empty.
     - medium
     - The read error is judged first, and the valid-bit rule applies only to a burst with OKAY on every beat and ``RLAST`` on the 17th.
     - cache test ``cache_rebuild`` (an error beat on a cleared entry gives ENTRY_BAD and MASK_BAD)
   * - RB5
     - The corrupt case was defined twice, once without the misplaced ``RLAST``, and ``DEFECT_BAD`` did not name a misplaced ``RLAST``.
     - low
     - The rebuild refers to the definition under Lookup outcome, and ``DEFECT_BAD`` counts a misplaced ``RLAST``.
     - cache test ``cache_rebuild`` (a misplaced ``RLAST`` in the second read abandons)
   * - RB6
     - How a fill ends when ``RLAST`` is misplaced was not given, so a burst with an early ``RLAST`` could be read as ended or as still running.
     - medium
     - A fill ends at its 17th beat whatever ``RLAST`` says and reports a read error. Fewer or more than 17 beats break the AXI4 burst length, which the cache does not detect, as the specification says.
     - cache test ``cache_rebuild`` and the cache checker's answer timing, which counts 17 beats a burst
   * - RB7
     - The interface note defined ``DEFECT_MISSES`` as lookups and prefetches that issued a read, while the re-read after a failed write-back counts too, and two counts in one cycle would break the rule of one event a cycle.
     - low
     - ``DEFECT_MISSES`` counts every DRAM read issued, and a re-read never falls in the cycle of a miss, because the tag stage allocates nothing in that cycle.
     - cache test ``cache_wb_error`` (the re-read counts once)
   * - RB8
     - The interface note said that a lookup while the learner holds a line before its commit sees the old entry, which a lookup of a rebuild line does not.
     - low
     - The row excepts a rebuild line, whose lookups wait for the write response.
     - cache test ``cache_rebuild``
   * - AP1
     - A write to ``IRQ_ENABLE`` has its setup phase in cycle n and its decode cycle in n + 1, and ``rst_n`` is sampled low at the end of n + 1 only. The master still holds the transfer in the first cycle after reset, and the note gave it no outcome: registered again, dropped with or without ``pslverr``, or never registered. A reset in the last cycle, whose ``pready`` is set at the end of the decode cycle, was just as open.
     - high
     - The block forgets a transfer in whichever cycle the reset falls, keeps ``pready`` low in every reset cycle and applies no write whose last cycle is a reset cycle. A request still held in the first cycle after reset is registered there and completed as a new transfer on the state after reset. The note gives this as one rule for transfers started during reset and cut by it. The register file's checker bounded the wait states from the first access cycle, which such a window read exceeds by one, so its bound now starts a cycle later.
     - top test ``regs_reset_cut`` (a reset in every cycle of a write, a read, a submit and a window read), and the random resets across transfers of ``regs_reset``
   * - AP2
     - The first cycle after reset was not tied to a clock edge, so ``sense_flush_req`` and the registration of a held APB request could be placed a cycle apart.
     - medium
     - The note defines a reset cycle by the rising edge that samples ``rst_n`` low, and the first cycle after reset as the one that begins at the last such edge, and uses it for both.
     - top tests ``regs_reset_cut`` (``sense_flush_req`` low in the reset cycle and high in the next, accesses whose setup phase is the first cycle after reset) and ``regs_reset``
   * - AP3
     - A matrix window read refused because the block is busy matched both rows of the wait-state table, 1 for an access that ends with ``pslverr`` and 4 for a window read.
     - medium
     - A refused window read takes one wait state. The table gives 4 only to a window read that ends without ``pslverr``.
     - the register model's wait states, compared on every transfer of the register tests (refused window reads in ``regs_matrix_errors``, ``regs_dr7`` and ``regs_busy_errors``), and the checker's ``register_one_wait_state``
   * - AP4
     - Only four writes had a cycle of effect. Whether ``irq`` follows an ``IRQ_ENABLE`` write in its last cycle or after it, and when ``MATRIX_COMMIT`` sets ``CHECKING``, was open, so a ``MATRIX_STATUS`` read right behind a commit could find ``CHECKING`` and ``VALID`` clear with the old ``ERROR``, which looks like a failed check.
     - medium
     - Every accepted write takes effect at the edge that ends its last cycle. ``irq`` follows from the next cycle, and the commit sets ``CHECKING`` and clears ``VALID`` at that edge, so the read right behind it finds ``CHECKING`` set.
     - top tests ``regs_write_effect`` and ``regs_matrix_errors`` (status read right behind a commit)
   * - AP5
     - The decode-cycle rule held for reads and writes alike, so an event in the decode cycle of a ``STAT_CLEAR`` or a W1C clear was not seen by it, while the clears act at the end of the last cycle. Whether a ``TID_DROPS`` event in that decode cycle survives the clear was open.
     - medium
     - The decode-cycle rule decides refusals and read data. A clear acts at the end of its last cycle and clears every event up to it, the decode cycle included. An event in the last cycle sets its ``IRQ_STATUS`` bit against the clear and is not counted by a statistic.
     - top tests ``regs_meet_stat_clear`` and ``regs_meet_irq_clear``, which sweep the clear across the event
   * - AP6
     - It was not said whether the 4 wait states of a window read are an exact number that tests check.
     - low
     - The note says both numbers are exact, and that firmware should still not rely on the window-read number, which follows the read latency of the matrix RAM.
     - the register model's wait states on every transfer that saw no reset, and the checker's ``window_read_latency``
   * - AP7
     - The decode cycle was defined twice, once in words that read as the second cycle after the setup phase. The rule for a transfer started during reset stood under Reset and under APB registers, and a row of Requests that meet (a take in the decode cycle of a ``JOB_SUBMIT``) repeated the decode-cycle rule.
     - low
     - Each rule is given once, under APB registers, and the row is removed.
     - a read of the interface note, since no test can show it. The take stays covered by ``regs_meet_take_submit``.
   * - AP8
     - ``STATUS.SENSE_FLUSHED`` was listed but never defined. This lies outside the APB change.
     - low
     - The bit is clear from the first cycle after reset until the cycle in which ``sense_flush_req`` drops, and set from then on.
     - top test ``regs_reset_values`` (``STATUS`` with the flush held and after it), and the flush poll of every register test that lets the flush end
   * - MW1
     - Waiting fill owners were served lowest slot first. When slots 0 and 1 run jobs that start at the mask step and whose reads end in error soon after their mask results, each slot takes its next job during the other's expansion, and that job's lookup becomes a waiting owner after slot 2's and goes ahead of it. Slot 2 then waits 231 cycles more for each such job, and its mask result has no bound (9,934 cycles from its fill's last beat in ``mask_wait_highest`` of ``make test``, against 717).
     - high
     - Waiting owners of the slots are served in the order their transactions ended at the tag stage, the lowest slot first within a cycle, and the bound of 717 cycles holds with no addition for later owners.
     - top tests ``mask_wait_highest``, ``mask_wait_just_in_time`` and ``mask_wait_middle`` (every waiting lookup within 717 cycles), the cache checker's ``mask_result_bound`` and formal proof ``defect_serve-bound``
   * - SO1
     - Jobs in slots 1 and 2 look up key K while the learner's write-back of K for the job in slot 0 waits for its response, which the DRAM port lets come late enough (some 2,000 cycles) for the job in slot 1 to complete OK with learning enabled. The OKAY response ends the write-back in cycle T, and slot 1 is served first, from T + 1 to T + 231. The learner then takes slot 1's job, hits the line and commits a new entry into it. Lookups joined to a write-back never hold up a commit, and only the owners of a fill are protected from one, so slot 2 reads the entry its write-back wrote or the new one before that one's write response, depending on the learner's speed, which the specification does not give. The mask, the mask-applied flag and the decode of slot 2's job are then undefined, and after an error response to the second write slot 2 has used an entry that DRAM never held.
     - medium
     - The RTL already held the commit. Every waiting owner whose transaction has ended counts as a reader of the learner's held line, whether it joined a fill, a write-back or a rebuild line, and the commit waits for readers. Slot 2 therefore reads the entry its write-back wrote. The specification now says so, and keeps the rule that owners waiting for a write response never hold up the commit they joined.
     - cache test ``cache_wb_owner_commit`` and the cache checker's ``commit_after_owner``, which both fail on a copy of the RTL that leaves write-back owners out of the readers
   * - SO2
     - The expander is idle, a fill with an owner in slot 2 ends at the tag stage in cycle T, and in cycle T the lookup of slot 0 hits a valid line. The specification says only that a hit decided in the cycle of the end can go first, so either expansion may run first. The two results then come 231 cycles apart in either order, which can decide the order of the two jobs' output packets and completions. The interface note's table of requests that meet has no row for lookups that meet at the expander, for this case or for the order of waiting owners.
     - low
     - The RTL starts the hit decided in the cycle of the end, because the owner's record is marked ready a cycle later. The specification now says that the order between that hit and the waiting owners is free, and the interface note's table of requests that meet has rows for this case and for the order of waiting owners at the expander.
     - a read of the specification and the interface note, since no test can show a freedom. The cache testbench takes results in either order, the owners' place ahead of a later hit is covered by ``cache_meet_fill_hits``, and formal proof ``defect_serve-bound``, whose lookups are free inputs, holds the bound of 717 cycles with such a hit.
   * - SO3
     - A lookup of slot 1 joins a learner write-back that ends with an error response at the tag stage in cycle T1 and is served as a miss by a re-read that ends in cycle T3. A lookup of slot 2 joins a fill that ends in cycle T2, between T1 and T3. Waiting owners are served in the order their transactions ended, and the write-back did end in T1, so slot 1 can be read as the older owner. The expander would then wait for the re-read, whose DRAM latency has no bound, and slot 2 would miss its 717 cycles. The bound's closing sentence suggests that the re-read's end was meant, but the text does not say which end places the owners of a failed write-back or rebuild line.
     - low
     - The RTL places these owners by the end of the re-read. An error response does not mark them ready, and their records rise to ready with the re-read's fill end, when their age is written. The specification now says that they take their place by the end of the re-read.
     - cache test ``cache_wb_reread_order`` (slot 2 served before slot 1, with both ready when the first is chosen), which fails on a copy of the RTL that serves ready owners lowest slot first
   * - SO4
     - The last bullet of section Cache still says that the cache serves one lookup at a time in the order they were accepted. A lookup of slot 2 accepted in cycle 100 joins a fill that ends in cycle 3,000, and a lookup of slot 0 accepted in cycle 900 joins a fill that ends in cycle 950. By the new rule slot 0 is served from cycle 951. By that bullet slot 2 goes first, and slot 0 waits for the later fill and misses its 717 cycles. A hit accepted after a joined lookup would be held up the same way, against the first bullet of section Cache.
     - low
     - The bullet now says that the tag stage decides on one lookup at a time in the order the address stage accepted them, and that a lookup that joins a transaction is served in the order of waiting owners, which can put it behind a lookup accepted after it. Its last sentence, which said that the commit never waits on a lookup, now says that a commit waits only for owners whose transactions have ended.
     - a read of the specification. The serving order is covered as for MW1 and SO3.
   * - OW1
     - SENSE_TIMEOUT is small and 64 reads of slot 0 time out before their packets start, so every generation is owed and the last one, 5, is owed too. While the slot's next request steps past 40, the late packet of 20 starts. The specification said both that such a generation stays skipped and that the request waits until a late packet clears one, so read as written the request never goes out. It did not say which generation the request then carries, and one reading gave back the last one.
     - high
     - No fault. The slot checks the ring round and round, one generation every two cycles, takes the first free one it reaches and never its last one. The specification now says so, and the interface note bounds the wait at 130 cycles from the handshake of the late first beat, reached when the packet starts just as its generation is passed over.
     - top tests ``tid_all_owed`` and ``tid_ring_after_all_owed``, and the scheduler checker's ``generation_steps`` and ``request_not_owed``
   * - OW2
     - A first beat in the cycle the read's timer ends, or held back by the receiver until then, had no outcome, and a started packet was not defined. The read could go on, time out with its packet started, or time out with the packet late, and with the owed bit set and cleared in one cycle it could stay owed until reset.
     - medium
     - No fault. A packet starts when its first beat is taken, in the first cycle after its handshake with ``s_sense_tready`` high. A beat taken in the timeout cycle wins. A handshake in that cycle, or a first beat still held back then, makes the packet late, and the identifier is owed only in the next cycle, in which that beat is taken and dropped. A beat with the identifier of an armed read is never dropped, so the bit is never set and cleared in one cycle. The specification gives the timer in cycles from the acceptance and the handshakes.
     - top tests ``tid_expiry_first_beat`` and ``flow_timeout_edges``, the receiver checker's ``owed_set_by_timeout`` and ``owed_cleared_by_first_beat``, and formal proof ``sense_rx``
   * - OW3
     - The last generation of slot 0 is 5 and 6 is owed. The slot starts to wait in cycle W and finds 6 owed, and the late packet of 6 starts in W or W + 1. The request carries 6 or 7, and the text gave no rule that a testbench could check.
     - medium
     - No fault. The choice rests on a registered owed bit and a skip needs the bit still set, so the outcome turns on the cycle in which the slot starts to wait, which the ports do not show. The interface note leaves the choice free and gives the rules to check instead: never the last generation, never an identifier owed while it is offered, and only generations owed since the slot's last acceptance passed over.
     - the reference model's generation check on every request of the top tests, ``tid_late_random`` most of all, and the scheduler checker's ``generation_steps``, proved in ``job_scheduler-ownership``
   * - OW4
     - The text did not say whether a slot that is still stepping past owed generations, or waits with all of them owed, holds off higher slots under the rule that waiting slots are served lowest slot first.
     - medium
     - No fault. Only a slot that holds a free generation takes part in the choice of the request register, which the specification now says.
     - top tests ``tid_stepping_other_slot`` and ``tid_all_owed`` (six jobs of slots 1 and 2 end while slot 0 waits)
   * - OW5
     - A beat of slot 0's packet is taken and slot 1 is armed so that both timers end in one cycle while slot 0's packet stalls. With one event a cycle at most, ``TIMEOUT`` could count 1 or 2.
     - medium
     - No fault. Each read that ends is reported in a cycle of its own and counted there, so ``TIMEOUT`` counts 2. The interface note now says so.
     - top test ``tid_two_timeouts``
   * - OW6
     - A controller model that never sends the packet of a timed-out read leaves its identifier owed until reset. After 63 such reads in one slot the slot's job waits for good with ``STATUS.BUSY`` set, nothing at the registers shows why, and the text did not say so.
     - medium
     - Not a fault of the block, because the controller must answer every request. The interface note now says that this holds for a timed-out read too, that the slot then waits until a reset whose flush recovers it, and how a timeout test must be built.
     - top test ``tid_all_owed`` (the wait with 63 owed generations), and the receiver checker's ``owed_set_by_timeout``, which finds no owed identifier after any reset of the top tests. No test waits for good.
   * - OW7
     - The receiver's entry list and the reset list left out the owed generations, and the text said that owed generations do not appear at the port, while late packets still arrive on ``s_sense_tid``.
     - low
     - Both lists name the owed generations, and the interface note names ``sense_req_tid``.
     - a read of the specification and the interface note, since no test can show it
