Bisect-LDPC specification
=========================

Bisect-LDPC is the soft-decision read-recovery path of an SSD controller. Firmware submits a read job over APB. The engine asks the flash channel controller for sense data, decodes the codeword with a layered offset min-sum decoder, escalates through stronger reads when decoding fails, and returns corrected user data on an output stream. A DRAM-resident defect table, cached on chip, supplies a mask of known stuck cells for the last escalation step, and a learner updates that table from codewords that decoded cleanly.

The ports, registers and packet formats are in the interface note. This note gives the behaviour behind them, completely enough to build a bit-exact reference model.

Design overview
---------------

.. code-block:: text

               APB4                      sense req        sense data (AXI4-Stream)
                |                           ^                    |
        +-------v------+   job/cpl   +------+--------+   arm  +--v---------+
        | bs_apb_regs  |<----------->|bs_job_scheduler|<------>| bs_sense_rx|
        +--+-------+---+             +--+----+----+--+  done  +-----+------+
           |cfg    | matrix             |    |    |                 | H S1 S2 D
           v       v               dispatch  |  lookup (defect)     v
        +--+-------+---------+      result   |    |         +-------+--------+
        |  bs_ldpc_decoder   |<--------------+    |         | bs_slot_buffer |
        |  bs_llr_mapper     |<---------------------------->| 3 slots x 6    |
        +--------------------+  H S1 S2 M in, X out   |     | planes         |
                                                      |     +--+----+----+---+
        +--------------------+   drain                |        |    |    |
        |bs_output_formatter |<--------(scheduler)    |        | X  | M  | H S1 S2 D X
        |  CRC-32, status    |<------------------------------- +    |    |
        +---------+----------+                        v             |    |
                  |                         +-----------------+     |    |
                  v                         | bs_defect_cache |-----+    |
           data out (AXI4-Stream)           | mask expander   |          |
                                            +--+----------^---+   +------+-------+
                                               | AXI4     |       |bs_stuck_learner|
                                               v DRAM     +-------+--------------+

The engine holds three slots. A slot holds everything of one active job: its hard and soft read planes, the read-disagreement plane, the stuck-cell mask and the decoded word. The receive stream, the decoder and the output drain can therefore work on three different slots at once without port conflicts.

Code and number formats
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - circulant size Z
     - 256, set by ``BS_Z`` and followed by every unit, reduced to a power of two from 16 to 128 only for layout and formal (the interface note gives the port changes)
   * - base matrix
     - 16 layers, 144 block columns, column weight at most 4, up to 640 circulants (edges) in the matrix window, loaded over APB
   * - codeword
     - n = 144 Z bits, information in block columns 0 to 127 (k = 128 Z), so n = 36,864 and k = 32,768 at Z = 256
   * - information block
     - 16 Z bytes, the user bytes followed by their CRC-32 (4,092 and 4,096 bytes at Z = 256)
   * - bit position
     - bit (c, j), lane j of block column c, is position Z c + j
   * - channel LLR
     - 4-bit two's complement, -7 to 7, positive means bit 0, zero means erased (a table entry of -8 is reserved and decodes as given under Arithmetic)
   * - APP value
     - 6-bit two's complement, -31 to 31, saturating
   * - check-node magnitude
     - 3 bits, the magnitude of Q saturated to 7
   * - clock
     - one domain, 480 MHz, one synchronous reset

The team's own code is generated once by a seeded script and loaded by the testbenches. Every block column has weight 4, every layer has an even number of circulants, so the all-ones word is a codeword, and the lifted graph has no 4-cycle. Because every column has even weight, the 4,096 parity rows of block columns 128 to 143 always add to zero, and the parity part has rank 4,095 at best. The generator requires exactly that rank, and the test encoder fixes one parity bit at zero and solves the remaining system.

Job flow
--------

A job names a tag, a key (die, block, page and codeword), a page type, a first and a last escalation step and a learn enable. The steps, in order, are hard retry, 2-bit soft, 3-bit soft and mask-assisted. A job runs its steps from the first to the last until one decodes.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Step
     - Read
     - Decode
   * - hard retry
     - hard
     - hard table, limit ``ITER_LIMITS.HARD``
   * - 2-bit soft
     - 2-bit soft
     - 2-bit table, limit ``SOFT2``
   * - 3-bit soft
     - 3-bit soft
     - 3-bit table, limit ``SOFT3``
   * - mask-assisted
     - none when the job holds a 3-bit read, else 3-bit soft
     - 3-bit table with the stuck-cell mask, limit ``MASK``, also when the planes are decoded with the mask off

Slots
~~~~~

