==========================================
Roanne-BDM interface specification
==========================================

1. Function
===========

Roanne-BDM receives the time-multiplexed output of a digital channelizer for 16 carriers,
demodulates every burst that the burst time plan schedules, decodes its LDPC code block and
delivers the payload followed by a status word. Every scheduled slot ends in exactly one outcome,
which is reported in the status FIFO and on the output stream. The block runs on one clock of
96 MHz, which carries the aggregate of 48 Msym/s at two samples per symbol.

This document specifies what is seen at the ports and registers. Numbers here are binding for the
design and for its verification.

2. Ports
========

The ports of ``rbd_top`` are listed in the following table. All signals are synchronous to
``clk`` except ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - Clock, 96 MHz
   * - rst_n
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously inside the block
   * - s_axis_tvalid
     - in
     - 1
     - Sample valid
   * - s_axis_tready
     - out
     - 1
     - Sample ready, low in reset and during the memory sweep, otherwise high
   * - s_axis_tdata
     - in
     - 24
     - Sample, I in bits 11:0 and Q in bits 23:12, two's complement
   * - s_axis_tuser
     - in
     - 4
     - Carrier tag of the sample
   * - sf_pulse
     - in
     - 1
     - Superframe pulse, high for one clock in the clock in which slot_count changes to the
       first slot of a superframe
   * - slot_count
     - in
     - 32
     - Slot counter, a change marks a slot boundary
   * - paddr
     - in
     - 16
     - APB4 byte address
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 write strobes, a partial write is refused with pslverr
   * - pprot
     - in
     - 3
     - APB4 protection, ignored
   * - pready
     - out
     - 1
     - APB4 ready, low in reset and during the memory sweep
   * - prdata
     - out
     - 32
     - APB4 read data
   * - pslverr
     - out
     - 1
     - APB4 error response
   * - m_axis_tvalid
     - out
     - 1
     - Output beat valid
   * - m_axis_tready
     - in
     - 1
     - Output beat ready
   * - m_axis_tdata
     - out
     - 64
     - Payload bytes or status word
   * - m_axis_tkeep
     - out
     - 8
     - Valid bytes of the beat
   * - m_axis_tlast
     - out
     - 1
     - Last beat of a packet, set on every status word
   * - m_axis_tuser
     - out
     - 1
     - Set on the status word beat
   * - irq
     - out
     - 1
     - Level interrupt

3. Clock, reset and memory sweep
================================

There is one clock domain. ``rst_n`` is synchronized inside the block. It is asserted
asynchronously and released on the second rising edge of ``clk`` after it goes high.

A reset clears every control register, every context, both plan entry counts, the status FIFO,
the statistics and the error log. After the synchronized reset is released, every protected
memory is swept to the all-zero codeword, so that neither scrubbing nor a read of an unwritten word
reports an error. The LLR pool banks are swept in parallel, and the sweep takes 8,192 clocks plus a
few clocks of pipeline.

While reset is asserted and until the sweep has finished, ``s_axis_tready`` and ``pready`` are
low. A sample offered in the first clock after reset is released is therefore not accepted until
the sweep ends, and an APB access started in that clock is held in its access phase until
``pready`` rises, then completes normally. No port accepts a transfer while the logic behind it is
in reset or sweeping. There is a single reset domain, so a reset always resets the whole block.

4. Time base
============

A change of ``slot_count`` between two clocks marks a slot boundary. ``sf_pulse`` is high in the
clock in which ``slot_count`` changes to the first slot of a superframe. The slot index is
``slot_count`` minus its value at the last superframe pulse, taken modulo 2\ :sup:`16`.

Each carrier's samples are numbered by a running 32-bit sample count. The first sample of a
carrier received after a slot boundary is sample 0 of that slot for the carrier, and its count is
latched as the carrier's slot base. The nominal start of a burst is the slot base of its start slot
plus twice its start offset in symbols. A burst may arrive up to 8 symbols before or after its
nominal start.

Both counters wrap in service, ``slot_count`` after 2\ :sup:`32` slots and a carrier's sample count
after 2\ :sup:`32` samples, and nothing changes at a wrap. Two slot counts, or two sample counts,
are compared by their difference modulo 2\ :sup:`32` taken as a signed number, so they are ordered
correctly while they lie less than half the counter range (2\ :sup:`31`) apart.

5. Burst time plan
==================

5.1 Entry layout
----------------

