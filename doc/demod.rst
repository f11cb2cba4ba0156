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
     - Job issue, per-context state, loop state RAM and taps
   * - rbd_timing_fetch
     - Ring word prefetch, registered ring request and per-context word store
   * - rbd_timing_farrow
     - Cubic Farrow interpolation of the on-time and mid-point strobes
   * - rbd_timing_gain
     - Per-burst gain to SYMBOL_RMS and scaling of the interpolants
   * - rbd_timing_loop
     - Gardner detector, proportional-integral loop and next strobe
   * - rbd_timing_output
     - Symbol queue with kill filtering, output credit and ring error claims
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

3.1 Operation
-------------

The timing engine turns a burst's samples in the ring into one symbol per symbol period. Symbol k
of a burst is interpolated at its on-time strobe, and a second interpolant is taken one sample
earlier, half a symbol before it, for the Gardner detector. Both are cubic Lagrange interpolants
in Farrow form. The interpolants are scaled by a gain from the descriptor's expected amplitude,
so that symbols reach SYMBOL_RMS (512 LSB). A proportional-integral loop moves the strobe of the
next symbol from the Gardner error. Symbol k is written to position k of the burst's region in
the symbol buffer.

Every value written depends only on the burst's samples, its estimate, its descriptor and the
loop shifts latched when the estimate is accepted, never on traffic. The arithmetic is given below
in the order it is done, and a model that follows it is bit-exact. Every shift right is arithmetic
and rounds toward minus infinity, so a rounding term is added where rounding to nearest is
wanted. Products and sums are formed at full width unless a width is given.

3.2 Gain
--------

The gain is formed once per burst from ``desc.amplitude`` (a, UQ12.4) by rbd_reciprocal and a
scale by one sixth, which removes the factor six of the Farrow coefficients. Its steps are given
in the following table. The result is a 16-bit mantissa G and a right shift S, and an
interpolant v (six times the sample value) is scaled to about v x 512 / (6 x amplitude).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Value
     - Rule
   * - L
     - Position of the leading one of a (0 to 15). For a = 0, the mantissa M is 65,535 and L is 0.
   * - n
     - a shifted left by 15 − L (16 bits, bit 15 set)
   * - D
     - 4n (18 bits, UQ1.17)
   * - T[j]
     - floor((2^20 + floor(d_j / 2)) / d_j) with d_j = 257 + 2j, for j = 0 to 127 (12 bits, UQ0.12)
   * - s
     - T[n bits 14 to 8]
   * - P
     - D x s (30 bits, UQ1.29)
   * - E
     - Bits 29 to 10 of the ones' complement of P (20 bits, UQ1.19)
   * - R
     - s x E (32 bits, UQ1.31)
   * - M
     - Bits 31 to 16 of (R + 2^15 + 2^13) modulo 2^32
   * - G
     - floor(M x 10,923 / 2^14), kept to 16 bits
   * - S
     - L + 4

3.3 Samples and strobes
-----------------------

Sample n of a carrier is the carrier's n-th sample as counted by ``sample_count``. It sits in ring
word floor(n / 4), lane n mod 4, with I in bits 24·lane to 24·lane + 11 and Q in the 12 bits
above, both signed. x(n) below stands for either component, and the I and Q chains are computed
alike.

The strobe of a symbol is a sample number p (32 bits, modulo 2^32) and a fraction f (16 bits).
Symbol 0 has p = ``est.start_sample`` and f = 256 x ``est.start_frac``. The fraction used by the
interpolator is μ = floor(f / 16) (12 bits). The on-time interpolant uses the samples
x(p − 1), x(p), x(p + 1) and x(p + 2), and the mid-point interpolant x(p − 2), x(p − 1), x(p)
and x(p + 1), at the same μ.

3.4 Farrow interpolator
-----------------------

For the four samples (b, x0, x1, x2) of a chain, the coefficients are formed exactly (17 bits,
signed) as follows:

- c0 = 6·x0
- c1 = −2·b − 3·x0 + 6·x1 − x2
- c2 = 3·b − 6·x0 + 3·x1
- c3 = −b + 3·x0 − 3·x1 + x2

The powers of the fraction are kept with 16 fractional bits. They are m1 = 16·μ,
m2 = floor(μ² / 2^8) and m3 = floor(m2·μ / 2^12), each 16 bits and unsigned. The interpolant, six
times the sample value, is

   v = (2^16·c0 + c1·m1 + c2·m2 + c3·m3 + 2^15) >> 16