1. The job at the head of the queue is taken when a slot is free and the reset flush has ended. It gets the lowest-numbered free slot. A job taken never waits for another job.
2. Every sense request of a slot carries a 6-bit generation number, and the request identifier is {slot, generation}. The slot's last generation is zero after reset. A slot that waits to send a request checks the generations in ring order, from the one after its last and wrapping from 63 to 0, one every two cycles, and takes the first that is neither owed (see Sense receiver) nor its last one, so the first request after reset carries 1. The slot goes round the ring as often as it needs. A generation passed over because its late packet had not started yet is taken on a later round unless another is found free first. While every generation but the last is owed, the request therefore waits until the first beat of a late packet clears one, and the slot takes the first cleared generation it reaches, at most one round later. The last generation is never taken. Only slots that hold a free generation take part in the choice of the request register, lowest slot first, so a slot that is still checking holds up no other slot. The scheduler arms the sense receiver for that identifier in the cycle the request is accepted, and the slot starts reading in the next cycle. The request register is loaded only while it is empty, and it stays empty in the cycle after an acceptance, so a new request is offered two cycles after the last one was accepted at the earliest. Defect lookups and prefetches are given under Mask step.
3. The receiver fills the slot's planes. On the first read of a job it also counts the zero bits of H. A first read that ends without error and counts at most ``ERASED_THRESHOLD`` zero bits completes the job as erased, without a decode. Its completion reports the first step and 0 iterations.
4. A read that ends with an error (truncated, overrun, timeout) completes the job with that status. The slot is freed after the status packet.
5. When the read has ended, and for the mask step when the M plane is built, the slot is ready. Ready slots are dispatched to the decoder in the order they became ready.
6. A decode that succeeds is checked by the CRC-32 pass over X. A pass sends the data packet and completes the job OK. A CRC mismatch sets the job's CRC-failed flag and counts as a decode failure of the job, although the decoder's own statistics count it as a successful decode (``DECODES`` and ``CRC_FAILS``, not ``DECODE_FAILS``).
7. A decode failure moves the job to the next step, whose read reuses the slot. After a failure in the last step the job completes as uncorrectable.
8. After the output packet of a job has been sent, its completion entry is pushed. A full completion queue holds the slot until there is room. The slot is then free.

Slots that wait for the output formatter are served in the order they asked, lowest slot first among those that asked in the same cycle. The CRC check and the data packet are two requests, so after a passing check the slot queues again behind slots that asked meanwhile. Completion entries are pushed in the order the output packets finished. The learner runs after the output packet of a job that completed OK and before its completion entry is pushed, so while it runs the completion entries of jobs whose packets ended later wait behind it.

Mask step
~~~~~~~~~

The mask step decodes this job's own 3-bit planes with the stuck-cell mask of the codeword. Nothing left in a slot by an earlier job is ever used.

- When a job whose last step is mask-assisted or whose learn enable is set is taken, the scheduler sends a prefetch for its key, so that the entry is usually in the cache before it is needed. A prefetch has no result.
- When the 3-bit read of a job whose last step is mask-assisted is loaded into the request register, the scheduler sends a lookup for the job's key, tagged with the request's {slot, generation}. This read is either the read of the 3-bit step or the read of a job that starts at the mask step. No later read of the job follows it, so the tag stays current until the job leaves its slot.
- The lookup is live from then until its result arrives or the job leaves the slot. The cache drops every lookup it holds for a slot, wherever it waits, in any cycle in which that slot's live bit is low, and reports nothing for it. A slot's live bit is low for at least one cycle between two jobs. A lookup can still wait on the scheduler's port when its job leaves, and it stays there until the cache takes it. The scheduler sends no request of a slot until the cycle after the port's request of that slot is taken, so a stale lookup always finds its slot not live in the cycle after it is taken, and the cache drops it before the slot's next lookup can arrive. The cache therefore never holds two lookups of one slot, and a generation that has wrapped cannot match a stale lookup. The cache writes the M plane of a slot only while the lookup with that slot's current generation is live, judged on the live bit of the same cycle, and the scheduler ignores a result presented in the cycle its job leaves the slot, so a stale lookup never touches another job's planes (DR8).
- The result is MASK_BUILT when the entry is present and holds at least one promoted position among its used slots, and the M plane then holds exactly those positions. It is MASK_NONE when there is no entry or no promoted position, and MASK_BAD when the entry was dropped by its checks or DRAM answered an error. MASK_BAD sets the job's defect-bad flag when it arrives before the slot asks the output formatter for the job's packet. A later result is not reported, so the status beat and the completion entry always agree.
- A job that fails its 3-bit decode, or whose 3-bit decode fails the CRC-32, moves to the mask step. On MASK_BUILT the slot is ready at once and decodes the same planes with the mask. On MASK_NONE or MASK_BAD the mask step is skipped, because the planes have already failed unmasked, and the job completes as uncorrectable. Its completion reports step 3 with the iteration count of the 3-bit decode. While the result is outstanding the slot waits for it.
- A job that starts at the mask step first issues a 3-bit read. Its slot is ready when the read has ended and the result has arrived. On MASK_BUILT it decodes with the mask, otherwise it decodes the planes with the mask off, because they have not failed unmasked yet.
- The mask-applied flag of a completion is set when the job's last decode used the mask.

A hit on a valid line writes the M plane while the sense stream or the 3-bit decode is still running, so on such a hit the mask step starts as soon as the 3-bit planes are ready for it and adds no cycle to the LLR stream. Only a miss, a lookup that joins a fill, a write-back or a rebuild in flight, or, behind a lookup that waits for a way or a register, a later lookup can delay the mask step.

Sense receiver
--------------

The receiver takes the sense data stream and writes each accepted packet into the planes of its slot. It holds one entry per slot: armed, generation, read mode, first-read flag, beat count, timer and the slot's owed generations.

