===============================
Roanne-BDM demodulator back end
===============================

1. Design
=========

The demodulator back end takes a burst from the preamble estimate to soft bits. The timing engine
interpolates the burst from the sample ring and writes one symbol per symbol period into the
burst's region of the symbol buffer. The phase tracker reads the region, removes frequency and
phase, and passes the symbols to the demapper, which estimates amplitude and Es/N0 and forms one
LLR beat per data symbol. All four units serve every context and keep per-context state in RAM or
in small flop tables indexed by context number.

The modules are listed in the following table. The package rbd_phase_tracker_pkg holds the
tracker's state words and burst geometry, and rbd_timing_pkg the timing engine's state words.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - rbd_timing
     - Job issue, ring reads, per-context state, gain to SYMBOL_RMS, symbol output
   * - rbd_timing_farrow
     - Cubic Farrow interpolation of the on-time and mid-point strobes
   * - rbd_timing_loop
     - Gardner detector, proportional-integral loop and next strobe
   * - rbd_symbuf
     - 32 regions of 256 symbols with SECDED, owner check, scrubbing and sweep
   * - rbd_phase_tracker
     - NCO derotation, pilot block phases, smoothing, interpolation and slip repair
   * - rbd_demapper
     - Data-aided amplitude and Es/N0, normalization, max-log LLRs, burst metrics
   * - rbd_demapper_llr
     - Normalization, distance metrics, per-bit minima and LLR scaling
   * - rbd_demapper_metrics
     - Es/N0, power and noise reports through log and power-of-two tables
   * - rbd_phase_tracker_cursor
     - Symbol position, smoothing radius and emission order of a tracker job
   * - rbd_phase_tracker_cordic
     - Derotation, pilot accumulation and block angle
   * - rbd_phase_tracker_step
     - Unwrapping, slip test and drift of each block phase
   * - rbd_phase_tracker_issue
     - Job choice over the contexts, measurement runs and output credit
   * - rbd_phase_tracker_state
     - Per-context state words in RAM and their forwarding within a run
   * - rbd_phase_tracker_output
     - Symbol queue with kill filtering, region release and slip report

2. Symbol flow between the units
================================

A symbol is addressed by its position in the burst, counted from the first preamble symbol. The
region holds the position modulo 256. The timing engine broadcasts the number of symbols written
(``sym_written``) after each write, and the tracker broadcasts the lowest position it still needs
(``sym_freed``). The timing engine writes position n only while n is below the freed count plus
256, so a full region stalls that context and the ring absorbs the delay.

The broadcasts and streams that join the units are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Signal
     - Type
     - Meaning
   * - symbuf_wr
     - rbd_symbuf_wr_t
     - Timing engine to buffer, one symbol with its tag, region and position
   * - symbuf_rd, symbuf_rsp
     - rbd_symbuf_rd_t, rbd_symbuf_rsp_t
     - Tracker reads, answered two clocks later with no ready, in request order
   * - sym_written
     - rbd_sym_count_t
     - Symbols of the context written so far
   * - sym_freed
     - rbd_sym_count_t
     - Lowest position the tracker still needs
   * - est_valid, est_ready, est
     - rbd_est_t
     - Consumed by the timing engine; the tracker watches the same handshake for the frequency
       and phase
   * - sym
     - rbd_sym_t
     - Tracker to demapper
   * - llr
     - rbd_llr_beat_t
     - Demapper to dematcher

The timing engine takes the carrier, length and amplitude from ``est.desc`` and asks for its
symbol region when it accepts the estimate, a few clocks ahead of the first symbol.

3. Timing engine
================

The on-time strobe of symbol k starts at ``start_sample + start_frac / 256`` and the mid-point
strobe lies one sample earlier. Both are cubic Lagrange interpolants of four ring samples in Farrow
form. The square of the fraction is formed as the loop state is written and the cube beside the
coefficients, and the three products are summed and rounded once, so the polynomial takes one
pipeline stage. The Gardner error is
Re{y*(k - 1/2) (y(k) - y(k - 1))}, positive when the strobes are late, and the next strobe is
placed two samples on, less the loop output. The error is first divided by 16, so that the reset
values of the loop register give a stable loop in noise. The loop output is the scaled error
shifted right by ``ctrl.loop_kp_shift`` plus an integrator fed by the scaled error shifted by
``ctrl.loop_ki_shift``, and it is limited to half a sample. A shift of 15 turns its path off, so
the strobes then follow the feedforward estimate exactly.