The plan holds up to 512 entries per bank. An entry is written as four 32-bit words. Each word is
stored with its own SECDED(39,32) code, so a write never needs a read-modify-write. The fields of
an entry are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 12 26 52

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - slot
     - Start slot index within the superframe
   * - 0
     - 27:16
     - offset
     - Start offset within the slot, in the carrier's symbols
   * - 0
     - 31:28
     - carrier
     - Carrier number
   * - 1
     - 11:0
     - data_len
     - Data symbols D, 1 to 3,794
   * - 1
     - 13:12
     - modulation
     - 0 QPSK, 1 8PSK, 2 16APSK, 3 invalid
   * - 1
     - 17:14
     - rate
     - Code rate index 0 to 8 (1/5, 1/4, 1/3, 2/5, 1/2, 3/5, 2/3, 3/4, 4/5)
   * - 1
     - 25:18
     - bytes
     - Payload size in bytes, 32 to 192
   * - 1
     - 31:26
     - reserved
     - Must be zero
   * - 2
     - 15:0
     - terminal
     - Terminal identifier, copied to the report
   * - 2
     - 31:16
     - amplitude
     - Expected RMS amplitude of the burst's samples, UQ12.4 in LSB
   * - 3
     - 31:0
     - reserved
     - Must be zero

Entries must be listed in start order and an offset must lie within its slot. The code rate index
selects the 16APSK ring ratio and is reported. The effective code rate follows from the payload
size and the burst length.

5.2 Banks, counts and swap
--------------------------

There are two banks. One is active and is walked by the scheduler. The other is the shadow bank,
which software writes. Each bank has an entry count. The scheduler walks the active bank from entry
0 to its count, so entries beyond the count are never scheduled. Both counts are zero after reset.

Software writes the shadow bank entries and the shadow count, then sets the swap request bit. The
swap takes effect at the next superframe pulse. At that pulse the scheduler first finishes the old
bank, and every entry not yet started is reported late (superframe ended) at one entry per clock.
Then the banks are exchanged and the walk restarts at entry 0 of the new active bank. Bursts
already started continue on the copy of their entry held in their context, so no slot ever uses
entries from two plans. The swap freezes the count of the bank that becomes active.

The swap request is set in the clock after the edge that completes the PLAN_CTRL write. A
superframe pulse sampled at that edge flushes the old entries without the swap, which then waits
for the next pulse.
From the clock in which the swap request is set until the flush and the exchange have finished,
writes to the shadow bank and to the shadow count are refused with ``pslverr`` and change nothing.
The swap-pending and flushing status bits show this window. A swap-done interrupt is raised when
the exchange happens. A superframe pulse with no swap pending still flushes the old entries and
restarts the walk of the same bank.

5.3 Validation
--------------

Each entry is corrected or flagged by its SECDED codes, then validated. An entry that fails ends
with outcome memory error and the reason of the following table, takes no context and is reported
like every other outcome.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Reason
     - Condition
   * - plan ECC
     - A word of the entry has an uncorrectable error
   * - plan range
     - Modulation 3, rate index above 8, payload bytes outside 32 to 192, or a reserved bit set
   * - plan carrier
     - The carrier is disabled in the carrier enable register
   * - plan length
     - D is zero or the burst length L exceeds 4,096 symbols
   * - plan rate
     - The effective rate K'/E lies outside 1/5 to 4/5
   * - plan overlap
     - The nominal start lies before the end of the carrier's previous burst, which is the last
       entry of the carrier whose detection window was opened

An entry that fails several rules reports the first of them in the order of the table.
The rate rule rejects an entry whose code cannot carry its payload. The overlap rule keeps two
contexts from reading the same samples as two bursts.

An entry with an uncorrectable word is reported with reason plan ECC, which takes priority over
the other plan reasons. Its report gives the bank and the entry index and marks each uncorrectable
word as unknown (sections 10.2 and 11). Every field of an unknown word reads as zero in the report
and in the status word, so an unknown word 0 gives slot and carrier zero and an unknown word 2
gives terminal zero. Fields of the other words are reported as read. An entry whose word 0 is
unknown is not counted in the statistics, because its carrier is not known.

An entry walked during a flush (section 5.2) ends late (superframe ended) whatever its fields, so
an entry that would fail validation reports no plan reason. The exception is an entry with an
uncorrectable word, which keeps reason plan ECC.

6. Burst format
===============

6.1 Structure
-------------

A burst is a 64-symbol preamble followed by data segments of 32 symbols, each closed by a
two-symbol pilot block. The last segment holds 1 to 32 data symbols and is also closed by a pilot
block. The burst length is L = 64 + D + 2·ceil(D/32) symbols, at most 4,096, so D is at most
3,794. Preamble, pilots and data have the same mean symbol energy. The samples are root-raised
cosine matched-filter outputs with roll-off 0.25 at two samples per symbol.

6.2 Unique word and pilots
--------------------------

The preamble is a QPSK unique word. Symbol k is exp(j(π/4 + q\ :sub:`k`·π/2)), where q\ :sub:`k`
is given below in transmission order, 16 symbols a group.

::

    3321103331010320 0221021223331010 3233331210010213 0012310231003120

The differential sequence q\ :sub:`k` − q\ :sub:`k−1` has an aperiodic autocorrelation peak of
63 and a largest sidelobe magnitude of 4.12 over lags 1 to 8 symbols (16 half-symbols), which is
23.7 dB below the peak. Both pilot symbols are exp(jπ/4).