- A beat is taken in the first cycle after its handshake in which ``s_sense_tready`` is high, which is the next cycle unless the receiver holds the beat back. A packet starts in the cycle its first beat is taken.
- A packet is matched on its first beat. It is accepted when its identifier equals {slot, generation} of an armed slot. Otherwise, and always when the slot field is 3, every beat up to and including its ``TLAST`` is dropped, and ``TID_DROPS`` counts the packet once.
- Beat b of an accepted packet writes plane b div 288 (H, S1, S2), block column (b mod 288) div 2, lanes 128 (b mod 2) to 128 (b mod 2) + 127. A packet is expected to carry 288, 576 or 864 beats for hard, 2-bit and 3-bit reads.
- A ``TLAST`` before the expected last beat ends the read as truncated. The planes are left partly written.
- A packet that has no ``TLAST`` on its expected last beat ends the read as overrun. The beats after the expected last one are dropped up to the ``TLAST``, and the read ends when that ``TLAST`` arrives unless the timer ends it first as timed out.
- Each armed slot has a timer, which starts in the cycle after the request is accepted and starts again in every cycle in which a beat is taken for the slot's packet, including the dropped beats of an overrun. The read times out in the cycle ``SENSE_TIMEOUT`` cycles after the timer last started, unless a beat of its packet is taken in that cycle, and the slot is disarmed. With no beat held back, a read thus times out when ``SENSE_TIMEOUT`` cycles follow the acceptance, or the handshake of a beat of its packet, without a handshake of its next beat. A first beat whose handshake falls in the timeout cycle, or that is still held back in it, is taken in the next cycle, so its packet is late.
- When a read times out, the rest of a packet of that slot already in progress is dropped up to its ``TLAST`` without counting in ``TID_DROPS``. When the packet had not started, its identifier is owed from the next cycle, because the controller still has to send it (interface note, section Sense requests). The scheduler issues no owed identifier, so the late packet matches no armed slot however many requests the slot has sent since. It is dropped up to its ``TLAST`` and counted once in ``TID_DROPS``, like any packet that matches no armed slot. The identifier is no longer owed from the cycle after the late packet's first beat is taken. A beat that carries the identifier of an armed read is never dropped, so an identifier is never made owed and cleared in the same cycle.
- On the first read of a job, D is written zero. On every later read, D is set where the new H bit differs from the H bit of the previous read: D = D | (H_old ^ H_new). Planes are written a whole 256-bit word at a time, so a read that ends early leaves the words it completed updated and the rest as they were. The job then ends with an error, so those planes are never used.
- Only H of a first read is counted for the erased check, and only a read that ends without error can be erased.
- ``s_sense_tready`` is low only while the receiver cannot write a beat into the slot buffer. A first beat is held back only when it is accepted for a read that is not the job's first, in the few cycles after the end of the previous packet of such a read in which that packet's reads of old H and D are retired. In the dropping cases beats are taken without stall.

A read ends, and the scheduler is told, only after every plane write of its packet has been done.

Slot buffer
-----------

Each slot has six planes of 144 words of 256 bits: H, S1, S2, D, M and X. Each plane sits on its own single-port RAM. Clients reach a plane by slot number: the receiver (H, S1, S2, D), the decoder read (H, S1, S2, M), the decoder write (X), the output formatter (X), the mask expander (M) and the learner (H, S1, S2, D, X). A read returns its data two cycles after the request and holds it until the client's next read. The scheduler never lets two clients use the same plane of the same slot in the same cycle, and a bound checker flags any collision.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Client
     - Reads
     - Writes
   * - receiver
     - H, D
     - H, S1, S2, D
   * - decoder read
     - H, S1, S2, M
     - 
   * - decoder write
     - 
     - X
   * - output formatter
     - X
     - 
   * - mask expander
     - 
     - M
   * - learner
     - H, S1, S2, D, X
     - 

An access outside these rights is ignored and flagged by the checker.

LLR mapper
----------

The mapper turns the planes of 256 lanes of one block column into channel LLRs in one cycle. The table is chosen by the job's page type and the read mode of its step. The index is H for a hard read, {H, S1} for a 2-bit read and {H, S1, S2} for a 3-bit read, with H the most significant bit. When the decode uses the mask, a lane with M set gets LLR zero, whatever the table says. The decoder reads only the planes its read mode uses (H, then S1 for 2-bit and 3-bit reads, S2 for 3-bit reads, and M only when the mask is used), because the other planes may hold another read's data. The tables reset to a symmetric default and are programmed by firmware from the channel model.

Decoder
-------

The decoder runs layered offset min-sum with self-correction on one frame at a time, one circulant (edge) per cycle across 256 lanes. A front end reads and a back end writes, and the two overlap across layers, so layer k+1 is read while layer k is written.

Arithmetic
~~~~~~~~~~

Conventions: a circulant of layer k at block column c with shift s connects check row r (0 to Z - 1) of layer k to bit (c, (r + s) mod Z). Only the low log2 Z bits of a shift are used, so a shift is taken mod Z. hd(v) is 1 when v < 0 and 0 otherwise, so a zero value decides 0. sat6(v) clamps v to [-31, 31].

The matrix RAM holds edges 0 to E-1 in schedule order. Layer k (0 to 15) is the k-th run of edges closed by an entry with ``last`` set, and the position p of an edge inside its layer counts from 0. The channel LLR L(c, j) is the mapper's output for bit (c, j).

