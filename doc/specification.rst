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
     - 256, a parameter of the decoder and its memories
   * - base matrix
     - 16 layers, 144 block columns, up to 640 circulants (edges), loaded over APB
   * - codeword
     - n = 36,864 bits, information in block columns 0 to 127 (k = 32,768)
   * - information block
     - 4,092 user bytes followed by their CRC-32, 4,096 bytes
   * - bit position
     - bit (c, j), lane j of block column c, is position 256 c + j
   * - channel LLR
     - 4-bit two's complement, -7 to 7, positive means bit 0, zero means erased
   * - APP value
     - 6-bit two's complement, -31 to 31, saturating
   * - check-node magnitude
     - 4 bits, the magnitude of Q saturated to 15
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
     - 3-bit table with the stuck-cell mask, limit ``MASK``

Slots
~~~~~

1. The job at the head of the queue is taken when a slot is free and the reset flush has ended. It gets the lowest-numbered free slot. A job taken never waits for another job.
2. Every sense request of a slot steps the slot's 6-bit generation number, which is zero after reset, so the first request carries 1. The number wraps from 63 to 0. Slots waiting to send a request are served lowest slot first. The request identifier is {slot, generation}. The scheduler arms the sense receiver for that identifier in the cycle the request is accepted. With a defect-map cache, the scheduler also issues a defect lookup for the job's key, tagged with the same identifier, and prefetch lookups for queued jobs that have no slot yet.
3. The receiver fills the slot's planes. On the first read of a job it also counts the zero bits of H. A first read that ends without error and counts at most ``ERASED_THRESHOLD`` zero bits completes the job as erased, without a decode. Its completion reports the first step and 0 iterations.
4. A read that ends with an error (truncated, overrun, timeout) completes the job with that status. The slot is freed after the status packet.
5. When the read has ended, and for the mask step when the M plane is built, the slot is ready. Ready slots are dispatched to the decoder in the order they became ready.
6. A decode that succeeds is checked by the CRC-32 pass over X. A pass sends the data packet and completes the job OK. A CRC mismatch sets the job's CRC-failed flag and counts as a decode failure of the job, although the decoder's own statistics count it as a successful decode (``DECODES`` and ``CRC_FAILS``, not ``DECODE_FAILS``).
7. A decode failure moves the job to the next step, whose read reuses the slot. After a failure in the last step the job completes as uncorrectable.
8. After the output packet of a job has been sent, its completion entry is pushed. A full completion queue holds the slot until there is room. The slot is then free.

Slots that wait for the output formatter are served in the order they asked, lowest slot first among those that asked in the same cycle. The CRC check and the data packet are two requests, so after a passing check the slot queues again behind slots that asked meanwhile. Completion entries are pushed in the order the output packets finished. The learner, once built, runs after the output packet of a job that completed OK and before its completion entry is pushed.

Mask step
~~~~~~~~~

The mask step decodes this job's own 3-bit planes with the stuck-cell mask of the codeword. Nothing left in a slot by an earlier job is ever used.

- A job that reaches the mask step from the 3-bit step reuses that read. A job that starts at the mask step first issues a 3-bit read.
- When the defect entry is present, passed its checks and holds at least one promoted position, the M plane is built from its promoted positions and the decode applies it.
- Otherwise the mask step is skipped only when this job has already failed an unmasked decode of the same 3-bit planes. The job then completes as uncorrectable, because the mask step is the last step, and its completion reports step 3 with the iteration count of the 3-bit decode. When the planes have not been decoded yet, they are decoded with the mask off.

The defect-map cache is not built in this release, so every lookup behaves as if the entry were absent.

Sense receiver
--------------

The receiver takes the sense data stream and writes each accepted packet into the planes of its slot. It holds one entry per slot: armed, generation, read mode, first-read flag, beat count and timer.