6.3 Constellations
------------------

Bit b0 is the first bit of a symbol in the interleaved bit sequence. Every constellation has unit
mean energy.

- QPSK is Gray mapped as ((1 − 2b0) + j(1 − 2b1))/√2.
- 8PSK has its point m (0 to 7) at angle (2m + 1)π/8. The label of point m is the Gray code of m,
  with b0 its most significant bit.
- 16APSK has 4 points on an inner ring of radius R1 and 12 on an outer ring of radius R2 = γR1,
  with 4R1² + 12R2² = 16. γ depends on the code rate index as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Code rate index
     - γ
     - UQ3.5 value
   * - 0 to 6
     - 3.15625
     - 101
   * - 7
     - 2.84375
     - 91
   * - 8
     - 2.75
     - 88

The 16APSK labels (b0 b1 b2 b3) are placed as in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Ring
     - Labels at angles π/4, 3π/4, 5π/4, 7π/4 (inner) or π/12, 3π/12, ... 23π/12 (outer)
   * - Inner
     - 1100, 1110, 1111, 1101
   * - Outer
     - 0100, 0000, 1000, 1010, 0010, 0110, 0111, 0011, 1011, 1001, 0001, 0101

7. Code
=======

7.1 Code parameters
-------------------

Each burst carries one code block of the NR base graph 2 LDPC code (3GPP TS 38.212, section
5.3.2) with the NR CRC16 and rate matching. The parameters follow from the payload size A = 8 ·
bytes and D as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Rule
   * - K'
     - A + 16
   * - Kb
     - 10 if K' > 640, 9 if K' > 560, 8 if K' > 192, else 6
   * - Zc
     - Smallest of 36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160
       with Kb·Zc ≥ K' (3GPP TS 38.212, Table 5.3.2-1)
   * - K
     - 10·Zc
   * - F
     - K − K' filler bits, codeword bits K' to K − 1
   * - Ncb
     - 50·Zc
   * - Qm
     - 2, 3 or 4 for QPSK, 8PSK or 16APSK
   * - E
     - Qm·D
   * - rows
     - max(4, floor(last/Zc) − 7), at most 42, where last = E + F − 1 if E + F ≤ Ncb and
       Ncb − 1 otherwise

The rows rule counts the base graph rows whose parity columns carry transmitted bits. Rows 0 to 3
are always processed because their parity columns form the double-diagonal core. A row beyond the
count sees no channel information on its parity column and sends zero messages, so omitting it is
exact.

7.2 CRC
-------

The CRC is gCRC16(D) = D\ :sup:`16` + D\ :sup:`12` + D\ :sup:`5` + 1 of 3GPP TS 38.212, section
5.1, with the shift register initialized to zero. The payload bits a\ :sub:`0` to
a\ :sub:`A−1` are followed by the 16 parity bits. Payload byte 0 holds a\ :sub:`0` to
a\ :sub:`7` with a\ :sub:`0` as its most significant bit.

7.3 Rate matching and interleaving
----------------------------------

Rate matching follows 3GPP TS 38.212, section 5.4.2.1, with redundancy version 0 (k0 = 0), no
limited buffer (Ncb = N = 50·Zc) and filler bits skipped. The first 2·Zc codeword bits are
punctured, so circular-buffer position p holds codeword bit 2·Zc + p. E bits are taken from the
buffer, wrapping at Ncb. Bit interleaving follows section 5.4.2.2, so symbol j carries bits
e\ :sub:`i·D + j` for i = 0 to Qm − 1, with i = 0 as b0. The same rule applies for Qm = 3.

8. Detection
============

The detector searches 33 timing hypotheses at half-symbol spacing, from 8 symbols before to 8
symbols after the nominal start, and frequency offsets up to ±5% of the symbol rate. Two adjacent
hypotheses form a pair whose power is the sum of their squared differential correlation
magnitudes. The best pair passes when its power exceeds η·(16·N)² and its summed correlation lies
within 45 degrees of the positive real axis, which is a frequency within 1/8 of the symbol rate.
η is the detection factor (UQ4.4) and N is the carrier's idle noise floor, the mean sample power
shifted right by 8 in LSB², as it stood before the window. The floor is a leaky average with the
weight set by NOISE. It takes no sample from 32 to 95 samples before the nominal start of any
requested window until 32 samples after its nominal end, so it never depends on how the windows
of a carrier are timed against other traffic. A carrier whose windows follow each other without
idle samples keeps the floor it had before them. The reset value of η is 4.5625. With it the
preamble detector testbench (``make test TESTS=preamble_detector``) measured 4 false detections
in 5,989 empty windows and 6 misses in 3,196 bursts at Es/N0 of −0.15 dB. A slot whose window has
no passing pair ends with outcome no burst.