The state of a frame is APP(c, j) for every bit, a record of min1, min2 (3-bit unsigned), idx (6-bit edge position) and the sign product S per layer k and row r, and a sign sgn(e, r) per edge e and row r.

A channel LLR enters the APP companded. E(n) is 0, 1, 2, 3, 5, 7, 10 and 14 for n = 0 to 7, and E(8) = 14, so a table entry of -8 enters as -14. The offset of steps 2 and 6 never takes a nonzero magnitude below 1: off(m) = max(m - offset, min(m, 1)).

Layer pass t (t = 0, 1, 2 and so on) processes layer k = t mod 16 in iteration i = t div 16. For every row r of layer k, with the layer's edges at positions p = 0 to d-1, each with column c_p, shift s_p, edge number e_p and bit b_p = (c_p, (r + s_p) mod Z):

1. a_p = APP(b_p), except on the first touch of column c_p in the frame (i = 0 and no earlier layer pass of this frame contains c_p), where a_p = E(abs(L(b_p))), negated when L(b_p) < 0. A masked bit (L = 0) enters as 0.
2. R_old_p = 0 when i = 0. Otherwise, with m = min2(k, r) when p = idx(k, r) and m = min1(k, r) otherwise, mag = off(m), and R_old_p = -mag when sgn(e_p, r) = 1, else mag.
3. Q_p = sat6(a_p - R_old_p), and |Q|_p = min(abs(Q_p), 7), except that |Q|_p = 0 when Q_p is erased. Q_p is erased when i > 0, its old message was not zero for certain, and its sign changed: z = min1(k, r) when p = idx(k, r) and z = min2(k, r) otherwise is not 0, and hd(Q_p) differs from S(k, r) ^ sgn(e_p, r), which is the hard decision of Q_p in the last iteration. Steps 2 and 3 read the record as it was before this pass.
4. Starting from min1 = 7, min2 = 7 and idx = 0, for p = 0 to d-1 in order: when |Q|_p < min1, then min2 = min1, min1 = |Q|_p and idx = p. Otherwise, when |Q|_p < min2, then min2 = |Q|_p.
5. S is the XOR over p of hd(Q_p), erased or not.
6. For every p, with m = min2 when p = idx and min1 otherwise, mag = off(m) and sgnR = S ^ hd(Q_p): R_new_p = -mag when sgnR = 1, else mag. Then APP(b_p) = sat6(Q_p + R_new_p) and sgn(e_p, r) = sgnR.
7. The record (min1, min2, idx, S) of (k, r) is stored.

An erased Q_p enters the check node as zero, so the other edges of the row get a zero message, while its own edge gets the message of the others. Because S counts the sign of every Q, S ^ sgn(e_p, r) gives back the old hard decision of every edge, erased or not, and no flag per edge is kept.

With magnitudes of at most 7, the four messages of a column add up to at most 28, below the APP limit of 31. A value clipped at 31 loses the part of the sum above 31, and what is left of the channel value in it is 31 less the column's messages, so it stays at least 3 and keeps the sign of the clipped value. With a limit of 15 the messages could add up to 60 at offset 0, and the channel's share of a clipped APP could fall to -29. When the messages of a converged frame then shrank, its bits turned one after another, and the frame could end on the complement of the word sent, which is a codeword because every row has even weight. The bound holds at every offset for every matrix that commits, because the matrix checks refuse a column in more than four layers.

The layer pass has zero parity when, for every row r, the XOR over p of hd(a_p) is 0. It flips when any write of step 6 gives hd(APP(b_p)) different from hd(a_p).

Termination
~~~~~~~~~~~

ok(t) holds when layer pass t has zero parity and does not flip. With ``EARLY_TERM`` set, the frame ends at the first t of at least 15 for which ok(t-15) to ok(t) all hold, and it succeeds. In every case the frame ends at t = 16 limit - 1, and it then succeeds only when ok holds for its last 16 layer passes. The iteration count reported is t div 16 + 1 for the last pass t.

On success the X plane holds hd(APP(c, j)) of every bit after the last pass. Within the window of 16 passes every column was written and no hard decision changed, and all 16 layers checked zero parity on those decisions, so X is a codeword. Success therefore always implies a zero syndrome. On failure the X plane is unspecified.

Pipeline rules
~~~~~~~~~~~~~~

The result is exactly that of processing the layer passes one after another as above. The pipeline keeps it so by these rules.

- A 144-bit scoreboard marks a column from the read of its edge until the write of that edge. An edge whose column is marked waits at the issue stage. Stalls happen only there. Every later stage carries a valid bit and always advances.
- Layers are atomic. Once the first edge of a layer pass has issued, all its edges issue, so every issued layer drains through the back end and clears its marks.
- The record of a layer is read once at the start of its pass and written once at its end. The sign of each edge is read with the edge and written with its write-back.
- A pass's X writes share the cycles of its APP writes (Hazard timing). The next pass's first write comes at least one cycle after the termination decision of this pass, so no X write of a later pass is ever made before the decision that drops it. Every edge write-back of a pass up to the ending pass writes the hard decisions of its column to X, in schedule order. When a frame ends, the queued X writes of its later layer passes are dropped, so X is exactly the word that the window checked.
- Frame switch: the layer pass in progress finishes issuing, then the next frame starts. Passes issued after the ending pass still drain through the back end without writing X. First-touch reads of the next frame obey the scoreboard too, which keeps the write order of every column.
- The result of a frame (slot, success, iterations) is reported only after every X write of that frame has been done.

