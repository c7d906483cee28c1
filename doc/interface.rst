Bisect-LDPC interface
=====================

This note specifies what is seen at the ports and registers of ``bs_ldpc_top``. It is written so that a testbench and a reference model can be built from it without the RTL. The behaviour behind the ports (job flow, decoding, defect map) is in the specification.

Ports
-----

The top has one clock and one synchronous, active-low reset. Every input is sampled and every output is driven on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``sense_req_valid``
     - out
     - 1
     - sense request valid
   * - ``sense_req_ready``
     - in
     - 1
     - sense request accepted
   * - ``sense_req_tid``
     - out
     - 8
     - request identifier {slot[7:6], generation[5:0]}
   * - ``sense_req_key``
     - out
     - 30
     - codeword key (job key format)
   * - ``sense_req_page_type``
     - out
     - 2
     - page type of the job
   * - ``sense_req_mode``
     - out
     - 2
     - 0 hard, 1 2-bit soft, 2 3-bit soft
   * - ``sense_flush_req``
     - out
     - 1
     - reset flush request
   * - ``sense_flush_ack``
     - in
     - 1
     - reset flush acknowledge
   * - ``s_sense_tvalid``, ``s_sense_tlast``
     - in
     - 1
     - sense data stream
   * - ``s_sense_tready``
     - out
     - 1
     - sense data stream
   * - ``s_sense_tdata``
     - in
     - 128
     - sense data
   * - ``s_sense_tid``
     - in
     - 8
     - identifier of the request this packet answers
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 master to the defect table, listed under DRAM port
   * - ``m_out_tvalid``, ``m_out_tlast``
     - out
     - 1
     - output stream
   * - ``m_out_tready``
     - in
     - 1
     - output stream
   * - ``m_out_tdata``
     - out
     - 128
     - user data or status
   * - ``m_out_tid``
     - out
     - 8
     - job tag
   * - ``m_out_tuser``
     - out
     - 1
     - set on the status beat
   * - ``irq``
     - out
     - 1
     - level interrupt

Reset
-----

``rst_n`` resets the whole block, which has a single clock domain. A reset cycle is a cycle that ends with a rising edge of ``clk`` at which ``rst_n`` is sampled low, and that edge sets every register to its reset value. In a reset cycle the block accepts no transfer. ``pready``, ``s_sense_tready``, ``m_axi_rready`` and ``m_axi_bready`` are low, ``sense_req_ready`` is ignored, and every valid output (``sense_req_valid``, ``m_out_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``), ``sense_flush_req`` and ``irq`` are low.

The first cycle after reset is the cycle that begins at the last rising edge at which ``rst_n`` is sampled low. It is the first cycle that is not a reset cycle, and every register holds its reset value in it.

After reset every register holds its reset value, both queues are empty, every statistic is zero, the matrix is not valid and its contents are unspecified, and no job exists. A job that was queued or active when reset was asserted is lost without a completion entry, and an output packet in progress is cut without its remaining beats, its status beat and ``TLAST``. Firmware must reload and commit the matrix before it submits jobs.

The block raises ``sense_flush_req`` in the first cycle after reset. Until the flush ends the block issues no sense request and accepts and drops every sense beat (each dropped packet counts in the TID-drop statistic, and so does the rest of a packet that was cut by the reset). The flash channel controller answers by raising ``sense_flush_ack`` once it holds no request issued before the flush and has delivered or cancelled every packet of such a request. The block drops ``sense_flush_req`` in the cycle after it samples ``sense_flush_ack`` high, and the flush has ended. The controller must lower ``sense_flush_ack`` in the cycle after it samples ``sense_flush_req`` low. ``STATUS.SENSE_FLUSHED`` is clear from the first cycle after reset until the cycle in which ``sense_flush_req`` drops, and set from then on. This handshake exists because request identifiers restart after reset, so a late packet of an old request could otherwise match a new request.

The output stream follows the AXI4-Stream reset rule, so the sink must be reset together with the block. The DRAM port follows the AXI4 reset rule: the interconnect and the DRAM slave must be reset together with the block. A response that arrives for no outstanding transaction is accepted and dropped.