The LOOP reset value sets a proportional shift of 7 and turns the integral path off, because with
any integral path the timing wanders over a long burst at Es/N0 of 0 to 3 dB. Without it, a symbol
rate offset leaves a timing error that grows with the offset (about 0.04 samples at 20 ppm by the
end of a 2,538-symbol burst in a model of the loop arithmetic). Software can set an integral shift
where terminals have larger clock offsets.

The gain is 512 x 16 / ``desc.amplitude``, formed once per burst from rbd_reciprocal. A job handles
one symbol of one context and may read one ring word, which it requests only when the carrier's
``sample_count`` covers the samples the burst will take from it. That is the whole word except for
the last words of a burst, so a burst whose carrier stops in the middle of a word still ends. The
engine issues one job per clock over all contexts, and a context waits for its previous job, which
writes its loop state seven clocks after issue, so one context is served every eight clocks. A ring
response with status overrun or ECC ends the context with a claim (late with ring overrun, or
memory error with ring ECC).

4. Symbol buffer
================

The buffer holds 32 regions of 256 words of 24 data bits and 6 check bits (SECDED with the
check width of rbd_secded_enc). It accepts one write and one read per clock and answers a read two
clocks later. Every access is checked against the owner table, which follows the region grant and
release events. An access from another context or a stale generation is dropped, a read returns
``error``, and the access is logged as an uncorrectable event with syndrome 0xFF. A single-bit
error is corrected in flight and logged. A double-bit error is logged, flagged in the response and
claimed as memory error (symbol buffer ECC) for the owner.

After reset the buffer writes the all-zero code word to all 8,192 words, which takes 8,192 clocks,
and holds both ready signals low until ``sweep_done``. With ``ctrl.scrub_enable`` set, the scrubber
reads one word in each clock without a functional read, writes a corrected word back in a clock
without a functional write, and abandons the write-back if a functional write reached the word
after its read. Read events and claims are registered before their queues, because the decode
follows a macro read, so they reach their queues one clock after the check. An event that finds
its queue full is dropped and counted on ``mem_event_lost``.

5. Phase tracker
================

The tracker derotates symbol n by the NCO phase ``phase0 + freq x n``, where ``phase0`` moves the
estimator's phase from the preamble centre (symbol 31.5) to symbol 0. It measures the preamble
phase over the unique word and the phase of each pilot block, and it unwraps each block phase
against the previous one. Slips are tested against two tracks, each predicted as its phase plus
the drift times the number of blocks since it was last updated. A block further from the fast
track's prediction than the modulation's threshold is a slip candidate, from block 3 on. The
candidate and the next two blocks are then averaged against the slow track's prediction, and the
slip is taken at the candidate when the mean exceeds the threshold by the slip margin. A
following block on the other side of the fast prediction drops the candidate as an outlier, and
so does a mean below the margin. Near the end of a burst the candidate is tested on the blocks
that remain. The thresholds are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Modulation
     - Threshold
     - Turns, Q0.16
   * - QPSK
     - pi/4
     - 8192
   * - 8PSK
     - pi/8
     - 4096
   * - 16APSK
     - pi/12
     - 2731

A block phase comes from two pilot symbols, so at Es/N0 = 6 dB its error is about 0.04 turns
rms, and a test of single steps against the QPSK threshold of 1/8 turn fires on several percent
of blocks. The margin is therefore scaled to the measured spread, an average of the slow track's
deviation magnitude clipped at twice the threshold. The spread is about 0.93 of the block phase's
standard deviation, against 0.99 when it was taken on the fast track, whose own error adds a
third of the block variance. It is set to a quarter of the threshold by the preamble and updated
by every accepted block after block 0, with weight 1/2 at block 1, 1/4 at blocks 2 and 3 and 1/8
after that, so that a short burst learns it in a few blocks. The margin is 2 spreads. While 3
spreads reach the threshold no block is a candidate and every block is accepted. In the slip
model at 16APSK and 15 dB this gate is open for about 63% of blocks after block 30, against 25%
for the previous rule of 3.5 spreads on the fast track.