Hypotheses that start more than half a symbol before the detected end of the previous burst on the
same carrier are excluded. This keeps a strong data tail from passing the test in an empty slot
that follows it. The margin is half a symbol, not more, so that a burst that follows another with
the one-symbol guard is still found at its true start when the first burst arrived late. A slot
whose descriptor is refused ends with outcome memory error, and its window is still searched to
give the end for this rule. A window is not evaluated until the previous burst of its carrier has
given its end or ended.

9. Outcomes
===========

Every scheduled slot, that is every entry below the count of the bank walked in a superframe, ends
in exactly one outcome with one reason. The outcome is committed at a single point. The first claim
for a burst wins, and in one clock a unit's claim beats the watchdog. The outcomes and reasons are
given in the following table, with their codes.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 22 46

   * - Code
     - Outcome
     - Code
     - Reason
     - Condition
   * - 0
     - decoded
     - 0
     - none
     - The decoder met the stop rule and the CRC passed
   * - 1
     - CRC fail
     - 0
     - none
     - The decoder met the stop rule and the CRC did not match
   * - 2
     - not converged
     - 1
     - iteration maximum
     - ITER_MAX iterations ran without meeting the stop rule
   * - 2
     - not converged
     - 2
     - iteration budget
     - The job's cap was set by its carrier's share and the shared remainder of the superframe
       budget, and was reached without meeting the stop rule
   * - 2
     - not converged
     - 3
     - iteration deadline
     - Further iterations would pass the decode deadline
   * - 3
     - no burst
     - 4
     - detection
     - No hypothesis passed the detection test
   * - 4
     - late
     - 5
     - no context
     - No free context at the nominal start
   * - 4
     - late
     - 6
     - ring overrun
     - The burst's samples were overwritten before they were read
   * - 4
     - late
     - 7
     - input stall
     - The carrier delivered no sample for the stall timeout, or is disabled, after the entry's
       slot began and before its burst end was reached
   * - 4
     - late
     - 8
     - queue deadline
     - The decode deadline passed before the job started
   * - 4
     - late
     - 9
     - watchdog
     - The watchdog bound passed after the detected burst end, or the context bound passed
       before the burst end was reached
   * - 4
     - late
     - 10
     - slot missed
     - The entry's slot ended before the burst could start, also when ``slot_count`` skipped the
       slot
   * - 4
     - late
     - 11
     - superframe ended
     - The entry was not started when its superframe ended
   * - 5
     - memory error
     - 12 to 17
     - plan
     - The entry failed validation (section 5.3)
   * - 5
     - memory error
     - 18 to 21
     - ring, symbol, LLR, decoder
     - An uncorrectable error in that memory, or an access by a stale owner. The ring reason also
       covers the preamble detector's window store and descriptor table.
   * - 5
     - memory error
     - 22
     - state
     - An uncorrectable error in a unit's per-context state RAM before the outcome was committed

An input stall ends only entries whose slot has begun, so a short gap on the input ends the bursts
that overlap it and no later ones. The watchdog of a burst is armed at most 20 clocks after the
input accepts the sample at the detected burst end, because the carriers are checked in turn. It
fires after the programmed bound, at most 19,500 clocks, and can then wait behind other commits for
at most 129 clocks (an expiry and a claim for each other context, and one more claim), so every
outcome is committed within 19,650 clocks of its burst's end.

Every context also has a bound that does not depend on its samples arriving, whatever STALL
holds. A context whose burst end has not been reached 1,740,800 clocks after its allocation ends
late with reason watchdog, and its outcome is committed within 1,741,200 clocks of the allocation.
The bound is counted in steps of 1,024 clocks, so it can end a context from 1,739,776 clocks on.
It holds the longest burst at 0.25 Msym/s with the late half of its detection window (1,575,936
clocks) and the 20,000 clocks after its end, so it never ends a burst that is received in full. A
context whose end is reached within the bound is armed and keeps only its watchdog. So a carrier
that stops in mid-burst cannot hold a context, with stall detection on or off.

An uncorrectable memory error ends only the burst that owns the word. A burst's first write to an
LLR chunk never reads the old contents, so an error left in a free region by an earlier owner
cannot end a later burst.

The stop rule is met by the first full iteration in which every check is satisfied and no APP update
changes its hard decision. An APP holds its channel LLR before its first update, and an APP of
exactly zero reads as bit 0. A check counts as unsatisfied when its parity fails or when two or more
APPs of its row are exactly zero after its update, because two zero APPs in one check could both
flip without breaking it. A block whose LLRs are all zero never meets the rule and ends not
converged. With ITER_MAX 1 no burst meets the rule, because both punctured columns are in row 0 and
their APPs are still zero after its first update.

At each superframe pulse, and once after reset, every carrier's share is set to ITER_SHARE and the
shared remainder to ITER_BUDGET − 16 · ITER_SHARE, or zero if that is negative. A job's iteration
cap is charged to its carrier's share first and then to the remainder. The iterations that the job
does not run go back to the remainder, up to what it paid, and the rest to the share, but only
within the superframe that paid for them. A change of either register applies from the next pulse.

