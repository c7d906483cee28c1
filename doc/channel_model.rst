Channel model and FER study
===========================

We model a NAND word line by the threshold voltage (Vt) of each cell. A cell is programmed to one of N equiprobable levels, and its Vt is Gaussian around the level mean. The same model drives the FER study (``dv/fer/channel.py``) and the flash model of the top-level testbench, so every rule that changes a read bit is given here exactly.

Levels and wear
---------------

Level 0 is the erased level and levels 1 to N-1 are programmed. With level spacing D and wear parameter w:

- the mean of level i is i D for i of at least 1, and -0.5 D for the erased level, so the erased level sits 1.5 D below level 1
- the sigma of a programmed level is 0.05 V times w, and the erased level is 1.5 times wider
- read threshold T_i (i = 1 to N-1) lies halfway between the means of levels i-1 and i

.. list-table::
   :header-rows: 1

   * - Cell
     - Levels N
     - Spacing D
     - Pages
     - Soft step delta
   * - TLC
     - 8
     - 0.6 V
     - lower, middle, upper
     - 75 mV
   * - QLC
     - 16
     - 0.3 V
     - lower, middle, upper, top
     - 37.5 mV

Wear scales every sigma by the same factor. At w = 1 a TLC page is nearly error free, and the operating point below is at w = 3.46. The soft step delta is D / 8, which gives the largest mutual information of the 3-bit read at the operating point (it changes by under 0.1 % between D / 6 and D / 8).

Page bits
---------

Levels carry a reflected Gray code g(i) = i XOR (i >> 1). Page p (0 for lower) stores the complement of bit P-1-p of g(i), where P is the number of pages, so the erased level stores all ones. A page's bit changes only at its own thresholds.

.. list-table:: TLC levels
   :header-rows: 1

   * - Level
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - lower
     - 1
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - middle
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
     - 1
     - 1
   * - upper
     - 1
     - 0
     - 0
     - 1
     - 1
     - 0
     - 0
     - 1

The TLC lower page reads at T_4, the middle page at T_2 and T_6, and the upper page at T_1, T_3, T_5 and T_7. On QLC the lower page reads at T_8, the middle page at T_4 and T_12, the upper page at every T_i with i = 2 mod 4, and the top page at every odd T_i.

A codeword is written to one page. The other pages of the word line hold random data, so a cell whose codeword bit is b takes one of the N/2 levels that store b on that page, each with equal probability. Its Vt is the level mean plus the level sigma times a standard normal sample.

A stuck cell is given by its codeword position and a level. It takes that level whatever the data, and its Vt is drawn from that level's distribution like any other cell.

Reads
-----

A cell is on the upper side of a threshold when its Vt is at or above it. Let d be the distance from Vt to the nearest threshold of the page being read.

- H is the page bit of the level whose region (between adjacent thresholds) contains Vt.
- S1 is 1 when d < 2 delta.
- S2 is 1 when d < delta, or when 2 delta <= d < 3 delta.

So (S1, S2) encodes four reliability classes, and S1 alone is the weak zone of the 2-bit read.

.. list-table::
   :header-rows: 1

   * - Distance d
     - S1
     - S2
   * - below delta
     - 1
     - 1
   * - delta to 2 delta
     - 1
     - 0
   * - 2 delta to 3 delta
     - 0
     - 1
   * - 3 delta or more
     - 0
     - 0

A hard read returns H, a 2-bit read returns H and S1, and a 3-bit read returns H, S1 and S2. The flash channel controller senses at T, T +- delta, T +- 2 delta and T +- 3 delta around each of the page's thresholds for a 3-bit read. Because 3 delta is under D / 2, the zones of two thresholds never overlap. The table index is H for a hard read, {H, S1} for a 2-bit read and {H, S1, S2} for a 3-bit read, H being the most significant bit.

Region LLRs and tables
----------------------

The floating-point reference is fed the exact LLR of each region, ln P(region | 0) - ln P(region | 1), where P(region | b) averages the Gaussian probability of the region over the N/2 levels that store b. The values are limited to +-40.