- A packet is matched on its first beat. It is accepted when its identifier equals {slot, generation} of an armed slot. Otherwise, and always when the slot field is 3, every beat up to and including its ``TLAST`` is dropped, and ``TID_DROPS`` counts the packet once.
- Beat b of an accepted packet writes plane b div 288 (H, S1, S2), block column (b mod 288) div 2, lanes 128 (b mod 2) to 128 (b mod 2) + 127. A packet is expected to carry 288, 576 or 864 beats for hard, 2-bit and 3-bit reads.
- A ``TLAST`` before the expected last beat ends the read as truncated. The planes are left partly written.
- A packet that has no ``TLAST`` on its expected last beat ends the read as overrun. The beats after the expected last one are dropped up to the ``TLAST``, and the read ends when that ``TLAST`` arrives.
- Each armed slot has a timer, cleared when the slot is armed and at every beat taken for its packet, including the dropped beats of an overrun. When ``SENSE_TIMEOUT`` cycles pass without such a beat, the read ends as timed out and the slot is disarmed. The rest of a packet of that slot already in progress is dropped up to its ``TLAST`` without counting in ``TID_DROPS``. A packet that arrives later finds the identifier retired and is dropped and counted.
- On the first read of a job, D is written zero. On every later read, D is set where the new H bit differs from the H bit of the previous read: D = D | (H_old ^ H_new). Planes are written a whole 256-bit word at a time, so a read that ends early leaves the words it completed updated and the rest as they were. The job then ends with an error, so those planes are never used.
- Only H of a first read is counted for the erased check, and only a read that ends without error can be erased.
- ``s_sense_tready`` is low only while the receiver cannot write a beat into the slot buffer. In the dropping cases beats are taken without stall.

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

The decoder runs layered offset min-sum on one frame at a time, one circulant (edge) per cycle across 256 lanes. A front end reads and a back end writes, and the two overlap across layers, so layer k+1 is read while layer k is written.

Arithmetic
~~~~~~~~~~

Conventions: a circulant of layer k at block column c with shift s connects check row r (0 to 255) of layer k to bit (c, (r + s) mod 256). hd(v) is 1 when v < 0 and 0 otherwise, so a zero value decides 0. sat6(v) clamps v to [-31, 31].

The matrix RAM holds edges 0 to E-1 in schedule order. Layer k (0 to 15) is the k-th run of edges closed by an entry with ``last`` set, and the position p of an edge inside its layer counts from 0. The channel LLR L(c, j) is the mapper's output for bit (c, j).

The state of a frame is APP(c, j) for every bit, a record of min1, min2 (4-bit unsigned) and idx (6-bit edge position) per layer k and row r, and a sign sgn(e, r) per edge e and row r.

Layer pass t (t = 0, 1, 2 and so on) processes layer k = t mod 16 in iteration i = t div 16. For every row r of layer k, with the layer's edges at positions p = 0 to d-1, each with column c_p, shift s_p, edge number e_p and bit b_p = (c_p, (r + s_p) mod 256):

1. a_p = APP(b_p), except on the first touch of column c_p in the frame (i = 0 and no earlier layer pass of this frame contains c_p), where a_p is L(b_p) sign-extended.
2. R_old_p = 0 when i = 0. Otherwise, with m = min2(k, r) when p = idx(k, r) and m = min1(k, r) otherwise, mag = max(m - offset, 0), and R_old_p = -mag when sgn(e_p, r) = 1, else mag.
3. Q_p = sat6(a_p - R_old_p), and |Q|_p = min(abs(Q_p), 15).
4. Starting from min1 = 15, min2 = 15 and idx = 0, for p = 0 to d-1 in order: when |Q|_p < min1, then min2 = min1, min1 = |Q|_p and idx = p. Otherwise, when |Q|_p < min2, then min2 = |Q|_p.
5. S is the XOR over p of hd(Q_p).
6. For every p, with m = min2 when p = idx and min1 otherwise, mag = max(m - offset, 0) and sgnR = S ^ hd(Q_p): R_new_p = -mag when sgnR = 1, else mag. Then APP(b_p) = sat6(Q_p + R_new_p) and sgn(e_p, r) = sgnR.
7. The record (min1, min2, idx) of (k, r) is stored.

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
- X writes trail the APP writes by at least the latency of the termination decision. Every edge write-back of a pass up to the ending pass writes the hard decisions of its column to X, in schedule order. When a frame ends, the queued X writes of its later layer passes are dropped, so X is exactly the word that the window checked.
- Frame switch: the layer pass in progress finishes issuing, then the next frame starts. Passes issued after the ending pass still drain through the back end without writing X. First-touch reads of the next frame obey the scoreboard too, which keeps the write order of every column.
- The result of a frame (slot, success, iterations) is reported only after every X write of that frame has been done.

Budget
~~~~~~

At 10 iterations a frame of 576 edges needs 5,760 issue cycles. The throughput target of 300 MB/s of user data at 4,092 bytes a codeword and 480 MHz allows 6,547 cycles a codeword, which leaves 787 cycles for hazard stalls and the frame switch. The team's schedule keeps any two layers that share a column at least three layer passes apart, so its matrix never stalls the decoder.

Output formatter
----------------

The formatter serves one drain command at a time.