APB registers
-------------

APB4 with 32-bit data. Registers are 32-bit and word aligned. ``pprot`` is ignored.

The block registers the request (``psel``, ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb``) at the rising edge that ends the setup phase. The next cycle, the first of the access phase, is the decode cycle, and the last cycle of a transfer is the one in which ``pready`` is high. Every cycle of the access phase before the last one is a wait state, the decode cycle included:

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Access
     - Wait states
   * - matrix window read that ends without ``pslverr``
     - 4
   * - every other access, including every access that ends with ``pslverr``
     - 1

Both numbers are exact. Firmware should still not rely on the number for matrix window reads, because it follows the read latency of the matrix RAM.

A transfer is judged on the state of the block in its decode cycle, and a read returns the registers as they were in that cycle. An event in an earlier cycle is seen, the setup phase included, and an event in the decode cycle itself is not. This rule decides every refusal below and all read data.

Every accepted write takes effect at the rising edge that ends its last cycle, so later transfers and the ports see it from the next cycle on. This holds for every register and command. A write to ``IRQ_ENABLE`` changes ``irq`` from the cycle after the last cycle, and ``MATRIX_COMMIT`` sets ``MATRIX_STATUS.CHECKING`` and clears ``VALID`` at that edge, so a ``MATRIX_STATUS`` read that follows the commit at once finds ``CHECKING`` set. A clear (``STAT_CLEAR`` or a write of ones to ``IRQ_STATUS``) therefore also clears every event up to the cycle before its last cycle, the decode cycle included. An event in the last cycle itself is handled as given with ``IRQ_STATUS`` and the statistics.

A transfer ends with ``pslverr`` set, and then changes nothing, in these cases:

- an address that is not mapped, read or write
- a write to a read-only register
- a write with ``pstrb`` other than 4'b1111 to a command register (``JOB_SUBMIT``, ``CPL_POP``, ``MATRIX_COMMIT``, ``STAT_CLEAR``) or to the matrix window
- a write to a locked register while the block is busy (``STATUS.BUSY`` set)
- an access of the matrix window, or a ``MATRIX_COMMIT``, while the block is busy or a matrix check is running
- the further cases given with ``ITER_LIMITS``, ``SENSE_TIMEOUT``, ``JOB_SUBMIT`` and ``CPL_POP``

A read that ends with ``pslverr`` returns zero. Reads never have side effects, and reads of command registers return zero without ``pslverr``. An address that is not word aligned is not mapped. On writes to registers that are not command registers, a byte whose strobe is low keeps its value. Reserved fields read as zero and ignore writes.

The block is busy while the job queue holds a job or any slot holds a job. Registers marked locked can be written only while the block is not busy, which keeps the configuration of every job constant from submit to completion.