The decoder takes a 4-bit channel value n and enters it into the APP companded, as E(n) = 0, 1, 2, 3, 5, 7, 10 or 14 for n = 0 to 7 (specification, section Decoder). The RTL tables hold, for each region, the channel value whose E lies nearest to 1.375 times the region's LLR, the smaller one on a tie, so one APP LSB is worth about 0.73 LLR units. ``dv/tests/cases/llr_tables.hex`` holds the TLC tables at the operating point, written by ``dv/fer/study.py --tables``. It has 12 lines of 8 hex digits, line 3 page_type + mode with mode 0 for hard, 1 for 2-bit and 2 for 3-bit. Entry i (the table index) is in bits 4i+3 to 4i, two's complement, and unused entries are zero. TLC has no top page, so page type 3 holds a copy of the upper page tables.

.. list-table:: Tables at w = 3.46, companded
   :header-rows: 1

   * - Page
     - Hard
     - 2-bit
     - 3-bit
   * - lower
     - 5 -5
     - 6 2 -6 -2
     - 6 4 3 1 -6 -4 -3 -1
   * - middle
     - 4 -4
     - 5 2 -5 -2
     - 6 4 3 1 -6 -4 -3 -1
   * - upper
     - 4 -4
     - 5 2 -5 -2
     - 5 4 3 1 -6 -4 -3 -1

At the operating point the exact 3-bit LLRs of the middle page are 7.23, 3.70, 2.22 and 0.74 for the four classes with H = 0, and the negatives for H = 1. The exact hard LLRs are 4.56, 3.86 and 3.15 (-3.39 for H = 1 on the upper page), and the exact 2-bit LLRs of the middle page 5.96 and 1.42. Only the middle-page 3-bit table was measured, and the other tables follow the same rule without a FER run. The earlier studies below used tables rounded from the LLRs times 1.5 and entered without companding, and they give those tables in their rows.

Code and encoder
----------------

The team's matrix image ``dv/tests/cases/code_matrix.hex`` is written by ``dv/code/gen_code.py`` with seed 20251. Every column sits in four layers that are at least three layers apart around the schedule cycle. Each of eight gap patterns (for example 7, 3, 3, 3) is used at all 16 rotations for the information columns, and the pattern 6, 4, 3, 3 for the parity columns, so every layer has exactly 36 circulants. Shifts are chosen greedily, rejecting any 4-cycle and keeping the candidate that closes the fewest 6-cycles, and then refined over six sweeps.