10. Output stream
=================

10.1 Packets
------------

Every committed outcome produces one packet on the output stream, in commit order. A decoded burst
gives its payload bytes followed by its status word. Every other outcome gives the status word
alone. No payload is sent without a CRC pass, and a packet, once started, always completes.

Payload byte n is placed in byte lane n mod 8 of beat n div 8, so byte 0 is in ``tdata[7:0]``
of the first beat. Every payload beat but the last has ``tkeep`` all ones, and the last has the
low ``tkeep`` bits set for its valid bytes. ``tuser`` and ``tlast`` are low on payload beats. The
status word is one beat with ``tuser`` and ``tlast`` high and ``tkeep`` all ones. A beat is held
stable while ``tvalid`` is high and ``tready`` is low.

The status words wait in a 16-entry queue. When it holds 12 words the decoder output is stalled
until the queue drains. When it holds 15, a status word for an outcome other than decoded is
dropped and counted in ``STREAM_LOST``. With the stream stalled, 17 status words are therefore
held (15 in the queue, one in the framer and one on the output beat) before a further word is
dropped. The status FIFO still records every outcome.

10.2 Status word
----------------

The fields of the 64-bit status word are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - slot
     - Slot index of the burst within its superframe
   * - 31:16
     - terminal
     - Terminal from the plan entry
   * - 35:32
     - carrier
     - Carrier
   * - 38:36
     - outcome
     - Outcome code (section 9)
   * - 43:39
     - reason
     - Reason code (section 9)
   * - 49:44
     - iterations
     - Decoder iterations of a decode that finished before the outcome was committed, whatever
       the outcome; zero where none finished
   * - 57:50
     - bytes
     - Payload bytes sent ahead of this word, zero unless decoded
   * - 61:58
     - unknown
     - Plan words with an uncorrectable error (bit 58 for word 0), zero unless the reason is
       plan ECC
   * - 63:62
     - reserved
     - Zero

11. Status FIFO
===============

Every outcome is written as a four-word report into a 64-entry status FIFO, which never waits for
the output stream. A report that finds the FIFO full is lost, counted in ``STATUS_LOST`` and
raises the overflow interrupt. Software reads ``STATUS_DATA0`` to ``STATUS_DATA3`` in any order,
and the read of ``STATUS_DATA3`` removes the entry. A read of an empty FIFO returns zeros and
removes nothing. The report fields are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - slot
     - Slot index within the superframe
   * - 0
     - 31:16
     - terminal
     - Terminal from the plan entry
   * - 1
     - 3:0
     - carrier
     - Carrier
   * - 1
     - 12:4
     - entry
     - Plan entry index
   * - 1
     - 15:13
     - outcome
     - Outcome code
   * - 1
     - 20:16
     - reason
     - Reason code
   * - 1
     - 26:21
     - iterations
     - Decoder iterations, as in the status word
   * - 1
     - 31:27
     - slips
     - Cycle slips repaired, saturating at 31
   * - 2
     - 15:0
     - esn0
     - Estimated Es/N0 in dB, signed Q8.8
   * - 2
     - 31:16
     - frequency
     - Frequency offset in turns per symbol, signed Q0.16
   * - 3
     - 15:0
     - timing
     - Timing offset from the nominal start in samples, signed Q8.8
   * - 3
     - 31:16
     - power
     - Power deviation from the expected power in dB, signed Q8.8

Measurements that a burst did not reach are zero.

A report with reason plan ECC has no measurements. Its word 2 holds the plan fields of the
following table instead, and its word 3 is zero.

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - 3:0
     - unknown
     - Plan words with an uncorrectable error, bit w for word w
   * - 2
     - 4
     - bank
     - Plan bank that the entry was read from
   * - 2
     - 31:5
     - reserved
     - Zero

11.1 Report tolerances
----------------------

The top-level testbench runs the fixed-point reference model on the samples that the design
receives and compares the report of every burst that both the design and the model detect. The
front end is not bit-true to the model, so each field is allowed a limit derived from the accuracy
of the estimators. The limits use the N = 64 preamble symbols and the Es/N0 ρ that the model
estimates, floored at −3 dB. The limits are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 38 46

   * - Field
     - Limit
     - Standard deviation σ
   * - esn0
     - ±4σ while the model's estimate is at most 20 dB, otherwise at least 18.5 dB
     - σ = 4.343 · sqrt((2 + 1/ρ) / N) dB
   * - frequency
     - ±(8σ + 2 LSB)
     - σ² = 3 / (2π² N (N² − 1) ρ) in turns² per symbol²
   * - timing
     - ±(8σ + 0.125) samples
     - σ² = 1 / (2π² ξ N ρ) in samples², ξ = 0.0863 for roll-off 0.25
   * - iterations
     - Decoded bursts only, nonzero and within 2 plus half the model's count
     - None
   * - power
     - ±(4σ + 0.25 dB)
     - σ = 8.686 · sqrt(1 / (2Nρ)) dB
   * - slips
     - Equal to the number of cycle slips that the testbench applied to the burst
     - None