Reset ends a transfer without a response and without any effect, in whichever of its cycles it falls. ``pready`` is low in every reset cycle, and a write whose last cycle would be a reset cycle is not applied. If ``psel`` is still high in the first cycle after reset, whether the transfer was started during reset or cut by it, the block registers the request in that cycle, which then counts as its setup phase, and completes the transfer like any other, judged on the state after reset. A register access held through reset thus ends two cycles after the first cycle after reset and a matrix window read five cycles after it, and a write takes effect once, after reset.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 8 52

   * - Offset
     - Register
     - Access
     - Locked
     - Reset value and fields
   * - 0x000
     - ``ID``
     - RO
     - 
     - 0x42534C44
   * - 0x004
     - ``VERSION``
     - RO
     - 
     - [31:16] ``MAJOR`` (reset 1), [15:0] ``MINOR`` (reset 0), so that it reads 0x00010000 for version 1.0
   * - 0x008
     - ``STATUS``
     - RO
     - 
     - [0] ``MATRIX_VALID``, [1] ``MATRIX_CHECKING``, [2] ``BUSY``, [3] ``SENSE_FLUSHED`` (reset flush ended, see Reset), [12:8] ``JOB_LEVEL`` (0 to 16), [20:16] ``CPL_LEVEL`` (0 to 16)
   * - 0x00C
     - ``IRQ_STATUS``
     - RO/W1C
     - 
     - [0] ``CPL_PENDING`` (read only, completion queue not empty), [1] ``MATRIX_ERROR``, [2] ``SENSE_ERROR``, [3] ``DEFECT_ERROR``, reset 0
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 
     - [3:0], one bit per ``IRQ_STATUS`` bit, reset 0
   * - 0x014
     - ``DEC_CFG``
     - RW
     - yes
     - [3:0] ``OFFSET`` (reset 1), [8] ``EARLY_TERM`` (reset 1)
   * - 0x018
     - ``ITER_LIMITS``
     - RW
     - yes
     - [5:0] ``HARD``, [13:8] ``SOFT2``, [21:16] ``SOFT3``, [29:24] ``MASK``, each 1 to 63, reset 20 each
   * - 0x01C
     - ``ERASED_THRESHOLD``
     - RW
     - yes
     - [15:0], reset 64
   * - 0x020
     - ``SENSE_TIMEOUT``
     - RW
     - yes
     - [23:0] cycles, 1 to 2^24-1, reset 0x100000
   * - 0x024
     - ``LEARN_CFG``
     - RW
     - yes
     - [3:0] ``RELIABILITY`` (reset 4), [11:8] ``PROMOTE`` (reset 3), [19:16] ``AGE_LIMIT`` (reset 8)
   * - 0x028
     - ``DEFECT_BASE_LO``
     - RW
     - yes
     - [31:9] address bits 31:9 of the defect table, [8:0] read as zero, reset 0
   * - 0x02C
     - ``DEFECT_BASE_HI``
     - RW
     - yes
     - [7:0] address bits 39:32, reset 0
   * - 0x030
     - ``DEFECT_SIZE``
     - RW
     - yes
     - [4:0] log2 of the entry count, 0 to 20, reset 10
   * - 0x040
     - ``JOB_KEY``
     - RW
     - 
     - [29:0] key of the next job, reset 0
   * - 0x044
     - ``JOB_SUBMIT``
     - WO
     - 
     - command, see Jobs
   * - 0x048
     - ``CPL_HEAD``
     - RO
     - 
     - oldest completion entry, zero when the queue is empty
   * - 0x04C
     - ``CPL_POP``
     - WO
     - 
     - command, removes the oldest completion entry
   * - 0x050
     - ``MATRIX_COMMIT``
     - WO
     - 
     - command, starts the matrix check
   * - 0x054
     - ``MATRIX_STATUS``
     - RO
     - 
     - [0] ``VALID``, [1] ``CHECKING``, [7:4] ``ERROR``, [25:16] ``EDGES``, reset 0
   * - 0x080 + 16 t + 4 m
     - ``LLR_TABLE``
     - RW
     - yes
     - table of page type t (0 to 3) and read mode m (0 hard, 1 2-bit, 2 3-bit), entry i in bits [4i+3:4i] with i from 0 to 1 for hard, 0 to 3 for 2-bit and 0 to 7 for 3-bit tables, the other bits reserved
   * - 0x100 + 4 n
     - ``STAT``
     - RO
     - 
     - statistic n (0 to 15), 32-bit, saturating, reset 0
   * - 0x140
     - ``STAT_CLEAR``
     - WO
     - 
     - command, sets every statistic to zero
   * - 0x144
     - ``DEFECT_REBUILDS``
     - RO
     - 
     - statistic 16, 32-bit, saturating, reset 0
   * - 0x1000 + 4 e
     - ``MATRIX``
     - RW
     - see text
     - matrix entry e (0 to 639): [7:0] column, [15:8] shift, [16] last of layer

``ITER_LIMITS`` refuses a write that would leave any field at zero, and ``SENSE_TIMEOUT`` a write that would leave it at zero. The ``LLR_TABLE`` reset values are 0x000000C4 for hard tables, 0x0000EA26 for 2-bit tables and 0xFDCB1345 for 3-bit tables, identical for every page type. The 3-bit reset table enters the decoder as 7, 5, 3 and 1 for H = 0. Entries are 4-bit two's complement values from -7 to 7, which the decoder compands as it enters them (specification, section Decoder). The offsets 0x08C, 0x09C, 0x0AC and 0x0BC are not mapped.