An accepted block moves the fast track half way from its prediction to its phase, the slow track
a quarter of the way and the drift by 1/8 of the fast track's difference. A slip moves both
tracks to the block's phase. Because a slip is settled two blocks after its candidate, a segment
is set up only once the blocks up to six ahead of it are measured.

Note that a true slip is missed where the spread closes the test. Its segment is then smoothed
across the step, and the burst will usually fail to decode. This is accepted because a false
repair rotates the rest of a burst that would otherwise decode. The slip test is modelled in
floating point by ``dv/unit/phase_tracker/slip_model.py``, with 73-block bursts and no slip for
the false slips and a step of twice the threshold at block 6 of 12 for the true ones. Its
figures for 4,000 bursts per point are given in the following table, with the test of the
previous release (3-block mean on the fast track, margin of 2.5 spreads) for comparison.

.. list-table::
   :header-rows: 1
   :widths: 20 14 33 33

   * - Modulation
     - Es/N0
     - False slips per block, previous / this release
     - True slips found, previous / this release
   * - QPSK
     - 0 dB
     - 0.014% / 0.015%
     - 12% / 10%
   * - QPSK
     - 6 dB
     - 0 / 0
     - 47% / 63%
   * - QPSK
     - 10 dB
     - 0 / 0
     - 90% / 97%
   * - 8PSK
     - 15 dB
     - 0 / 0
     - 82% / 92%
   * - 16APSK
     - 12.8 dB
     - 0.002% / 0.001%
     - 25% / 31%
   * - 16APSK
     - 15 dB
     - 0 / 0
     - 42% / 55%
   * - 16APSK
     - 20 dB
     - 0 / 0
     - 92% / 98%

The two tests are equal within the model's spread at QPSK 0 dB, where neither finds many slips.

The smoothed phase of block j is the mean of the unwrapped phases over j - r to j + r, where r is
the largest radius up to 4 that stays inside the burst and does not cross a slip. A data symbol
takes the straight line between the smoothed phases of the blocks on either side of its segment,
with the preamble phase as the block before the first segment. In a segment closed by a slip each
half takes the phase of its nearer block.

Symbols leave in this order: the 64 preamble symbols, the pilots of blocks 0 to 4, then each
segment's data followed by the pilots of the block five segments ahead. The last data symbol
carries ``last``. After it the tracker releases the region and reports MET_SLIPS once.

The tracker is one pipeline shared by all contexts. It issues one job per clock: an emit job for
one symbol, a measure job, or a set-up job that forms a segment's smoothed phase and slope. A
context has at most one emit or set-up job and one measure job in flight. An emit job advances
its context's emission cursor in the clock after issue and frees the context then, so one context
can emit every other clock. A set-up job writes its segment seven clocks after issue and does not
wait for the CORDICs. A measure job is a run of up to 16 written symbols of one block, read in
consecutive clocks while the job holds the issue slot. The later symbols of a run take the state
word and the running sum of the symbol before from the pipeline instead of the state RAM, so a run
costs one pass of 34 clocks plus its length. A pilot block is one run, and the preamble takes at
least four.

The pipeline stages are listed in the following table. The state word and block ring are macros,
and each read is taken into flops before any logic sees it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - I
     - Job choice, state word read
   * - L
     - Emission cursor advance and write-back, symbol position, state word registered
   * - S
     - Symbol buffer read, smoothing radius, block ring read
   * - A
     - NCO phase, interpolation product, block ring words registered
   * - B
     - Rotation angle, window sum, symbol buffer answer registered
   * - R
     - Window mean, CORDIC input
   * - Q
     - Segment slope, written a clock later (set-up jobs)
   * - Rotation
     - 9 clocks, then the block sum (stage P)
   * - Vector
     - 18 clocks at one iteration a stage, then the slip test and state write-back (stage W)