For frequency and timing, σ is the modified Cramér-Rao bound (MCRB). The preamble estimator's
timing and phase must stay within 2 × MCRB in variance at the preamble Es/N0 of the 1%
packet-error points of QPSK 1/3 and 16APSK 2/3, and the frequency is held to the same factor. The phase is ``est.phase``, the
phase at the preamble centre with which the tracker starts to demodulate the burst. An estimate
more than one sample from the true start comes from a detection at a wrong hypothesis and is
counted apart, outside the variance. So the difference of two estimates from the same samples has
a standard deviation of at most 2σ, and the limit is four of those. The extra 2 LSB cover
quantization, and the extra 0.125 samples cover the bias of the parabolic timing interpolation.
The variances were measured only at −0.5 dB, near the QPSK 1/3 point, by the preamble estimator
testbench (measured results, section 2). They were not measured at the 16APSK 2/3 point, and the
frequency variance was not compared with the MCRB.

For Es/N0, σ is the spread of one data-aided estimate over the preamble. Both estimates share the
preamble noise but not the timing and phase that they are formed with, so their difference is held
to four times the spread of one, as in the demapper test. Above 20 dB both estimates are set by
implementation noise rather than by the channel, so only a floor is checked and no upper limit
applies. The decoder is bit-exact with the model for equal channel LLRs, but the LLRs differ
slightly, so the iteration count is compared loosely.

The power field is 10 log10(A² / 512²). A is the symbol amplitude estimated over the preamble and
the pilots ahead of the first data symbol, after the interpolator's gain of 512 over the plan
amplitude in LSB. A burst whose symbols at the strobe instants have the plan amplitude therefore
reports 0 dB, and the model's figure is 20 log10 of its own amplitude estimate over the plan
amplitude. σ is the spread of an amplitude estimate over N symbols, and the extra 0.25 dB covers
the log table. The slips field is compared with the slips that were sent, not with the model,
because the model's tracker does not repair slips. A slip reported on a burst that had none is a
wrong report.

A burst that the model decodes, fails or does not detect must end with the same outcome and the
reason of section 9 (none, iteration maximum or detection). Each test states how many bursts near
the decision thresholds may disagree. A late or memory error outcome never agrees.

12. Registers
=============

12.1 Map
--------