``DEFECT_SIZE`` values above 20 and the table entry -8 are stored as written. They are reserved, and the tables of the channel model never use -8.

``IRQ_STATUS`` bits 1 to 3 are sticky and cleared by writing one. An event in the last cycle of a clear of its bit leaves the bit set. ``MATRIX_ERROR`` is set when a matrix check fails. ``SENSE_ERROR`` is set when a read ends truncated, overrun or timed out, or a sense packet is dropped for its identifier. ``DEFECT_ERROR`` is set when a defect entry is dropped, DRAM answers an error, or a learner write-back fails. ``irq`` is high while any ``IRQ_STATUS`` bit and its enable are both set.

Statistics
~~~~~~~~~~

Every statistic counts events and saturates at 2^32-1, one event per cycle at most. Reads that end in the same cycle are counted one a cycle, so two reads that time out in one cycle count 2 in ``TIMEOUT``. Statistics 0 to 15 are read in the ``STAT`` window and statistic 16 at ``DEFECT_REBUILDS``. An event in the last cycle of a ``STAT_CLEAR`` is not counted.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - n
     - Name
     - Counts
   * - 0
     - ``JOBS_DONE``
     - completion entries pushed
   * - 1
     - ``DECODES``
     - frames the decoder finished
   * - 2
     - ``DECODE_FAILS``
     - frames the decoder finished without success
   * - 3
     - ``CRC_FAILS``
     - CRC-32 checks that failed
   * - 4
     - ``ITERATIONS``
     - decoder iterations started by passes up to the ending pass of their frame, so that once the decoder is idle it equals the sum of the iteration counts of the frames it finished
   * - 5
     - ``STALL_CYCLES``
     - cycles in which the decoder held an edge at issue for a hazard
   * - 6
     - ``ERASED``
     - jobs completed as erased
   * - 7
     - ``TRUNCATED``
     - reads ended truncated
   * - 8
     - ``OVERRUN``
     - reads ended overrun
   * - 9
     - ``TIMEOUT``
     - reads ended by timeout
   * - 10
     - ``TID_DROPS``
     - sense packets dropped for their identifier
   * - 11
     - ``DEFECT_BAD``
     - fills dropped because the entry failed its checks, a read beat was not OKAY or ``RLAST`` was not on the 17th beat, one count a fill (learner write errors count in ``LEARN_ERRORS`` only)
   * - 12
     - ``DEFECT_HITS``
     - lookups and prefetches whose entry address had a valid line, a fill or write-back in flight, or a rebuild line, whatever key the entry holds
   * - 13
     - ``DEFECT_MISSES``
     - DRAM reads issued, one for each lookup or prefetch that missed and one for each re-read after a failed write-back with joined lookups (the two never fall in one cycle)
   * - 14
     - ``LEARN_COMMITS``
     - learner write-backs that ended with an OKAY response
   * - 15
     - ``LEARN_ERRORS``
     - learner write-backs that ended with an error response
   * - 16
     - ``DEFECT_REBUILDS``
     - learner runs that decided to rebuild a corrupt entry after a second read found it corrupt again, one count a decision whatever its write response (read at 0x144, not in the ``STAT`` window)

Matrix load and commit
----------------------

The parity-check matrix is written as a list of edges in schedule order into the matrix window. Entry e holds the block column, the circulant shift and a flag that closes a layer. The edges of layer k are the k-th run of entries closed by a set ``last`` flag. A matrix is loaded as follows:

1. Wait until ``STATUS.BUSY`` is clear.
2. Write every entry from 0 upward.
3. Write ``MATRIX_COMMIT``. ``MATRIX_STATUS.CHECKING`` is set while the check runs (at most 700 cycles).
4. Poll ``MATRIX_STATUS`` until ``CHECKING`` is clear. ``VALID`` set means the matrix is in force. Otherwise ``ERROR`` gives the first rule that failed and ``IRQ_STATUS.MATRIX_ERROR`` is set.