Each 34-symbol segment needs 34 emit jobs, one measure run of two reads and one set-up job, so
the tracker passes at most 34/37 = 0.92 symbols per clock over all contexts. That is below the
one symbol per clock that the timing engine can write, because the pilots are read twice through
the buffer's single read port and the set-up job takes an issue slot. The tracker's rates are
given with its test results in section 7.

6. Demapper
===========

6.1 Estimation symbols
----------------------

The demapper estimates the amplitude and Es/N0 of a burst from its known symbols and then forms one
LLR beat per data symbol. The known symbols are the 64 preamble symbols and the first ten pilot
symbols (pilot blocks 0 to 4), or every pilot of a burst with fewer than five pilot blocks, so
the count is N = 64 + 2 min(5, ceil(D/32)). The tracker sends them all ahead of the burst's first
data symbol (section 5). Pilots that arrive after the first ten, or after the first data symbol,
are ignored, so the estimate depends on the burst alone and never on how far the tracker has run
ahead.

The reference of preamble symbol n (n = 0 to 63) is the QPSK index q = ``UNIQUE_WORD[2n+1:2n]``,
and the reference of every pilot symbol is q = 0. The reference symbol is exp(j(pi/4 + q pi/2)).

6.2 Sums
--------

For each known symbol y = i + jq (signed 12-bit) the demapper adds a correlation term and the
symbol energy. The correlation term is sqrt(2) Re(y s*), which is exact in integers and is given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - q
     - Correlation term
   * - 0
     - i + q
   * - 1
     - q - i
   * - 2
     - -i - q
   * - 3
     - i - q

The sums and their widths are listed in the following table. None of them can overflow over 74
symbols.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Sum
     - Width
     - Definition
   * - C
     - signed 22
     - Sum of the correlation terms
   * - E
     - unsigned 32
     - Sum of i^2 + q^2
   * - N
     - unsigned 8
     - Number of known symbols taken

6.3 Estimates
-------------

The estimates are formed once, when the first data symbol of the burst reaches the estimator, and
the data symbols of that context wait until they are written. All the
intermediate values below are unsigned 48-bit integers. The function lead(x) is the position of
the most significant set bit of x (0 for x = 0), and top(x) is the 16-bit mantissa of x with its leading one at
bit 15. It is x >> (lead(x) - 15) when lead(x) >= 15 and x << (15 - lead(x)) otherwise, so low
bits are truncated.

1. Cp = C if C > 0, else 1. S = C^2 (the square of the signed sum). P = 2 N E.
2. W = P - S if P > S, else 1.
3. The reciprocals rc = recip(top(Cp)) and rw = recip(top(W)) are taken (section 6.4).
4. G = N rc 23170. The constant 23170 is sqrt(2) in Q2.14.
5. Q = (top(S) rw) >> 16, kept as 16 bits.
6. The gain is (top(G), 32 + lead(Cp) - lead(G)) and the scale is (Q, 25 + lead(W) - lead(S)).

Each pair is a 16-bit mantissa and a 6-bit right shift. A shift below 0 saturates the pair to
mantissa 0xFFFF and shift 0, and a shift of 64 or more sets mantissa 0 and shift 63. In real terms the
gain is 4096 sqrt(2) N / C, which takes the burst to the unit constellation in Q3.12, and the scale
is 2^-11 C^2 / (2NE - C^2), which is Es/N0 in units that give two LLR steps per nat.

6.4 Reciprocal
--------------

The reciprocal takes a 16-bit input v with bit 15 set and returns a 16-bit mantissa close to
2^30 / v. The table index is k = v[14:8], and the table holds seed(k) = floor((2^20 + d/2) / d)
with d = 257 + 2k, a 12-bit value. The Newton step is then as follows.

1. x = v << 2 (18 bits) and p = x seed(k) (30 bits).
2. c = (~p)[29:10], the top 20 bits of the ones' complement of p.
3. r = seed(k) c (32 bits).
4. The result is bits 31 to 16 of r + 2^15 + 2^13.

The added 2^13 offsets the Newton step, which always lands below the true reciprocal. The unit
(rbd_reciprocal) also returns a shift, which is 15 for every input used here and is included in
the constants of section 6.3.

6.5 Normalization and distances
-------------------------------