which fits in 19 bits signed. The four interpolants of a symbol are v_on_i, v_on_q, v_mid_i and
v_mid_q.

3.5 Scaling
-----------

Each interpolant is scaled by the burst's gain and saturated to 12 bits:

   y = clip((((v·G) >> (S − 1)) + 1) >> 1, −2047, 2047)

The product v·G is 36 bits signed. The value −2048 is never produced. This gives y_on_i, y_on_q,
y_mid_i and y_mid_q.

3.6 Gardner detector and loop
-----------------------------

The loop state of a burst is the strobe (p, f), an integrator I (24 bits signed), the previous
on-time symbol (w_i, w_q) and the symbol count k. At symbol 0, I, w_i and w_q are zero. The
proportional shift Kp and the integral shift Ki are ``ctrl.loop_kp_shift`` and
``ctrl.loop_ki_shift`` as latched when the burst's estimate is accepted.

The Gardner error of symbol k is zero for k = 0 and otherwise

   e = ((y_on_i − w_i)·y_mid_i + (y_on_q − w_q)·y_mid_q) >> 4

It is positive when the strobes are late. The division by 16 gives a narrow loop at the reset
shifts. The loop filter rounds each shift to nearest by adding half of its divisor, with
h(K) = 2^(K−1) for K from 1 to 14 and h(0) = 0.