Any write to the matrix window and every ``MATRIX_COMMIT`` clear ``VALID``. The check scans entries from 0 and stops at the entry that closes the 16th layer, or after entry 639. ``EDGES`` gives the number of entries scanned, and entries after them are ignored. ``ERROR`` and ``EDGES`` keep their old values until the check ends.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - ERROR
     - Rule
   * - 0
     - none
   * - 1
     - the 640 entries hold fewer than 16 layers
   * - 2
     - a layer has fewer than 8 or more than 48 edges
   * - 3
     - a column is 144 or more
   * - 4
     - a column appears twice in one layer
   * - 5
     - a column appears in no layer
   * - 6
     - a column appears in more than four layers

When several rules fail, the code of the first failing entry in scan order is reported, the lowest code where that entry breaks several rules. A layer fails rule 2 at its 49th edge, or at its closing entry when it has fewer than 8 edges, and rules 2 to 4 also apply to a trailing run of entries that never closes. Code 1 is judged when the scan ends, ahead of codes 5 and 6, which follow in that order. Because every column may appear in at most four layers, a matrix that passes holds at most 576 edges.

Jobs
----

A job is submitted by writing its key to ``JOB_KEY`` and then its command to ``JOB_SUBMIT``. ``JOB_KEY`` keeps its value, so jobs of one codeword need a single key write.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Register
     - Bits
     - Field
   * - ``JOB_KEY``
     - [29:26]
     - die
   * - 
     - [25:14]
     - block
   * - 
     - [13:2]
     - page
   * - 
     - [1:0]
     - codeword of the page (0 to 3)
   * - ``JOB_SUBMIT``
     - [7:0]
     - tag, returned in the completion entry and the output packet
   * - 
     - [9:8]
     - page type: 0 lower, 1 middle, 2 upper, 3 top
   * - 
     - [13:12]
     - first step: 0 hard retry, 1 2-bit soft, 2 3-bit soft, 3 mask-assisted
   * - 
     - [15:14]
     - last step
   * - 
     - [16]
     - learn enable

``JOB_SUBMIT`` ends with ``pslverr`` and queues nothing when the job queue holds 16 jobs, when ``MATRIX_STATUS.VALID`` is clear, or when the first step is after the last. Otherwise the job enters the queue at the end of the transfer. Tags are not checked, so firmware may reuse a tag while a job with it is active, and then tells the two completions apart only by order.

Completion entries
~~~~~~~~~~~~~~~~~~

Each job produces exactly one completion entry, pushed after its output packet has been sent. Entries are pushed in the order the output packets ended, so firmware can pair each entry with its packet. ``CPL_HEAD`` shows the oldest entry and ``CPL_POP`` removes it. ``CPL_POP`` with the queue empty ends with ``pslverr``. While the queue holds 16 entries, a job that has sent its output packet waits in its slot, so no completion is ever dropped.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - tag
     - the job's tag
   * - [11:8]
     - status
     - see below
   * - [13:12]
     - step
     - the step in which the job ended
   * - [19:14]
     - iterations
     - iterations of the job's last decode, 0 when it had none
   * - [20]
     - mask applied
     - the last decode used a stuck-cell mask
   * - [21]
     - CRC failed
     - some decode of the job met the syndrome rule but failed the CRC-32
   * - [22]
     - learned
     - the learner updated the codeword's defect entry
   * - [23]
     - defect bad
     - a MASK_BAD result of the job's lookup arrived before the slot asked the output formatter for the job's packet, whatever step the job ended in
   * - [31:24]
     - reserved
     - zero

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - decoded, syndrome zero and CRC-32 passed, data sent
   * - 1
     - ERASED
     - the first read had at most ``ERASED_THRESHOLD`` zero bits, all-ones data sent
   * - 2
     - UNCORRECTABLE
     - no step decoded the codeword
   * - 3
     - TRUNCATED
     - a sense packet ended before its last beat
   * - 4
     - OVERRUN
     - a sense packet ran past its last beat
   * - 5
     - TIMEOUT
     - a read saw no beat for ``SENSE_TIMEOUT`` cycles