Hazard timing
^^^^^^^^^^^^^

Cycles are counted at the issue stage, and an edge issues in the cycle it leaves the head of the fetch queue. For a layer pass of d edges whose last edge issues in cycle L, the edge at position p writes its sign in cycle L + 9 + p and its APP value and X bit in cycle L + 12 + p, whenever its own issue happened. Its column is marked from the cycle after its issue up to cycle L + 11 + p, so a later edge of that column can issue from cycle L + 12 + p. For example, when two consecutive passes share a column at positions p and p', and nothing else holds the second pass, its edge waits 11 + p - p' cycles when that is positive. The pass's record is written in cycles L + 9 to L + 12, and its decision under Termination is taken in cycle L + d + 11.

An edge at the head of the queue issues unless one of these holds it:

- its column is marked
- it is the last edge of a pass, and fewer than d cycles have passed since the last edge of the pass before it issued, d being the edge count of that pass. This also holds across a frame switch.
- it is the first edge of a pass of iteration 1 or later, and the pass's record has not been loaded. The record of pass t + 1 is read from the record RAM in the first four cycles from F + 3 in which the RAM is not written, where F is the cycle in which the first edge of pass t issued. The first edge of pass t + 1 can issue from the cycle after the fourth read.

``STALL_CYCLES`` counts every cycle in which a running frame has an edge at the head of the queue and does not issue it, except the cycle in which the frame stops. A cycle without an edge at the head is not a stall. The queue supplies one edge a cycle except in these cases:

- A start accepted in cycle D while the decoder is idle loads the frame in cycle D + 1, and its first edge is at the head in cycle D + 4.
- In the first frame after the decoder was idle, the queue learns the number of edges. When the edge that closes layer 15 issues in cycle X, the next edge is at the head in cycle X + 3.
- When a frame stops early with another frame waiting, the queue is fetched again from edge 0, unless the next pass of the stopped frame was of layer 0. The new frame's first edge is then at the head in cycle S + 3, and otherwise in S + 1, where S is the cycle in which the frame stops.

A frame at its limit stops with the issue of the last edge of its last pass, and a waiting frame is loaded in that cycle, so its first edge can issue in the next cycle. A frame that ends early, on the decision of pass t taken in cycle L + d + 11, stops in the first cycle from L + d + 12 in which no pass of it is partly issued. Passes whose first edge issued by cycle L + d + 11 are issued whole, and no later pass is. A waiting frame is loaded in the cycle the old frame stops. The new frame's edges obey the marks left by the passes still draining, but no record wait applies until its pass 16.

Budget
~~~~~~

At 10 iterations a frame of 576 edges needs 5,760 issue cycles. The throughput target of 300 MB/s of user data at 4,092 bytes a codeword and 480 MHz allows 6,547 cycles a codeword, which leaves 787 cycles for hazard stalls and the frame switch. The team's schedule keeps any two layers that share a column at least three layer passes apart, so its matrix never stalls the decoder within a frame or at a switch at the limit. After an early end the new frame's layer 0 can wait for a column of a pass still draining, by up to d + 7 cycles by the rules under Hazard timing (43 on the team's matrix).

Output formatter
----------------

The formatter serves one drain command at a time.

- The CRC check reads X block columns 0 to 127 and computes the CRC-32 of bytes 0 to 16 Z - 5 of the information block (4,091 at Z = 256). It passes when the result equals the last four bytes read as a little-endian word.
- The data packet sends X block columns 0 to 127 as Z beats (256 at full size), then the status beat.
- The erased packet sends Z all-ones beats, then the status beat.
- The status packet sends the status beat alone.

The CRC-32 is the reflected CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, initial value 0xFFFFFFFF, input and output reflected, final XOR 0xFFFFFFFF), the value that zlib's ``crc32`` returns. Bytes enter in order, each least significant bit first.

Defect map
----------

The defect table lives in DRAM. An entry describes one codeword and holds up to 64 stuck-cell slots. The defect-map cache keeps whole entries on chip, builds the M plane of the mask step from them, and writes back the entries that the learner updates. It is the only master of the table, so the cache and the table never disagree.

Entry format
~~~~~~~~~~~~

An entry is 17 beats of 16 bytes at a 512-byte stride. Beat 0 is the header. Beats 1 to 16 hold slots 0 to 63, slot s in beat 1 + s div 4 at bits [32 (s mod 4) + 31 : 32 (s mod 4)]. Beats are little-endian 128-bit words.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Beat
     - Bits
     - Field
   * - header
     - [29:0]
     - key
   * - 
     - [31]
     - valid
   * - 
     - [38:32]
     - slot count, 0 to 64
   * - 
     - [63:48]
     - overflow count, saturating
   * - 
     - [71:64]
     - next scan column, 0 to 143
   * - 
     - [127:112]
     - CRC-16
   * - slot
     - [15:0]
     - position, 0 to 36,863
   * - 
     - [16]
     - stuck value, the value the cell reads
   * - 
     - [20:17]
     - hit count, saturating at 15
   * - 
     - [24:21]
     - age, saturating at 15