- The proportional term is p_term = (e + h(Kp)) >> Kp, or zero when Kp is 15.
- The integrator becomes I' = I + ((e + h(Ki)) >> Ki) modulo 2^24, or stays I when Ki is 15.
- The step is u = clip(p_term + I', −2^15, 2^15), with the sum taken modulo 2^24 first.

The next strobe is (p, f) + 2 samples − u/2^16, computed as the 48-bit word 2^16·p + f plus 2^17
minus u (sign-extended), modulo 2^48. The loop state becomes that strobe, I', (y_on_i, y_on_q) and
k + 1. A limit of half a sample on u keeps the advance between 1.5 and 2.5 samples a symbol.

The LOOP reset value sets Kp to 7 and Ki to 15, which turns the integral path off, because with
any integral path the timing wanders over a long burst at Es/N0 of 0 to 3 dB. Without it, a symbol
rate offset leaves a timing error that grows with the offset (about 0.04 samples at 20 ppm by the
end of a 2,538-symbol burst in a model of the loop arithmetic). Software can set an integral shift
where terminals have larger clock offsets. With both shifts at 15 the strobes follow the
feedforward estimate exactly.

3.7 Symbol output
-----------------

Symbol k is written as one ``rbd_symbuf_wr_t`` with the burst's tag, its symbol buffer region,
index k and data {y_on_q, y_on_i}, Q in bits 23 to 12 and I in bits 11 to 0. After each accepted
write, ``sym_written`` carries the burst's tag and the count k + 1. A burst of L symbols
(``desc.burst_len``) gives symbols 0 to L − 1, in order.

3.8 Ring reads and the burst end
--------------------------------

Ring words are read ahead of the symbols into a store of four words per context, where word w
sits in slot w mod 4. Counted from the word that holds the first tap (p − 2) of the context's next
strobe, up to four words may be in the store or requested. A word is requested only when the
carrier's ``sample_count`` covers every sample the burst can still take from it. That is the whole
word, except near the burst end, where the bound (the reach) is p + 3·(L − k) for the next symbol
k, because the strobe moves at most 2.5 samples a symbol and the last tap of the burst lies below
it. The reach is set at each state write-back and is open before the first one. A word that starts at or past the reach is never requested. Samples of a word beyond
``sample_count`` are never used by a tap, so their contents do not reach the output.

The reach of the last symbol is one sample past its last tap, so a burst whose carrier stops just
after its last tap still ends, provided the word holding that tap is not needed by an earlier
symbol. Otherwise the burst waits until ``sample_count`` reaches the reach of the symbol before
the last.

A ring response with status overrun or ECC for a live context ends the context with a claim (late
with ring overrun, or memory error with ring ECC). Because words are read ahead of the symbols,
the symbols of the burst still in the pipeline or queue are dropped, and none is written after
the claim. A kill ends the context in the same way.

3.9 Scheduling
--------------

A job computes one symbol of one context. The engine issues at most one job a clock, chosen
round-robin among the contexts that are active and not busy, and that hold their gain, the words
of the job in the store, room in their symbol buffer region and an entry in the symbol queue. The
job stages are listed in the following table, in clocks from issue.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Clock
     - Stage
     - Work
   * - 0
     - I
     - Job choice, loop state and word store read
   * - 1
     - S
     - State of a fresh context, state being written back, or state read, and the five taps
   * - 2
     - F
     - Farrow coefficients and cube of the fraction
   * - 3
     - P
     - Polynomial in the fraction
   * - 4
     - Y
     - Gain product
   * - 5
     - Z
     - Rounding shift and saturation, symbol queued
   * - 6
     - D
     - Gardner error, rounding halves and nominal strobe step
   * - 7
     - L
     - Loop filter and next strobe
   * - 8
     - G
     - Loop state written back with the square of the next fraction

The next job of a context may issue in the write-back clock, and it then takes the state being
written instead of the stored one. One context is served every eight clocks. After the write-back
a job needs two words in the store from the first word of its strobe. The store's counts take
the write-back one clock later, so in the write-back clock and the next they still count from
the previous strobe, and three words are needed, which cover both words wherever the strobe
moved. A job also issues when every word up to the reach is in the
store. Issue never waits for the ring.

Ring requests leave a register, one a clock at most, chosen round-robin among the contexts that
may read a word. A context is left out of the choice in the clock after each request and in the two
clocks after its write-back, because its bounds are then being updated. The ring
answers two clocks after it takes a request, and the word is written to the store one clock
later. A context's gain is formed within six clocks of the estimate, before its first job.

The issue rates measured by ``make test TESTS=timing`` are given in the following table. Every
sample is held in the ring and the symbol buffer never holds a write back. The detector is busy
when it asks for the ring in every clock, so that the ring serves the engine at most every other
clock.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Measurement
     - This release
     - Previous release
   * - Clocks per symbol for one context
     - 8.00
     - 8.00
   * - Symbols per clock over eight contexts
     - 0.976
     - 0.975
   * - Symbols per clock over eight contexts, detector busy
     - 0.964
     - 0.747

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

Over the preamble and every pilot before the first data symbol (N symbols, known symbols s) the
demapper sums C = sqrt(2) sum Re(y s*) and E = sum abs(y)^2. The estimates are A = C / (sqrt(2) N),
noise power (2NE - C^2) / (2N^2) and Es/N0 = C^2 / (2NE - C^2), formed with two reciprocals at the
first data symbol. Data symbols are scaled to the unit constellation, and each LLR is the
difference of the smallest squared distances to the points with the bit at 1 and at 0, times
Es/N0. The LLR unit is 1/2, so an LLR of 2 is one nat, and values saturate at +-31. A finer unit
saturates most LLRs above 10 dB, and a wrong-sign LLR at the limit on a degree-1 parity column
then outweighs the largest message of its one check, so the codeword cannot converge. Entries above
qm are zero.

The 16APSK radii come from ``desc.ring_ratio`` through a 256-entry table built at elaboration.

The estimator state of each context sits in a RAM, which is read a clock before the update.
The read is registered before the accumulation, and writes to the same context that land after
the read are forwarded into that register. The LLRs then leave a pipeline of nine stages that
takes one symbol per clock. The symbol and its gains are registered, normalized, multiplied by the
point cosines, projected on every point and turned into distance metrics. Each metric is placed at
its label shifted up to four bits, so the minima for label bit b are always taken over the eight
indices with bit 3 − b clear and the eight with it set, in trees of two levels and one level. The
last two stages multiply the difference by Es/N0 and then round and saturate it.

The metrics are sent once per burst, in the order listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Metric
     - Format
     - Value
   * - MET_ESN0
     - Q8.8 dB
     - 10 log10(C^2 / (2NE - C^2))
   * - MET_POWER
     - Q8.8 dB
     - 10 log10(A^2 / 512^2)
   * - MET_NOISE
     - LSB^2
     - Noise power referred to the input samples by (amplitude / 512)^2, shifted right by 8

7. Verification
===============

Each unit has a self-checking testbench with expected values from a Python model written from the
burst format and the algorithms above. Every testbench applies backpressure, a reset under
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
     - Every label of the three constellations at 40 dB, LLRs of 1,664 symbols within 1 LSB plus
       6 %, Es/N0 within 0.15 dB of the model and within four standard deviations of the true
       value from -2 to 40 dB, power and noise reports, kill, no output after a reset that
       leaves a data symbol of a ready context in the input stage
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