Sense requests
--------------

The block asks the flash channel controller for a read of one codeword with a request on a valid/ready channel. The request holds its fields stable while ``sense_req_valid`` is high and ``sense_req_ready`` low. ``sense_req_valid`` is low in the cycle after every accepted request, so the block offers at most one request every two cycles. The controller answers every request with exactly one packet on the sense data stream, in any order relative to other requests. Packets are not interleaved: once a packet has started, its beats continue until its ``TLAST``.

A read that times out before its packet starts leaves its identifier owed from the cycle after the timeout up to and including the cycle after the handshake of that packet's first beat (specification, section Sense receiver). A slot's request carries a generation after the slot's last one in ring order and passes over owed generations only (specification, section Slots). The block chooses the generation a few cycles before it offers the request, and when a late packet starts while its slot is choosing, the cycle that decides whether its generation is taken or passed over is not seen at the ports, so that choice is free. A testbench can check three rules on every request:

- the generation is not the slot's last one,
- ``sense_req_tid`` names an identifier that is owed in no cycle in which the request is offered,
- every generation between the slot's last one and the new one in ring order was owed in some cycle after the slot's last request was accepted.

While the 63 generations other than a slot's last one are all owed, the slot's request waits while the other slots go on. When the first beat of a late packet of such a waiting slot has its handshake in cycle H, the slot holds a free generation by cycle H + 129 and then takes part in the choice of the request register like any other slot, so with no other request waiting its request is offered by cycle H + 130. The worst case is a packet that starts just as its generation is passed over, so the slot goes round the ring once more.

The controller must send the packet of a read that has timed out too, at any later time. A packet that never comes leaves its identifier owed until the next reset. Once the 63 generations other than a slot's last one are owed in this way, the slot's requests wait for good, with ``STATUS.BUSY`` set and nothing else at the registers to show why. Reset clears every owed identifier and its flush retires the old requests, so the block recovers. A timeout test that holds packets back must send each of them in the end, and must send one before it needs a slot whose 63 other generations are all owed, or else reset the block.

A packet carries the planes of the read mode, H first, then S1, then S2, 288 beats a plane (288, 576 or 864 beats). Beat b of a plane holds block column b/2, lanes 0 to 127 for even b and 128 to 255 for odd b, with lane 128 (b mod 2) + i in ``s_sense_tdata[i]``. H is the hard bit of each cell, and S1 and S2 are the soft bits whose meaning the channel model gives. ``s_sense_tid`` must be constant within a packet and equal the request's ``sense_req_tid``. The outcome of a packet that does not match its request is given in the specification (truncation, overrun, timeout and identifier checks).

Output stream
-------------

Every job sends one packet with ``m_out_tid`` equal to its tag, after which its completion entry is pushed. Packets of different jobs never interleave, and their order is the order in which jobs finish.

- A job that ends OK sends 256 data beats and a status beat.
- An erased job sends 256 beats of all ones and a status beat.
- Any other job sends the status beat alone.

Data beat b holds bytes 16b to 16b+15 of the information block, byte i of the beat in ``m_out_tdata[8i+7:8i]``. The information block is the 4,092 user bytes followed by their CRC-32, and bit k of byte i is codeword position 8i + k. The status beat has ``m_out_tuser`` and ``m_out_tlast`` set, ``m_out_tdata[31:0]`` equal to the completion entry with the learned flag clear (the learner runs after the packet, so only the completion entry carries that flag), ``m_out_tdata[61:32]`` equal to the job key and the rest zero. Data beats have ``m_out_tuser`` and ``m_out_tlast`` clear.

DRAM port
---------