The APB4 slave has a 16-bit byte address and 32-bit registers. Reads and writes take at least
three clocks. An access to an unmapped or unaligned address, a write with ``pstrb`` other than all
ones, a write to a read-only register and a write of a value out of range complete with
``pslverr`` and change nothing. Only WATCHDOG, PLAN_COUNT and STATUS_THRESH have a range, and each
compares the whole 32-bit value with it. In every other writable register, bits outside the
register's fields are ignored by a write and read as zero. The status bits of PLAN_CTRL (bits 1 to
3) are read-only within a writable register, so a write to them is accepted and ignored. The
registers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Address
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ID
     - RO
     - 0x52424401
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - 0x2
     - Bit 0 enable, a flag for software with no effect on the block, bit 1 scrub enable
   * - 0x008
     - CARRIER_EN
     - RW
     - 0
     - One enable bit per carrier
   * - 0x00C
     - DETECT
     - RW
     - 0x49
     - Detection factor η, UQ4.4 (section 8)
   * - 0x010
     - WATCHDOG
     - RW
     - 19,500
     - Watchdog bound in clocks, a value above 19,500 is refused
   * - 0x014
     - STALL
     - RW
     - 2,048
     - Stall timeout in clocks, 0 turns stall detection off and 1 to 31 act as 32. The context
       bound of section 9 applies with every value
   * - 0x018
     - DEADLINE
     - RW
     - 16,000
     - Decode deadline after the detected burst end, in clocks
   * - 0x01C
     - ITER_MAX
     - RW
     - 20
     - Maximum decoder iterations, 0 to 63. With 0 a burst leaves the job queue as not converged
       (iteration maximum) without decoding
   * - 0x020
     - ITER_BUDGET
     - RW
     - 0xFFFFF
     - Decoder iterations per superframe, all carriers (section 9)
   * - 0x024
     - ITER_SHARE
     - RW
     - 0xFFFF
     - Iterations per superframe reserved for each carrier (section 9)
   * - 0x028
     - NORM
     - RW
     - 7
     - Min-sum normalization factor in eighths, 1 to 7, with 0 meaning 8/8
   * - 0x02C
     - LOOP
     - RW
     - 0xF7
     - Timing loop gains as right shifts, bits 3:0 proportional (Kp) and 7:4 integral (Ki), with
       15 turning a path off. Every value is accepted, but only Kp 5 to 8 with Ki 13 to 15 is
       supported, and other values must not be written. At the reset value bursts of every
       modulation decode with symbol rate offsets up to ±60 ppm. Beyond that, Ki must be 14 or 13
       (0xE7 or 0xD7), which hold ±250 ppm and ±200 ppm (demodulator specification, section 3.6)
   * - 0x030
     - NOISE
     - RW
     - 8
     - Shift of the leaky average of the idle noise floor, 0 to 12, and larger values act as 12.
       Until a carrier has 2^shift idle samples after reset its floor is about their mean. A
       change applies to the next idle sample
   * - 0x040
     - PLAN_CTRL
     - RW
     - 0
     - Bit 0 swap request (write 1) and pending, bit 1 pending, bit 2 flushing, bit 3 active
       bank
   * - 0x044
     - PLAN_COUNT
     - RW
     - 0
     - Entry count of the shadow bank, 0 to 512, refused while a swap is pending or flushing
   * - 0x048
     - PLAN_ACTIVE_COUNT
     - RO
     - 0
     - Entry count of the active bank
   * - 0x050
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt status (section 12.2)
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits
   * - 0x058
     - STATUS_THRESH
     - RW
     - 1
     - Status FIFO level that raises the threshold interrupt, 0 to 64, 0 disables it
   * - 0x05C
     - STATUS_LEVEL
     - RO
     - 0
     - Reports held in the status FIFO
   * - 0x060 to 0x06C
     - STATUS_DATA0 to 3
     - RO
     - 0
     - Head report, the read of word 3 removes it
   * - 0x070
     - STREAM_LOST
     - RO
     - 0
     - Status words dropped from the output stream, saturating
   * - 0x074
     - STATUS_LOST
     - RO
     - 0
     - Reports lost to a full status FIFO, saturating
   * - 0x078
     - SAMPLES_DROPPED
     - RO
     - 0
     - Samples dropped because their carrier was disabled, saturating
   * - 0x07C
     - CORRECTED
     - RO
     - 0
     - Corrected memory errors, saturating
   * - 0x080
     - ERRLOG_COUNT
     - RO
     - 0
     - Bits 4:0 entries held, bits 31:16 errors not held, saturating
   * - 0x084
     - UNCORRECTED
     - RO
     - 0
     - Uncorrectable memory errors and ownership violations, saturating
   * - 0x088
     - ERRLOG_CLEAR
     - WO
     - 0
     - Bit 0 written as one empties the error log, reads as zero
   * - 0x090
     - MEM_LOST
     - RO
     - 0
     - Memory errors not held in the error log, saturating (section 12.3)
   * - 0x100 to 0x17C
     - ERRLOG
     - RO
     - 0
     - Error log entry n in two words at 0x100 + 8n
   * - 0x400 to 0x5FC
     - STATS
     - RO
     - 0
     - Outcome count of carrier c and outcome o at 0x400 + 32c + 4o, saturating. Words 6 and 7
       of each carrier's block are unmapped and answer with pslverr
   * - 0x4000 to 0x5FFC
     - PLAN_SHADOW
     - RW
     - 0
     - Shadow bank, entry e word w at 0x4000 + 16e + 4w
   * - 0x6000 to 0x7FFC
     - PLAN_ACTIVE
     - RO
     - 0
     - Active bank, same layout

12.2 Interrupts
---------------

``irq`` is high while any enabled status bit is set. A status bit is set by its event and cleared
by writing one to it. An event in the clock of the clear keeps its bit set. The status threshold
event is present in every clock in which the level is at or above STATUS_THRESH, so its bit cannot
be cleared until the level falls below the threshold. The bits are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Name
     - Event
   * - 0
     - status threshold
     - The status FIFO level is at or above STATUS_THRESH
   * - 1
     - status overflow
     - A report was lost to a full status FIFO
   * - 2
     - error log
     - An error was added to the error log
   * - 3
     - uncorrectable
     - An uncorrectable memory error or an ownership violation
   * - 4
     - swap done
     - The plan banks were exchanged
   * - 5
     - input error
     - A sample arrived for a disabled carrier

12.3 Error log and statistics
-----------------------------

The error log holds the first 16 memory errors, corrected and uncorrectable, since reset or the
last clear. It takes an error from every memory in every clock, so no memory waits for it, and the
errors of one clock are entered in memory code order. An error that finds the log full is counted
in ERRLOG_COUNT bits 31:16. CORRECTED and UNCORRECTED count every error that reaches the log,
whether it is held or not.

Every SECDED word found with an error is one memory error. MEM_LOST counts the memory errors that
are not held in the log. These are the errors that find the log full and the errors that a memory
drops on their way to the log. A memory drops an error when its event register or queue is still
full. A plan table read and a decoder lane group each report one error a clock, which is marked
uncorrectable when any bad word of that clock is, and every other bad word of that clock is
dropped and counted. An error dropped before the log is not counted in CORRECTED or UNCORRECTED.