- The CRC check reads X block columns 0 to 127 and computes the CRC-32 of bytes 0 to 4,091 of the information block. It passes when the result equals bytes 4,092 to 4,095 read as a little-endian word.
- The data packet sends X block columns 0 to 127 as 256 beats, then the status beat.
- The erased packet sends 256 all-ones beats, then the status beat.
- The status packet sends the status beat alone.

The CRC-32 is the reflected CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, initial value 0xFFFFFFFF, input and output reflected, final XOR 0xFFFFFFFF), the value that zlib's ``crc32`` returns. Bytes enter in order, each least significant bit first.

Defect map
----------

The defect table lives in DRAM. An entry describes one codeword and holds up to 64 stuck-cell slots. The defect-map cache, the mask expander and the learner are not built in this release, and this section specifies what they will do.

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
     - stuck value
   * - 
     - [20:17]
     - hit count, saturating at 15
   * - 
     - [24:21]
     - age, saturating at 15

Other bits are zero. Slots 0 to count-1 are in use, in strictly ascending position, so no position is stored twice. Unused slots are zero. A slot whose hit count has reached ``LEARN_CFG.PROMOTE`` is promoted, and promoted positions are masked.

The CRC-16 is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR) over the 272 bytes of the entry in address order, with the CRC field taken as zero.

An entry sits at ``DEFECT_BASE`` + 512 index. With h = key ^ (key >> 10) ^ (key >> 20) on the 30-bit key, index is the low ``DEFECT_SIZE`` bits of h, so no divide is needed.

Lookup outcome
~~~~~~~~~~~~~~

- A header whose valid bit is clear, or whose key differs, means the codeword has no entry.
- An entry is applied only when its CRC-16 matches and it is well formed (slot count at most 64, used slots in strictly ascending position under 36,864, next scan column under 144). Otherwise it is dropped, ``DEFECT_BAD`` counts it and the job's defect-bad flag is set. An AXI error response is treated the same way.
- Every lookup and its result carry the requesting slot's {slot, generation}. The mask expander and the ready logic discard a result whose generation is stale, while the fill itself still completes into the cache.

Cache
~~~~~

The cache holds 4 ways by 16 sets of whole entries, indexed by the low 4 bits of the entry index, with tags and state in flops and data in a RAM. A miss allocates a line and one of 8 miss-status registers at once, and the AXI read ID is the register number. Fill beats go straight into the line, because read data of different IDs may interleave. A lookup that matches a pending miss waits on it, so no key is fetched twice. Lines that are filling, being read, awaiting a write response, or held by the learner are pinned and never replaced. A set with every way pinned makes a new miss wait.

On a hit the mask expander streams the line's promoted positions into the slot's M plane, column by column in ascending order, while the sense stream is still arriving. A hit therefore adds no cycle to the LLR stream. Only a miss can delay the mask step.

Learner
~~~~~~~

The learner runs after the output packet of a job that completed OK with learning enabled and at least two reads. It scans the slot and takes as evidence every position where all reads agreed (D clear), the read bit H differs from X, and, when soft planes exist, the mapper gives that read a magnitude of at least ``LEARN_CFG.RELIABILITY``. Evidence at positions already in the entry is always taken. New positions are capped at 64 a job, taken in scan order from the entry's next scan column, which advances by one column every job.

- A same-direction hit increments the count and clears the age. An error in the opposite direction resets the slot to the new stuck value with count 1.
- A correct read never counts against a slot, because a stuck cell can match the written data. An unpromoted slot without evidence ages by one and is dropped at ``LEARN_CFG.AGE_LIMIT``. Promoted slots never age.
- When more than 64 slots remain, the survivors are chosen by promoted first, then higher count, then younger, then lower position. The overflow count grows by the number dropped.

The learner looks up the entry through the cache, waiting on any fetch in flight, and pins the line from the lookup until the write response or until the update is abandoned. It builds the new entry in a private buffer. To commit, it waits until the line has no reader, marks it as being written so that new lookups wait, writes it and writes the entry back to DRAM. A write response error invalidates the line and counts in ``LEARN_ERRORS``. An entry is written only from a codeword whose syndrome is zero and whose CRC-32 passed, so a miscorrection can never poison the map. The learner serves one job at a time, so two jobs on one codeword update the entry in turn.

Reset
-----

The block has one clock domain and one synchronous reset, which clears every control state: queues, slots, generation numbers, receiver entries, decoder pipeline valid bits, scoreboard, formatter and registers. RAM contents are not reset and are never used before they are written for the job that reads them. The interface note gives what is seen at the ports during and after reset, including the flush of the sense port.