- The lifted graph has girth 6, with 64 base 6-cycles (16,384 lifted ones).
- The parity part has GF(2) rank 4,095.
- Because no column is shared by layers less than three apart, the pipeline model (one read a cycle, writes from 12 cycles after a layer's last read) has no stall at all. It stays stall free up to a write latency of 69 cycles.

The test encoder (``dv/code/encode.py``) fixes the last codeword bit (block column 143, lane 255) to zero and drops the last check row of layer 15, then solves the remaining 4,095 by 4,095 system with the inverse found by GF(2) elimination. The inverse is built from the matrix image on first use and cached under ``build/code/``. Every encoded word is checked to have a zero syndrome. The all-ones word is a codeword, but the encoder never produces it.

Operating point
---------------

We measure on the TLC middle page with 3-bit reads. The floating-point reference is flooding sum-product on the exact region LLRs, stopping on a zero syndrome or after 20 iterations. A frame fails when it does not reach a zero syndrome or ends on a word other than the one sent. The sweep uses 1,000 frames of seed 7001 at every point, with the same data and noise samples at every wear.

.. list-table:: Floating-point sweep, 1,000 frames
   :header-rows: 1

   * - Wear w
     - Raw BER
     - Failures
     - Mean iterations
   * - 3.30
     - 0.01726
     - 0
     - 7.21
   * - 3.40
     - 0.01940
     - 1
     - 10.09
   * - 3.43
     - 0.02005
     - 5
     - 11.62
   * - 3.44
     - 0.02028
     - 13
     - 12.28
   * - 3.45
     - 0.02050
     - 28
     - 13.02
   * - 3.46
     - 0.02073
     - 59
     - 13.84
   * - 3.47
     - 0.02095
     - 100
     - 14.74
   * - 3.48
     - 0.02117
     - 166
     - 15.58
   * - 3.50
     - 0.02162
     - 370
     - 17.38
   * - 3.55
     - 0.02275
     - 884
     - 19.71

The operating point is w = 3.46 (raw BER 2.07 %), where the reference fails 59 of 1,000 frames.

Fixed-point study
-----------------

At the operating point we ran plain offset min-sum, the decoder arithmetic the specification then held, in ``dv/fer/minsum_fixed.py``, with 20 iterations and early termination on, over the offset and the table scale. Rows marked 1,000 used the full frame set, the others screened 100 frames. The reference fails 59 of 1,000 and 6 of 100 of the same frames.

.. list-table:: Fixed-point failures at w = 3.46
   :header-rows: 1

   * - Scale
     - 3-bit table (H = 0)
     - Frames
     - Offset 0
     - Offset 1
     - Offset 2
     - Offset 3
   * - 0.5
     - 4 2 1 0
     - 1,000
     - 1,000
     - 1,000
     - 1,000
     - 1,000
   * - 0.625
     - 5 2 1 0
     - 1,000
     - 1,000
     - 1,000
     - 1,000
     - 1,000
   * - 0.75
     - 5 3 2 1
     - 1,000
     - 1,000
     - 981
     - 1,000
     - 1,000
   * - 1.0
     - 7 4 2 1
     - 100
     - 100
     - 85
     - 100
     - 100
   * - 1.25
     - 7 5 3 1
     - 1,000
     -
     - 821
     -
     -
   * - 1.5
     - 7 6 3 1
     - 1,000
     -
     - 674
     -
     -
   * - 1.5
     - 7 6 3 1
     - 100
     - 100
     - 70
     - 100
     - 100
   * - 1.75
     - 7 6 4 1
     - 1,000
     -
     - 905
     -
     -
   * - 2.0
     - 7 7 4 1
     - 100
     - 100
     - 98
     - 100
     - 100

We chose scale 1.5 and offset 1. The fixed-point decoder fails 674 of 1,000 frames where the reference fails 59, so the FER target of 1.5 times the reference is missed by a wide margin. The fixed-point decoder reaches 5 of 100 failures only near w = 3.40, about 0.15 dB in sigma below the reference. With a code this long the waterfall is so steep that this small gap becomes a factor of ten in failures.

Most of the loss comes from the number formats. Screening runs of experimental decoder variants, which are not kept in the project, on the same 100 frames (6 failures for the reference) separate the causes:

.. list-table::
   :header-rows: 1

   * - Decoder
     - Failures of 100
   * - layered sum-product, exact LLRs
     - 0
   * - layered offset min-sum in floating point, offset 0.5, exact LLRs
     - 7
   * - the same, channel LLRs from the 4-bit table at scale 1.0
     - 14
   * - the same, channel LLRs from the 4-bit table at scale 1.5
     - 44
   * - integer, 4-bit channel, 7-bit APP, 5-bit magnitude, channel doubled, offset 1, scale 1.0
     - 14
   * - integer, 5-bit channel, 7-bit APP, 5-bit magnitude, offset 1, scale 2.0
     - 11

The offset is counted in channel LLR steps, so an offset near 0.5 (the best offset in floating point) needs a scale near 2, which clamps the strongest two classes together. A finer offset alone does not close the gap, because rounding the channel LLRs to 4 bits already doubles the failures.

Arithmetic variants
-------------------

In a second study we kept every format of the specification of the time (4-bit channel LLR, 6-bit APP, check-node magnitudes saturated to 15, offset min-sum, 20 iterations) and the operating point, and varied only what the arithmetic leaves open:

- the table entries, chosen one by one instead of from one scale factor
- how the channel LLR enters the APP. The specification then took it as it is. With the shift, one channel LSB is worth two APP LSBs. With companding, channel magnitudes 0 to 7 enter as 0, 1, 2, 3, 5, 7, 10 and 14, and the sign is kept.
- the offset, which is always counted in APP LSBs
- a floor of 1 on the offset, so that mag = max(m - offset, min(m, 1)) in steps 2 and 6 of the specification's arithmetic. A nonzero magnitude then never drops to zero.

``dv/fer/minsum_fixed.py`` holds these as parameters, and ``dv/fer/study.py --variants`` runs the list below. We chose tables and offsets on the study frames (seed 7001, 59 reference failures) and measured the choice on the frames of the RTL run (seed 7002, 63 reference failures). The ratio is against the reference on the RTL frames.

.. list-table:: Variants at w = 3.46, failures of 1,000
   :header-rows: 1

   * - Arithmetic
     - 3-bit table (H = 0)
     - APP values
     - Offset
     - Seed 7001
     - Seed 7002
     - Ratio
   * - offset min-sum
     - 7 6 3 1
     - 7 6 3 1
     - 1
     - 674
     - 686
     - 10.9
   * - offset min-sum
     - 7 4 3 1
     - 7 4 3 1
     - 1
     - 505
     - 488
     - 7.7
   * - floor 1
     - 7 4 3 1
     - 7 4 3 1
     - 1
     - 329
     - 326
     - 5.2
   * - shift
     - 7 4 2 1
     - 14 8 4 2
     - 1
     - 879
     - 891
     - 14.1
   * - shift
     - 6 3 2 1
     - 12 6 4 2
     - 1
     - 413
     - 401
     - 6.4
   * - shift
     - 5 3 2 1
     - 10 6 4 2
     - 1
     - 316
     - 315
     - 5.0
   * - shift
     - 5 3 2 1
     - 10 6 4 2
     - 2
     - 981
     - 974
     - 15.5
   * - shift, floor 1
     - 5 3 2 1
     - 10 6 4 2
     - 1
     - 350
     - 332
     - 5.3
   * - companded
     - 6 4 3 1
     - 10 5 3 1
     - 1
     - 188
     - 206
     - 3.3
   * - companded, floor 1
     - 6 4 3 1
     - 10 5 3 1
     - 1
     - 118
     - 132
     - 2.1
   * - companded, floor 1
     - 6 5 3 1
     - 10 7 3 1
     - 1
     - 254
     - 247
     - 3.9

No variant reaches the target of 1.5 times the reference. The best one, companding with the floor, fails 132 of the RTL frames where the target allows 94. With plain offset min-sum the table 7 4 3 1 brought the failures from 686 to 488. Twenty other tables with the specification's entry were screened on the study frames, and each failed more than three in four of the frames it ran before the screen stopped it.

Screening runs of a floating-point copy of the layered decoder, which is not kept in the project, show where the margin goes:

.. list-table:: Floating-point layered decoder, failures of 1,000
   :header-rows: 1

   * - Decoder
     - Seed 7001
     - Seed 7002
   * - offset min-sum, exact LLRs, offset 0.35
     - 234
     -
   * - offset min-sum, exact LLRs, offset 0.5
     - 93
     - 98
   * - offset min-sum, exact LLRs, offset 0.65
     - 81
     - 88
   * - offset min-sum, exact LLRs, offset 0.8
     - 174
     -
   * - exact LLRs times 1.4, APP clamped to 31 and magnitudes to 15, offset 1
     - 100
     - 127
   * - channel values 10 5 3 1, otherwise the same (the companded variant)
     - 188
     - 206
   * - channel values 10.01 5.01 3.01 1.01, otherwise the same
     - 132
     - 152

We draw these conclusions:

- Layered offset min-sum itself, in floating point with exact LLRs and its best offset, fails 1.40 times as many RTL frames as the reference. The target leaves almost nothing for quantization.
- The best offset is near 0.65 of an LLR unit, so with an offset of one APP LSB the channel must enter at about 1.4 APP LSBs per LLR unit. The strongest class then needs 10 APP LSBs and the weakest 1. The specification's entry clamps the strong class at 7, and the shift cannot give an odd value, so only companding holds both ends.
- Clamping the APP and the magnitudes adds 19 failures at seed 7001 and 39 at seed 7002.
- Integer channel values cost most. A perturbation of 0.01 removes about two thirds of that loss, so much of it comes from exact ties, where a magnitude equal to the offset gives a message of zero. The floor keeps such messages at 1.

Even the best variant misses the target by a factor of 1.4. The third study keeps its companding and floor and changes the check-node rule.

Check-node rules
----------------

Layered offset min-sum in floating point already fails 1.40 times the reference, so in a third study we first compared check-node rules in floating point, on exact LLRs, with the layered schedule and the termination rule of the specification. ``dv/fer/layered.py`` holds the rules, and ``dv/fer/rules.py`` runs them on the study frames (``make fer-rules``, and ``make fer-rules FER_SEED=7002`` for the RTL frames). It caches the frames under ``build/fer/cache``. The rules were:

- normalized min-sum, where every message is the minimum times a factor, alone or followed by an offset
- a spread correction, where the edges other than idx take an extra offset from a small table indexed by min2 - min1. This is where box-plus differs most from min-sum. With a step of 0.5 LLR units the table 0.45, 0.3, 0.2, 0.1 follows ln(1 + exp(-d)).
- self-corrected min-sum, where a Q whose sign changed since the last iteration enters the check node as zero. The other edges of the row then get a zero message, while the edge itself still gets the message of the others.

Self-correction needs the old hard decision of Q. We keep the sign product S of every row in the record, so hd(Q_old) = S ^ sgn(e, r), and S counts the true sign of an erased Q. The original rule erases only where the old message was not itself erased. The flag variant keeps one more bit per edge and lane for that (640 by 256 bits, as large as the sign RAM). The record variant needs no flag. It erases only where the old message was not zero for certain, which the record shows: min1 > 0 for the edge at idx and min2 > 0 for the others. The no-flag variant erases on every sign change.

.. list-table:: Floating-point layered decoder, exact LLRs, seed 7001, failures of 1,000
   :header-rows: 1

   * - Rule
     - Failures
     - With the limit check
     - Mean iterations
   * - offset 0.5
     - 93
     -
     -
   * - offset 0.65
     - 81
     -
     -
   * - normalized 0.8125
     - 138
     - 129
     - 12.36
   * - offset 0.35, spread 0.45 0.3 0.2 0.1 by 0.5
     - 108
     - 101
     - 12.07
   * - offset 0.5, self-corrected, no flag
     - 64
     - 61
     - 12.56
   * - offset 0.5, self-corrected, flag
     - 43
     - 40
     - 11.72
   * - offset 0.5, self-corrected, record
     - 46
     - 44
     - 11.73
   * - normalized 0.875, offset 0.25
     - 44
     - 39
     - 10.31
   * - offset 0.5, spread 0.3 0.15 by 0.5, self-corrected, record
     - 43
     - 40
     - 11.90
   * - normalized 0.875, offset 0.25, self-corrected, record
     - 26
     - 23
     - 11.12

The first two rows are from the second study. The reference fails 59 of these frames. Two rules bring layered min-sum clearly under the reference: self-correction, where the record variant keeps almost all of the gain of the flag, and a factor of 7/8 with a small offset. Together they fail only 26 frames, the best floating-point figure of the study. Normalization alone and the spread correction with a small base offset are worse than a plain offset, and a spread on top of self-correction gains only 3 frames. We took self-correction to fixed point, where it meets the target alone. With magnitudes of at most 15 APP LSBs, a factor of 7/8 made of a shift and a subtraction changes only magnitudes of 8 and more, so in fixed point it would act as one more offset step on large magnitudes. It was not measured there.

The limit check column counts a frame as decoded when its final hard decisions at the limit have a zero syndrome, even though its last 16 passes were not all clean. Such frames are few (2 of 46 for the record variant, 5 of 59 in fixed point), so the specification keeps its termination rule, which needs no syndrome pass over the final word.

We then took the record variant to fixed point, with the companding and the floor of the second study, the offset of 1 APP LSB (about 0.73 LLR units, near the best floating-point offset) and the table 6 4 3 1. ``minsum_fixed.py`` and the bit-exact model of the decoder testbench hold it as the specification's arithmetic.

.. list-table:: Fixed-point variants, failures of 1,000
   :header-rows: 1

   * - Arithmetic
     - 3-bit table (H = 0)
     - Seed 7001
     - With the limit check
     - Seed 7002
     - Ratio
   * - companded, floor 1
     - 6 4 3 1
     - 118
     -
     - 132
     - 2.1
   * - companded, floor 1, self-corrected (record)
     - 6 4 3 1
     - 59
     - 54
     - 71
     - 1.13
   * - the same, with m - (m >> 3) in place of m before the offset
     - 6 4 3 1
     - 54
     - 46
     -
     -

The first row is from the second study. The seed 7002 figure of the second row was that of ``make fer`` before the magnitude limit of the next section, where the RTL gave the same 71 frames, and the ratio is against the 63 reference failures of seed 7002. Self-correction halves the failures in fixed point as it does in floating point, and the adopted arithmetic meets the target on both frame sets. Its cost in the decoder is the sign product in the record (one bit per row, 15 instead of 14 bits), two bits a lane from the record to the Q stage and one gate before the check node. The factor of 7/8 gains 5 frames on the study frames. It would cost one subtraction in each of the two message paths, and it is left for a later change together with a run on the RTL frames. The 5-bit magnitude and other tables were not measured.

Check-node magnitude limit
--------------------------

The arithmetic above ended 6 of the 1,000 frames of each seed with success on a word other than the one sent (frames 48, 86, 106, 552, 553 and 604 of seed 7002, and 143, 201, 212, 653, 804 and 977 of seed 7001). Every one of these words has a zero syndrome and differs from the word sent in all 36,864 bits. It is the complement, which is a codeword because every row has even weight. No low-weight codeword lies behind these frames, so the matrix was left as it is. The floating-point layered rules never clip the APP, flooding BP adds the channel value afresh in every iteration, and none of them ends a frame on a wrong word.

A trace of frame 48 of seed 7002 in the NumPy model shows the path. The hard decisions match the word sent from pass 191 on, and after pass 192 35,447 APP values sit at the limit of 31. Over the next 16 passes, with the word still right, the count of clipped values falls to about 4,000. From pass 206 the decisions turn, a few at first and then up to 6,700 in one pass, the complement is reached in pass 236, and 16 clean passes later the frame ends with success in iteration 16.

The cause is the clipping of the APP. A layered decoder holds the channel value only implicitly, as the APP less the messages of the bit's four checks. Once an APP is clipped at 31, what is left of its channel value is 31 less those messages. With magnitudes of up to 15 and an offset of 1, four messages reached 56, so the channel's share of a clipped APP could fall to -25, against the bit. When a weak edge lowered the minimum of a row, the other 35 edges of the row took smaller messages, and their clipped APP values had no reserve to keep. The shrinking spread from row to row, and the bits then followed their negative channel shares to the complement.

The specification now saturates the magnitude of Q at 7. Four messages then add up to at most 28, and a clipped value keeps at least 3 of channel value with its own sign at every offset. The record shrinks from 15 to 13 bits a row. The limit was measured on the study frames and on the RTL frames with ``dv/fer/minsum_fixed.py``:

.. list-table:: Fixed-point failures of 1,000 at w = 3.46
   :header-rows: 1

   * - Arithmetic
     - Seed 7001
     - Seed 7002
     - Successes on another word, both seeds
   * - magnitudes saturated to 15 (the arithmetic before)
     - 59
     - 71
     - 12
   * - to 10
     -
     - 61
     - 0
   * - to 9
     -
     - 61
     - 0
   * - to 8
     - 52
     - 64
     - 0
   * - to 7 (adopted)
     - 54
     - 59
     - 0
   * - to 15, with a 7-bit APP (limit 63)
     - 52
     - 61
     - 0

The rows for 8, 9 and 10 and the 7-bit APP are screening runs of a copy of the model that is not kept in the project, and the rows for 9 and 10 cover seed 7002 and its 6 miscorrections only. Limits of 9 and 10 still let four messages exceed 31, and 8 bounds them only at offsets of 1 and more. A 7-bit APP removes the cause too, but it widens the APP RAM and every APP path, while the limit of 7 narrows the record. The adopted limit fails 59 frames of seed 7002 against 63 for the reference, 0.94 times, and ``study.py --variants`` holds it as the last variant. The three frames 552 and 604 of seed 7002 and 804 of seed 7001 are kept as the decoder test ``dec_miscorrection``.

Frames for the RTL run
----------------------

``dv/fer/study.py --frames`` writes 1,000 frames of seed 7002 at the operating point into ``build/fer/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``frames_planes.hex``
     - per frame 432 lines, the H, S1 and S2 planes in that order, each 144 lines of 64 hex digits (lane 255 first)
   * - ``frames_code.hex``
     - per frame 144 lines, the codeword sent
   * - ``frames_settings.txt``
     - page type, read mode, offset, iteration limit, early termination and frame count
   * - ``frames_float.txt``
     - per frame the frame number, reference success (0 or 1) and iterations
   * - ``frames_fixed.txt``
     - per frame the frame number, fixed-point success, iterations, and 1 when the decoded word is the codeword

On these frames the reference fails 63 and the fixed-point model 59.

The RTL decoder testbench maps the planes through ``llr_tables.hex`` and writes ``build/fer/rtl_results.txt`` with one line ``frame success iterations word_ok unsatisfied`` per frame, where unsatisfied is the number of check rows that X fails under the loaded matrix. ``dv/fer/compare.py`` counts a frame as failed when success or word_ok is 0, prints both failure counts and their ratio, and exits non-zero when the RTL count exceeds 1.5 times the reference count, when a success leaves unsatisfied checks, or when a file is missing or short. With ``--exact`` it also fails on any frame whose first four fields differ from ``frames_fixed.txt``, since the fixed-point model is bit-exact to the specification. The reference result is cached and reused while the matrix and the settings are unchanged.

``make fer`` measures the RTL figure. It writes the frames when a script or the matrix has changed, runs the decoder testbench test ``fer`` in the simulator through the test runner (list ``dv/fer/fer.list``), and then runs ``compare.py --exact``. With check-node magnitudes of 15 it reported 71 failures against 63 for the reference, a ratio of 1.13, and every frame matched the fixed-point model. Of the 71 failures, 65 ended without success and 6 with success on the complement of the word sent. With the limit of 7 the fixed-point model fails 59 of these frames (``study.py --frames``), 0.94 times the reference, and ends none on another word. With the limit of 7, ``make fer`` reports 59 RTL failures against 63 for the reference, a ratio of 0.94. Every frame matches the fixed-point model, no success is on another word, and every success has a zero syndrome.

Mask-assisted operating point
-----------------------------

The customer's mask target is measured through the whole block with the top-level testbench (test ``mask_fer``), not with the Python study. Each frame is a codeword of the test pool written to a TLC middle page with 32 stuck cells. A stuck cell is pinned to a random level, as described above, at one of 32 distinct random positions. The flash model draws each frame's noise from a seed of its own, so every run sees exactly the same reads. Jobs use the 3-bit tables of ``llr_tables.hex``, offset 1, early termination and 20 iterations in every step.

- The unmasked run submits jobs with the 3-bit step only.
- The mask-assisted run first places each frame's entry in DRAM as the learner leaves it: a valid header, the 32 slots in ascending position, each with the page bit of its pinned level as stuck value and a hit count of ``LEARN_CFG.PROMOTE`` (3), and the CRC-16. It then submits jobs that start and end at the mask step. Such a job makes one 3-bit read, the same read that the unmasked run decoded, and decodes it with the mask.

A frame fails when its job does not complete OK. The testbench model checks every completion and output packet of both runs, so a frame is counted only when the block and the model agree on it.

The wear is chosen from the unmasked run alone, on frames 0 to 99, as the lowest point of the sweep at which at least 20 of the 100 frames fail. ``make mask-fer-sweep`` runs that sweep, one simulator run of 100 frames per wear, and prints the failures at each point.

An earlier choice of w = 3.38 and the figures measured there (39 mask-assisted against 255 unmasked failures in ``make mask-fer``) came from the previous decoder arithmetic, plain offset min-sum with channel values entered without companding and the older tables. They are replaced by the figures below. With the self-corrected arithmetic, the companded channel values and the current 3-bit tables, the unmasked run fails only 4 of the 100 frames at w = 3.38, so we repeated the sweep on the same grid before any masked run.

.. list-table:: ``make mask-fer-sweep``, unmasked, frames 0 to 99, 32 stuck cells a frame
   :header-rows: 1

   * - Wear w
     - Failures of 100
   * - 3.20
     - 0
   * - 3.25
     - 3
   * - 3.30
     - 1
   * - 3.35
     - 4
   * - 3.38
     - 4
   * - 3.40
     - 8
   * - 3.42
     - 14
   * - 3.45
     - 38

The lowest point with at least 20 failures is w = 3.45, and it is the new operating point. A finer grid was not needed because a point of the old grid qualifies. Without the stuck cells its raw bit error rate is 2.05 %, from the floating-point sweep above. Note that the few failures below w = 3.38 do not fall with the wear. Each of them ends before the iteration limit, on a zero syndrome whose word fails the CRC-32, which is the miscorrection of the section on the check-node magnitude limit rather than the waterfall.

``make mask-fer`` runs frames 0 to 999 at w = 3.45 in both ways, split into two simulator runs of 500 frames each, and fails when the mask-assisted run fails on more than half as many frames as the unmasked run.

.. list-table:: ``make mask-fer``, frames 0 to 999 at w = 3.45
   :header-rows: 1

   * - Run
     - Failures of 1,000
   * - unmasked, 3-bit step only
     - 371
   * - mask-assisted, mask step only
     - 71

The mask-assisted run fails on 0.19 times as many frames as the unmasked run, against the allowed 0.5, so the target is met. The mask rescues 306 of the unmasked failures. Six frames that decode unmasked fail with the mask, and each of them ends on a zero syndrome before the iteration limit, as the miscorrections above do. Frames 0 to 99 of the unmasked run fail exactly as at w = 3.45 in the sweep. The two runs take about 10 minutes on three cores.

The sweep and the runs above were measured with check-node magnitudes of 15. With the limit of 7 we repeated both on the same grid and frames:

.. list-table:: ``make mask-fer-sweep`` with the limit of 7, unmasked, frames 0 to 99
   :header-rows: 1

   * - Wear w
     - Failures of 100
   * - 3.20, 3.25, 3.30 and 3.35
     - 0 each
   * - 3.38
     - 2
   * - 3.40
     - 4
   * - 3.42
     - 11
   * - 3.45
     - 37

The failures now fall with the wear, and the lowest point with at least 20 failures is still w = 3.45, so the operating point stands. ``make mask-fer`` gives 363 unmasked and 60 mask-assisted failures of 1,000, 0.17 times, against the allowed 0.5. The mask rescues 303 frames and loses none, and every success of both runs had a zero syndrome. A later run on the same frames gave the same figures and took 14.5 minutes with ``JOBS=2`` on a shared machine.