The plan table reports the lowest bad word of the entry. A decoder lane group reads up to 60
SECDED words in one clock: the 10 words of an APP column, the 40 check messages of a row and the
10 words of a hard decision column. It reports the first bad word in that order, lowest word
first. The address field of a decoder entry gives the read in bits 1:0 (1 APP, 2 check message,
3 hard decision) and the lane group in bits 3:2. A job ganged across several lane groups reports
one error a clock from each group.

A state RAM entry (memory 6) gives the unit in address bits 15:13 (0 timing engine, 1 tracker
measurement and set-up, 2 tracker emission, 3 demapper, 4 job queue, 5 report, 6 context manager)
and the context in bits 5:0. A correctable state word is corrected and written back with the
unit's next update of it.

Writing one to ERRLOG_CLEAR bit 0 empties the log and zeroes both fields of ERRLOG_COUNT and
MEM_LOST. Errors lost in the first clock of the clear's access phase are counted after the clear.
CORRECTED and UNCORRECTED are cleared only by reset. The fields of an entry are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - address
     - Word address within the memory
   * - 0
     - 23:16
     - syndrome
     - SECDED syndrome, 0xFF for an ownership violation
   * - 0
     - 26:24
     - memory
     - 0 plan, 1 ring, 2 symbol buffer, 3 LLR pool, 4 decoder, 5 preamble detector, 6 state RAM
   * - 0
     - 27
     - uncorrectable
     - Set for an uncorrectable error or an ownership violation
   * - 1
     - 5:0
     - context
     - Context of the access, where one applies
   * - 1
     - 11:8
     - generation
     - Generation of the access

The statistics count the outcomes of each carrier since reset, one 32-bit counter per carrier and
outcome. A plan entry whose word 0 is unknown is not counted (section 5.3).

13. Requests that meet
======================

Where two requests can meet on one address or resource, the outcome is given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests in one clock or overlapping
     - Outcome
   * - APB write to the shadow bank and a swap
     - A write accepted before the clock in which the swap request is set lands in the bank that
       becomes active. From that clock until the exchange, shadow writes are refused with pslverr.
   * - Swap request and superframe pulse in the same clock
     - The swap is pending from that clock and takes effect at the same pulse, after the flush. A
       pulse one clock earlier, at the edge that completes the PLAN_CTRL write, leaves the swap for
       the next pulse (section 5.2). Software must set the request earlier to be sure of a given
       superframe.
   * - Swap request during the flush of a pulse that had no swap pending
     - The swap stays pending after the flush, with shadow writes refused, and takes effect at the
       next pulse.
   * - Scrub write-back and a functional or APB write to the same word
     - The write wins. A write that reaches the word after the scrubber read it cancels the
       write-back.
   * - Watchdog and a unit's outcome claim in the same clock
     - The unit's claim is committed and the watchdog is ignored.
   * - Two unit claims for one burst
     - The first is committed. Claims in the same clock are taken in fixed port order, with the
       CRC and framer port first. Later claims are dropped.
   * - Kill and a unit holding the burst
     - The kill carries the context and its generation. Each unit drops the burst at its next clock
       and discards what it holds. A unit that sees a stale generation ignores the kill.
   * - Framer claim and a kill
     - A payload is sent only when the framer's claim was committed. A claim committed for the
       framer is never followed by a kill, so a started packet always completes.
   * - Status FIFO pop and a new report in the same clock
     - Both happen and the level is unchanged. When the FIFO is empty the pop removes nothing and
       the new report is kept, so the level becomes one.
   * - Error log clear and new errors in the same clock
     - Errors that reach the log in the first clock of the clear's access phase are kept. The log
       is emptied and they are held from entry 0, so ERRLOG_COUNT reads their number.
   * - Region release and grant in the same clock
     - The released region is free for a grant from the next clock.

14. Full-load operating point
=============================

The full-load test (``make load``) runs all 16 carriers at 3 Msym/s with back-to-back 256-bit
16APSK rate 2/3 bursts, a one-symbol guard and random frequency offsets up to ±5% of the symbol
rate. It runs at 12.8 dB, which is 1 dB above the 1% packet-error point of that mode.

The point was found with the double-precision twin of the reference model on single bursts, with
detection at the DETECT reset value, random phase and frequency offsets uniform over ±5%. The
noise reference was the mean power of an idle stream at the same noise level. The command was
``python3 dv/gen/rbd_load.py per <folder> --points 11.5 11.75 12.0 12.25 --trials 1000
--seed 13``, and its results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Es/N0
     - Bursts
     - Packet errors
     - PER
   * - 11.5 dB
     - 1,000
     - 26
     - 2.6 %
   * - 11.75 dB
     - 1,000
     - 13
     - 1.3 %
   * - 12.0 dB
     - 1,000
     - 6
     - 0.6 %
   * - 12.25 dB
     - 1,000
     - 5
     - 0.5 %

Interpolated in log PER, the rate crosses 1% at 11.8 dB. With about ten errors a point, the point
is known to about ±0.15 dB.