Other bits are zero. Slots 0 to count-1 are in use, in strictly ascending position, so no position is stored twice. Unused slots are zero and are never promoted or masked. A used slot whose hit count is at least ``LEARN_CFG.PROMOTE`` is promoted, and promoted positions are masked.

The CRC-16 is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR) over the 272 bytes of the entry in address order, with the CRC field taken as zero.

An entry sits at ``DEFECT_BASE`` + 512 index, modulo 2^40. With h = key ^ (key >> 10) ^ (key >> 20) on the 30-bit key, index is the low ``DEFECT_SIZE`` bits of h (all 20 low bits of h for sizes of 20 and above), so no divide is needed. Two keys can share an entry. The entry then belongs to the key in its header, and the other key has no entry until the learner writes one for it over the first.

Lookup outcome
~~~~~~~~~~~~~~

The outcome for a key is decided on the read burst of the entry at the key's address, and on the entry it brings.

- A read burst with any beat not OKAY, or with ``RLAST`` on a beat other than the 17th, is a read error, whatever the entry holds, its valid bit included.
- Otherwise a header whose valid bit is clear means the codeword has no entry. No other check is made, so a table cleared to zero holds no entries.
- A header whose valid bit is set is checked: the CRC-16 matches, the slot count is at most 64, the used slots are in strictly ascending position under n and the next scan column is under 144. An entry that fails any of these checks is corrupt.
- A read error and a corrupt entry are both dropped, never applied, and ``DEFECT_BAD`` counts them. The scheduler gets MASK_BAD for either, and only the learner tells them apart.
- An entry that passes and whose key equals the lookup's key is present. One that holds another key means no entry for this key. The key is compared only on an entry that passes, because a corrupt header's key cannot be trusted, so a corrupt entry is corrupt for every key whose address it sits at.

A fill counts the beats of its burst and ends at the 17th, whatever ``RLAST`` says, and later beats of its ID are dropped while no new read with that ID is out. A slave that sends fewer than 17 beats, or more after the cache has issued a new read with the same ID, breaks the AXI4 burst length, and the cache does not detect it.

Cache
~~~~~

The cache holds 4 ways by 16 sets of whole entries. A line is tagged by the DRAM address of its entry, and the set is address bits [12:9], the low four bits of the entry's index when the base is aligned to 8 KiB. Tags and line state sit in flops and the entry beats in a RAM. Because lines follow addresses, two keys that share an entry share its line, and a change of ``DEFECT_BASE`` or ``DEFECT_SIZE`` only changes which lines are used.

- A lookup whose address has a valid line hits. One whose address has a fill in flight, or a write-back waiting for its response, joins that transaction and leaves the tag stage, so no entry is fetched twice and a later hit is not held up. It counts as a hit. Each miss-status register and the write-back keep a set of joined owners (the three slots and the learner), and are answered in turn when the transaction ends. Any other lookup misses, allocates a line and one of 8 miss-status registers at once, and issues one read burst of 17 beats whose AXI ID is the register number. ``DEFECT_HITS`` and ``DEFECT_MISSES`` count every lookup of the scheduler and of the learner and every prefetch that is not dropped.
- Read data of different IDs can interleave. Each beat is written straight into its line, and the checks and the CRC-16 run per register as the beats arrive. After the last beat the line becomes valid, or, when the entry was dropped, stays invalid, and every lookup that waited on it gets MASK_BAD, or the learner's outcome for a corrupt entry or a read error. The one exception is the learner's second fetch of a corrupt entry, given below.
- A line is pinned while it is filling, while the mask expander or the learner reads it, while the learner holds it, and while its write-back waits for the write response. A pinned line is never replaced. A miss takes an invalid unpinned way of its set first, else the least recently used unpinned way. A lookup that finds every way of its set pinned, or no free miss-status register, waits. A prefetch never waits: one whose address has a valid line, a fill in flight, a write-back in progress or a rebuild line completes at once and counts as a hit, and one that would have to wait for a way or a register, or that the address stage cannot take in its cycle, is dropped and not counted. When both are offered, the learner's lookup goes first, then a scheduler lookup, then a prefetch.
- A fill keeps the owners of its miss (scheduler lookups and the learner) in its miss-status register. When the last beat arrives while the expander or the answer stream is busy, the line stays pinned until the unit is free, and from the cycle after a fill, a write-back or a rebuild ends at the tag stage its waiting owners go ahead of a tag-stage hit, so a run of hits cannot starve them. A hit decided in the cycle of the end itself can go first, and the order between that hit and the waiting owners is free. Waiting owners of the slots are served in the order in which their transactions ended at the tag stage, the lowest slot first among those that ended in the same cycle. Owners that move to a re-read after an error response (below) take their place by the end of the re-read, not by the write response. A commit of a line starts only after every waiting owner whose transaction on that line has ended has been served, whether it joined a fill, a write-back or a rebuild line. Lookups that joined a write-back or a rebuild line (below) wait for its write response, so they never hold up the commit they joined. After an OKAY write response the line stays pinned until the owners that joined the write-back have been served. After an error response the line is invalidated. With no joined owner nothing more is read. Otherwise its joined owners are served as a miss: the cache reads the entry again with a free miss-status register, holding the write response until one is free, and the read counts in ``DEFECT_MISSES`` as every DRAM read does. A dropped fill of the learner's lookup releases the learner's pin in that cycle, because the line holds nothing to protect.
- When a fill ends with a corrupt entry and the learner's second fetch of that entry waits on it, the line is not invalidated. It stays allocated to the address as a rebuild line, held by the learner from that cycle, and is pinned until the write response of the rebuilt entry. A lookup that finds the address on a rebuild line joins it as it would join a write-back, counts as a hit, leaves the tag stage and waits in its owner record, so later lookups of other addresses go on. A prefetch completes as a hit. The second fill's miss-status register is freed when the fill ends, as for any fill. No read of the address is issued while the line is held, so the address never sits in two ways and no read meets the rebuild's write. Scheduler lookups that had joined the fill itself get MASK_BAD, as for any dropped fill. After the OKAY response the line is valid with the rebuilt entry and its joined lookups are served from it. After an error response the line is treated as a failed write-back.
- The tag stage decides on one lookup at a time, in the order the address stage accepted them. A lookup that joins a transaction leaves the tag stage and is then served in the order of waiting owners given above, which can put it behind a lookup accepted after it. The fill path never waits on a lookup. A commit waits only for owners whose transactions have ended, and the expander and the answer stream serve those without waiting on the learner, so a waiting lookup cannot block the events that unpin the lines it waits for.