Each data component x (i or q) is normalized as z = (x gm) >> gs with the gain mantissa gm and
shift gs, an arithmetic shift, and saturated to the signed 16-bit range (Q3.12, 4096 is the unit
radius).

The point directions use five cosines in Q1.14, given in the following table with their angles
in units of pi/24.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Angle
     - Degrees
     - Cosine, Q1.14
   * - 2
     - 15
     - 15826
   * - 3
     - 22.5
     - 15137
   * - 6
     - 45
     - 11585
   * - 9
     - 67.5
     - 6270
   * - 10
     - 75
     - 4240

For a point at angle a, cos(a) and sin(a) = cos(a - 12) are each folded into the table as a
magnitude and a sign. The projection of z on the direction is
p = sc ((zi c1) >> 14) + ss ((zq c2) >> 14), where c1 and c2 are the folded cosines, sc and ss their
signs, and each shift is arithmetic (a floor) applied before the sign. The projection is signed 18
bits.

The distance metric of a point is m = r^2 - 2 r p, which is the squared distance from z to the point
less |z|^2, in Q.12. For QPSK and 8PSK m = 4096 - 2p. For 16APSK m = R2 - 2 ((p R) >> 14), with the
radius R (Q2.14) and its square R2 (Q.12) of the point's ring. Metrics are signed 24 bits.

The point angles by label, in units of pi/24, are given in the following table. Label bit b0 is
the most significant.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Modulation
     - Angles of labels 0, 1, 2 and on
   * - QPSK
     - 6, 42, 18, 30
   * - 8PSK
     - 3, 9, 21, 15, 45, 39, 27, 33
   * - 16APSK
     - Outer ring, labels 0 to 11: 6, 42, 18, 30, 2, 46, 22, 26, 10, 38, 14, 34. Inner ring,
       labels 12 to 15: 6, 42, 18, 30

For each label bit b below Qm, the metric difference is
delta_b = min(m over labels with b = 1) - min(m over labels with b = 0), a signed 24-bit value.
It is positive when the bit is more likely 0.

6.6 LLR scaling
---------------

The LLR of bit b is the product t = delta_b sm, with the scale mantissa sm, in 41 bits. With the
scale shift ss = 0 the value is t itself, and otherwise it is ((t >> (ss - 1)) + 1) >> 1, with
arithmetic shifts, which rounds half up. The value is then saturated to +-31, the symmetric range of
LLR_W = 6 bits. The LLR unit is 1/2 nat, so an LLR of 2 is one nat. A finer unit saturates most
LLRs above 10 dB, and a wrong-sign LLR at the limit on a degree-1 parity column then outweighs the
largest message of its one check, so the codeword cannot converge. The beat carries the LLR of
label bit b0 in ``llr[0]``, and the entries from Qm up are zero.

6.7 16APSK radii
----------------

The two 16APSK radii are taken from the ring ratio code c = ``desc.ring_ratio`` (UQ3.5) through a
256-entry table that is computed at elaboration. For each c the entries are as follows, with
isqrt the integer square root and all divisions rounding down.

1. root = isqrt((1024 + 3c^2) 2^16).
2. Inner radius R1 = (2^28 + root / 2) / root, in Q2.14.
3. Outer radius R2 = (R1 c + 16) / 32, in Q2.14.
4. Squares (R^2 + 2^15) >> 16, in Q.12.

These radii give the constellation unit mean energy.

6.8 Reports
-----------

The demapper sends three metrics once per burst, after its estimate. They are formed from S, W,
N and the expected amplitude ``desc.amplitude`` (UQ12.4) through a base-2 logarithm in Q.12.
For a value x the logarithm is lg(x) = 4096 lead(x) + L(k), where k is the seven bits below the
leading one (x >> (lead(x) - 7), or x << (7 - lead(x)) for small x, taken modulo 128). The table L
is computed at elaboration by repeated squaring with 30 fraction bits: u = (128 + k) 2^30 / 128,
then 14 times u = (u u) >> 30, a result bit of 1 and u = u >> 1 when u >= 2^31, and finally
L(k) = (result + 2) >> 2.

The three differences, signed, are

