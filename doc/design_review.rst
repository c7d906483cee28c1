Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. A second review of the plan added four more cases. Every fault below is fixed in the specification, and the last column names the test or run that covers it.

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
     - decoder test ``dec_flip``, and the syndrome check on every declared success in the decoder testbench
   * - DR3
     - A job whose first step is mask-assisted gets a slot that still holds another codeword's planes and decodes them under its own tag.
     - high
     - The mask step uses only this job's own 3-bit read and issues one if none is held. A submit with the first step after the last is refused.
     - top tests ``flow_mask_start`` and ``defect_slot_reuse``
   * - DR4
     - The learner rewrites a cache line in place while the mask expander streams it for another job on the same codeword, so the expander sees old and new slots mixed.
     - medium
     - The learner builds in a private buffer and commits atomically, after current readers, while new readers wait.
     - not built yet, the test is in the test plan
   * - DR5
     - At a high error rate every job yields more than 64 evidence positions, so only low positions are kept and stuck cells in high columns are never learned.
     - medium
     - Known positions always count, new ones start at a scan column that advances per job, unpromoted slots age out, and overflow keeps promoted, then higher count, then younger, then lower position.
     - not built yet, the test is in the test plan
   * - DR6
     - A sense request times out, the slot is reused, and the late packet of the old request carries the identifier the new request expects.
     - high
     - The identifier is {slot, generation}, the generation steps on every request, and a packet whose identifier is not outstanding is dropped.
     - top test ``flow_timeout``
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
     - The magnitude of Q is saturated to 15 before the minimum, so check-node magnitudes are 4 bits.
     - decoder test ``dec_full_limit``
   * - DR10
     - Offset min-sum at these widths failed 7.5 times as many frames as floating-point BP at one operating point, and the FER target had no reference or operating point.
     - medium
     - The reference is flooding sum-product on exact region LLRs, the operating point is chosen from its own sweep, and a fixed-point study sets offset and table scaling first.
     - ``make fer`` and the fixed-point study in the channel model note (the target is missed, see the known issues)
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
     - not built yet, the rule is in the specification and the test in the test plan
   * - R4
     - With column weight 4 every binary column of the parity part has four ones, so its rows add to zero and it can never be inverted. The planned encoder cannot exist.
     - high
     - The generator requires parity rank 4,095, fixes one parity bit at zero and encodes with the remaining system.
     - the code generator's rank check, and the syndrome check of every encoded word