Lookups pass two stages. The address stage forms the entry address from the key, and the learner's lookups are taken ahead of the scheduler's when both are offered. The tag stage compares the address with the four tags of its set and the addresses of the eight miss-status registers and decides hit, wait, miss or hold in one cycle. A miss writes the tag, the line state and the register in that same cycle, so the next lookup sees them. A lookup that finds its set pinned or no free register, or that hits while the expander or the answer stream is busy, stays in the tag stage, and the address stage holds behind it. A lookup that joins a fill, a write-back or a rebuild line leaves the tag stage at once. Every event that changes line state or a pin takes effect in the cycle it reaches the tag stage, and the tag stage decides on the state as those events leave it, so a decision never misses an event of its own cycle. The learner's abandon, the start of a commit and the end of a read reach it in their own cycle. The end of a fill that leaves a rebuild line reaches it like any fill end, and a lookup of the address in that cycle already finds the rebuild line. A write response reaches it in the cycle after its B handshake, because the response is registered at the port. The end of a fill reaches it four cycles after the R handshake of its last beat, because the beat is registered at the port, written into the line and folded into the CRC-16, and the check is registered before the line may become valid. Both delays only lengthen the write-back or the fill as the tag stage sees it, so a lookup in those cycles joins the transaction and is answered when it ends.

The learner's answer comes at most 9 cycles after the R handshake of the last beat of the fill its lookup waits on, also when the lookup joined that fill after the beat. The fill ends 4 cycles after the beat, the answer stream starts in the next cycle and its header read takes 4 more. Nothing queues ahead of it, because the answer stream serves only the learner, the learner has one lookup at a time and the answer stream has the first claim on the line RAM's read port.

A scheduler lookup that waits on a fill gets its result at most 717 cycles after the R handshake of the fill's last beat, while its slot stays live. The fill ends 4 cycles after the beat. An expansion takes at most 231 cycles from its start to the next start: 20 cycles to read the line (17 reads and the port's 3 cycles of latency), a cycle for each of the 144 columns and of the at most 64 slots, the flush, the report and the idle cycle. Ahead of the lookup's own expansion can come the rest of a dropped lookup's line read (at most 20 cycles) and two expansions of the other slots, so the bound is 4 + 20 + 3 x 231 cycles. A cycle in which the answer stream's line read is granted ahead of the expander's adds one cycle to the bound. A lookup that becomes a waiting owner later never goes ahead, because owners are served in the order their fills ended.

Mask expander
~~~~~~~~~~~~~

For a live lookup whose entry is present, the expander reads the line and streams its promoted positions into the slot's M plane. It writes all 144 words of the plane in ascending column order, each with the lanes of the promoted positions of its column set and every other lane clear. A slot that is not promoted is never masked. The expander stops writing as soon as the lookup stops being live and then reports nothing. Otherwise the result (MASK_BUILT, or MASK_NONE when no used slot is promoted) is reported after the last word has been written.

Learner
~~~~~~~

The learner runs after the output packet of a job that completed OK with learning enabled and at least two reads, and before its completion entry is pushed. A job completes OK only when its decode met the syndrome rule and the CRC-32 passed, so an entry is written only from such a codeword and a miscorrection can never poison the map. The learner serves one job at a time, so two jobs on one codeword update the entry in turn.