The defect table is read and written through an AXI4 master with 128-bit data, 40-bit addresses and 3-bit IDs. It issues INCR bursts of 16-byte beats (``AxSIZE`` = 4), full write strobes, ``AxCACHE`` = 4'b0011 and ``AxPROT`` = 3'b000. Read data of different IDs may interleave.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Dir
     - Widths
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_wlast``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``
     - out
     - 1
   * - ``m_axi_awready``, ``m_axi_wready``, ``m_axi_bvalid``, ``m_axi_arready``, ``m_axi_rvalid``, ``m_axi_rlast``
     - in
     - 1
   * - ``m_axi_awid``, ``m_axi_arid`` (out), ``m_axi_bid``, ``m_axi_rid`` (in)
     - 
     - 3
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
   * - ``m_axi_awsize``, ``m_axi_arsize``, ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
   * - ``m_axi_wdata`` (out), ``m_axi_rdata`` (in)
     - 
     - 128
   * - ``m_axi_wstrb``
     - out
     - 16
   * - ``m_axi_bresp``, ``m_axi_rresp``
     - in
     - 2

The entry format is in the specification, section Defect map. Every transaction moves one whole entry.

- A read is one burst of 17 beats (``ARLEN`` = 16) at the entry's address, with ``ARID`` equal to the number of the miss-status register, 0 to 7. Up to eight reads are outstanding, each with its own ID, and their data may interleave.
- A write is one burst of 17 beats (``AWLEN`` = 16) with ``AWID`` = 0 and full strobes. At most one write is outstanding. Write data may be offered before, with or after its address.
- Every valid output holds its payload stable until its ready, and ``m_axi_rready`` and ``m_axi_bready`` may be low for any number of cycles.
- The AXI4 reset is global: the interconnect and the DRAM slave must be reset together with the block, so no transaction survives a reset. Write data carries no ID, so a write burst cut by a reset could not be told from a new one. An R beat or B response whose ID has no outstanding transaction is still accepted and dropped.

Reduced circulant size
----------------------

Layout and formal builds set a smaller circulant size Z, a power of two from 16 to 128, with the macro ``BS_Z``. The ports keep their widths, and only the streams change:

- A sense packet keeps two beats a block column (288 a plane). The first beat of column c holds its lanes in ``s_sense_tdata[Z-1:0]``, and the rest of that beat and the whole second beat are ignored and take no part in the erased-page count.
- The information block is Z x 16 bytes, the user bytes followed by their CRC-32, and data beat b still holds its bytes 16b to 16b+15. A job that ends OK or erased therefore sends Z data beats and the status beat (16 at Z = 16).
- A defect slot's position is at most 144 Z - 1, and the learner never writes a larger one.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``JOB_SUBMIT`` with the job queue full
     - ``pslverr``, job not queued
   * - ``CPL_POP`` with the completion queue empty
     - ``pslverr``, nothing changes
   * - completion pushed in the last cycle of a ``CPL_POP``
     - both take effect, the entry popped is the oldest one before the push
   * - matrix write or ``MATRIX_COMMIT`` while a job is queued or in a slot
     - ``pslverr``, write ignored
   * - ``JOB_SUBMIT`` between a matrix write and a passing commit
     - ``pslverr``, the matrix is not valid
   * - write to a locked register while busy
     - ``pslverr``, write ignored
   * - two jobs on one codeword
     - both run, each on its own reads, in any order, completions in the order they finish
   * - two jobs with one tag
     - both run, the completions are told apart only by order
   * - a sense packet whose identifier matches no outstanding request
     - dropped up to its ``TLAST``, ``TID_DROPS`` counts it
   * - the first beat of a packet taken in the cycle its read times out
     - the beat wins, the packet starts and the read goes on
   * - the first beat of a packet whose handshake falls in the cycle its read times out, or that the block still holds back in that cycle
     - the read ends timed out, and the packet is a late packet (next row) whose identifier is owed for one cycle
   * - a late packet after its read timed out before the packet started
     - the slot's requests skip its identifier until it starts, also after the generation has wrapped, so the packet is dropped as above
   * - a late packet that starts while its slot chooses the generation of its next request
     - the request carries that generation or a later one, and the order is free (see Sense requests)
   * - a late packet of a slot whose 63 generations other than its last are all owed
     - the slot's waiting request is offered within the bound given under Sense requests, with that generation or another freed meanwhile
   * - sense beats before the reset flush has ended
     - dropped as above
   * - two lookups of one entry while its fill is in flight
     - one DRAM read, both answered from it
   * - a lookup of an entry whose learner write-back has not had its response
     - the lookup waits for the response and sees the written entry, or misses after an error response
   * - two learning jobs on one codeword
     - the learner updates the entry for one and then for the other, in the order their output packets ended
   * - a packet that ends while the learner has yet to finish for a job whose packet ended earlier
     - the later entry waits until the learning job's entry has been pushed after its write response
   * - a defect lookup whose job ends before its result
     - the lookup is dropped, no result is reported, and the slot's next job never sees its mask
   * - a defect lookup still waiting on the scheduler's port when its job ends, and a lookup of the slot's next job
     - the old lookup is held until the cache takes it and is then dropped with no result, and the next lookup of the slot is offered two cycles after that at the earliest
   * - a MASK_BAD result of a job whose 3-bit decode passed while the lookup was still live
     - the defect-bad flag is set when the result arrived before the slot asked for the data packet after the CRC-32 check, and is clear otherwise. That cycle is not seen at the ports, so the order is free
   * - a lookup while the learner holds the line and has not started its commit
     - the lookup sees the old entry, except on a rebuild line, where it waits for the write response
   * - a prefetch of an entry whose fill or write-back is in flight
     - counted as a hit, no DRAM read
   * - a lookup in the cycle the last beat of its entry's fill arrives
     - answered from that fill, no second read
   * - a defect lookup that hits in the cycle a fill, a write-back or a rebuild line with a waiting lookup ends at the cache's tag stage, with the mask expander idle
     - either may be expanded first, so the order of the two mask results, and of the jobs' output packets and completions that follow from them, is free
   * - defect lookups of several slots waiting on ended fills, write-backs or rebuild lines, and a hit decided after they ended, all for the mask expander
     - the waiting lookups are expanded first, in the order their transactions ended at the tag stage (by the end of the re-read after an error response), the lowest slot first on a tie, and the hit after them
   * - two keys whose entries share one table address
     - one line serves both, the entry belongs to the key in its header
   * - a read of an entry whose write-back has not had its response
     - never issued, the lookup joins the write-back
   * - reset with DRAM reads or a write outstanding
     - the transactions are abandoned, and responses that arrive after reset are accepted and dropped
   * - a learner lookup that finds its entry corrupt (all beats OKAY, checks failed)
     - the learner looks the key up again in the next cycle, and each read counts in ``DEFECT_MISSES`` and ``DEFECT_BAD`` as usual
   * - a learner lookup whose read has a beat that is not OKAY, in its first or second read
     - the update is abandoned, nothing is rebuilt or written
   * - a bit flipped on the bus in the learner's first read of a good entry
     - the second read passes, the learner updates the good entry, ``DEFECT_BAD`` counts 1 and ``DEFECT_REBUILDS`` nothing
   * - a corrupt entry whose header holds another key
     - corrupt for the learner's key, rebuilt for it on a second corrupt read
   * - a rebuild whose job gives no evidence
     - an entry with the job's key, the valid bit and no slot is written
   * - a lookup or prefetch of an entry while the learner's second read of it is in flight, until that read ends at the cache's tag stage four cycles after the R handshake of its last beat
     - it joins that read, and gets MASK_BAD if the entry is corrupt again, or the entry if it passes
   * - a lookup of an entry from the end of the learner's second corrupt read at the tag stage until the rebuild's write response
     - counted as a hit, it waits and sees the rebuilt entry, or reads the entry again after an error response
   * - a prefetch of an entry being rebuilt
     - counted as a hit, no DRAM read
   * - reset during the learner's second read or a rebuild
     - abandoned with the rest of the block, DRAM holds the corrupt entry unless the write reached it, and a later learning job rebuilds it again
   * - a learning job on a codeword while the learner rebuilds its entry for an earlier job
     - it waits for the rebuild's write response and then finds the rebuilt entry present, or, after an error response, reads the entry again and may rebuild it again