1. de = lg(S) - lg(W),
2. dp = lg(S) - lg(N^2) - 19 x 4096,
3. dn = lg(W) + lg(a^2) - lg(N^2) - 35 x 4096, where a is ``desc.amplitude``.

A dB value is (d 12330 + 32768) >> 16, saturated to the signed 16-bit range, where 12330 is
10 log10(2) in Q.12. The noise value is 0 when dn >> 12 is below 0 and 0xFFFF when it is 16 or
more. Otherwise it is (X(f) << (dn >> 12)) >> 15, where f is bits 11 to 5 of dn and X is a
128-entry Q1.15 table. X is computed as X(k) = (u + 2^14) >> 15 with u = 2^30 at k = 0 and
u = (u 1079572136) >> 30 from one entry to the next.

The metrics are sent in the order listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Metric
     - Format
     - Value
   * - MET_ESN0
     - Q8.8 dB
     - From de, 10 log10(C^2 / (2NE - C^2))
   * - MET_POWER
     - Q8.8 dB
     - From dp, 10 log10(A^2 / 512^2) with A = C / (sqrt(2) N)
   * - MET_NOISE
     - LSB^2
     - From dn, the noise power (2NE - C^2) / (2N^2) referred to the input samples by
       (amplitude / 512)^2 and shifted right by 8

6.9 Pipeline
------------

The estimator state of each context sits in a RAM, which is read a clock before the update.
The read is registered before the accumulation, and writes to the same context that land after
the read are forwarded into that register. The LLRs then leave a pipeline of nine stages that
takes one symbol per clock. The symbol and its gains are registered, normalized, multiplied by the
point cosines, projected on every point and turned into distance metrics. Each metric is placed at
its label shifted up to four bits, so the minima for label bit b are always taken over the eight
indices with bit 3 - b clear and the eight with it set, in trees of two levels and one level. The
last two stages multiply the difference by the scale and then round and saturate it.

7. Verification
===============

Each unit has a self-checking testbench with expected values from a Python model written from the
burst format and the algorithms above. The demapper's testbench also takes every LLR and report
from the fixed-point model of the reference model over DPI. Every testbench applies backpressure, a reset under
traffic and an access in the first clock after reset. The results of
``make test TESTS="symbuf demapper phase_tracker timing"`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 57 25

   * - Test
     - Checks
     - Result
   * - symbuf
     - Read back, owner and generation blocks, release, single and double errors, scrub
       write-back and its abandonment, events dropped and counted while the log holds them off,
       kill of a read in flight, sweep after reset
     - pass
   * - demapper
     - Every label of the three constellations at 40 dB, 1,855 LLR beats and the three reports of
       13 bursts from -2 to 40 dB equal bit for bit to the fixed-point model over DPI, symbols in
       the tracker's order with the later pilots among the data, Es/N0 within four standard
       deviations of the true value, kill, no output after a reset that leaves a data symbol of
       a ready context in the input stage
     - pass
   * - phase_tracker
     - Frequency and phase residuals removed, a slip of pi/2 (QPSK) and of pi/4 (8PSK) midway
       between pilot blocks detected and repaired, slip count, order, region release, kill, the
       six bursts again at the timing engine's full rate and again ending together
     - pass, largest symbol error 19.8 LSB
   * - timing
     - Farrow response against the cubic model with a fractional start, a drift of 1,500 ppm
       tracked from a start 0.3 samples off, full-region stall, ring overrun claim, kill
     - pass, 1.15 LSB and 53.7 LSB

The phase tracker test repeats its six bursts (1,714 symbols) twice more with no backpressure.
The writes come at up to one symbol per clock over the bursts and one every eight clocks for each
burst, first as they fall and then timed so that every burst ends in the same clock. Its
figures are given in the following table, with the previous release (set-up jobs written back
after both CORDICs) for comparison.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Measurement
     - This release
     - Previous release
   * - Region-full stalls of the writes at full rate
     - 0
     - 0
   * - Last symbol out after the last write, full rate
     - 656 clocks
     - 739 clocks
   * - First and last burst done after the last write, ending together
     - 290 and 1,013 clocks
     - 289 and 1,079 clocks

The ring ECC claim of the timing engine is not covered by these tests.