1. It looks up the key through the cache, waiting on any fetch in flight, and the cache pins the line from the lookup until the write response or until the update is abandoned. When the entry is present the learner takes its slots. When it is absent, the learner starts from an empty entry with next scan column 0. When the read had an error the update is abandoned. ``DEFECT_BAD`` counts every dropped fill as for any lookup, but the job's defect-bad flag reports only the lookup of the mask step. When the entry is corrupt, the learner fetches it once more, as given under Rebuild.
2. It scans the slot's planes column by column, starting at the entry's next scan column c0 and wrapping through all 144 columns. A position is evidence when D is clear (every read of the job agreed), the latest read's H differs from X, and, when the latest read was soft, the mapper's table for the job's page type and that read mode gives the position's index a magnitude of at least ``LEARN_CFG.RELIABILITY``. After a hard read every position that meets the first two conditions is evidence.
3. Each used slot of the entry is updated. With evidence at its position and H equal to its stuck value, the count grows by one (saturating) and the age is cleared. With evidence and H different, the slot takes H as its stuck value with count 1 and age 0. Without evidence a promoted slot is unchanged, and an unpromoted slot ages by one (saturating) and is dropped when its new age is at least ``LEARN_CFG.AGE_LIMIT``, so a limit of 0 drops it at once. A ``PROMOTE`` of 0 promotes every slot. A correct read never counts against a slot, because a stuck cell can match the written data.
4. Evidence at positions that are not in the entry gives new slots with stuck value H, count 1 and age 0. At most 64 are taken a job, the first in scan order from c0.
5. When more than 64 slots remain, the survivors are chosen by promoted first, then higher count, then lower age, then earlier position in this job's scan order, that is lower (position - Z c0) mod n. The overflow count grows by the number dropped here, saturating. Slots dropped for age are not counted. Ties are broken in scan order rather than by plain position because at a high error rate every job fills the list with new slots of equal rank, and a plain position order would then keep the low columns for ever and never learn a stuck cell in the highest columns (DR5).
6. The new entry holds the key, the valid bit, the survivors in ascending position, the overflow count and next scan column (c0 + 1) mod 144, with its CRC-16. An absent entry that gains no slot is not written, and the update is abandoned. A rebuilt entry is always written.
7. To commit, the cache waits until no reader holds the line, then writes the new beats into it and writes the entry back to DRAM with one burst of 17 beats. From the first beat written into the line until the write response, lookups of the line wait. An OKAY response counts in ``LEARN_COMMITS`` and sets the job's learned flag. An error response invalidates the line, counts in ``LEARN_ERRORS`` and leaves the flag clear.

Rebuild
~~~~~~~

A single flipped bit in DRAM makes an entry corrupt at every lookup, so the learner writes a corrupt entry afresh rather than leave its codeword without a mask. A corrupt answer can also come from a bit flipped on the bus while the DRAM copy is good, so the learner reads the entry a second time before it overwrites anything.

- When the learner's lookup finds the entry corrupt, the learner offers a second lookup of the same key in the cycle after that answer. The first fill released its line when it ended, so the second lookup is an ordinary one. It hits a valid line when another fill of the address brought in an entry that passed, joins a fill of the address in flight, or misses and reads the entry again. Every fill it meets started after the first one ended. The second lookup counts in ``DEFECT_HITS`` or ``DEFECT_MISSES`` and its fill in ``DEFECT_BAD`` like any other, so a rebuild after two reads of its own counts 2 in ``DEFECT_MISSES`` and 2 in ``DEFECT_BAD``. Each dropped fill sets ``DEFECT_ERROR`` as before, and the rebuild adds no interrupt event.
- When the second answer is present or absent, the run goes on from it as in step 1 and nothing is rebuilt. When the second read had an error, the update is abandoned. A read error in the first read also abandons the update with no second read.
- When the second answer is corrupt too, as defined under Lookup outcome, the learner rebuilds the entry. It need not fail in the same field or bit as the first. ``DEFECT_REBUILDS`` counts one for this decision, whatever the write response later is, seven cycles after the R handshake of the last beat of the second read. The header's key plays no part, so an entry whose key field names another key is rebuilt for the learner's key.
- The rebuild starts from an empty entry with no old slots, overflow count 0 and c0 = 0, and runs steps 2 to 7. Nothing of the corrupt entry is used. The rebuilt entry holds the job's key, the valid bit, the slots of this job's evidence (at most 64, the first in scan order from column 0, each with stuck value H, count 1 and age 0) in ascending position, overflow count 0 and next scan column 1. When the job gives no evidence, an entry with no slot is written, so the corrupt copy does not stay in DRAM. A rebuild is never abandoned.
- The commit goes through the rebuild line that the cache allocated to the address at the end of the second fill (section Cache), under the commit rule of step 7. Lookups of the address wait from the end of that fill until the write response. After an OKAY response they are answered from the rebuilt entry, which has no promoted slot unless ``LEARN_CFG.PROMOTE`` is at most 1. ``LEARN_COMMITS`` counts the write and the job's learned flag is set. After an error response they read the entry again, ``LEARN_ERRORS`` counts, and the next learning job on the codeword may rebuild it again.

A reset during the second fetch or the rebuild abandons it with the rest of the block. What DRAM then holds depends on how much of the write burst the slave took and is the slave's own rule. A later learning job reads whatever is there, and rebuilds it again when it is still corrupt.

Reset
-----

The block has one clock domain and one synchronous reset, which clears every control state: queues, slots, generation numbers, receiver entries, owed generations, decoder pipeline valid bits, scoreboard, formatter and registers. RAM contents are not reset and are never used before they are written for the job that reads them. The interface note gives what is seen at the ports during and after reset, including the flush of the sense port.
