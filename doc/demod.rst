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
     - NCO derotation, pilot block phases, smoothing, interpolation and slip tests
   * - rbd_demapper
     - Data-aided amplitude and Es/N0, normalization, max-log LLRs, burst metrics
   * - rbd_demapper_llr
     - Normalization, distance metrics, per-bit minima and LLR scaling
   * - rbd_demapper_metrics
     - Gains from the known-symbol sums, and Es/N0, power and noise reports
   * - rbd_phase_tracker_measure
     - Preamble and pilot phasors, angles, Es/N0 class and drift prior from the writes
   * - rbd_phase_tracker_drift
     - Per-context drift sum and its angle
   * - rbd_phase_tracker_setup
     - Set-up jobs, block phasor ring, window rotation and slip tests
   * - rbd_phase_tracker_smooth
     - Smoothing windows, smoothing drift and smoothed block phases
   * - rbd_phase_tracker_emit
     - Emission order, piece pick, run preparation and LLR region request
   * - rbd_phase_tracker_lanes
     - Interleaved run lanes, interpolation, NCO and derotation of the symbols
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
and x(p + 1), at the same μ. Samples from the burst end on read zero (section 3.8).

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

The LOOP reset value sets Kp to 7 and Ki to 15, which turns the integral path off. With an integral
shift below 13, long QPSK 1/3 bursts fail at an Es/N0 of 0.5 dB. The proportional path alone leaves
a timing error that grows with the symbol rate offset. At ±100 ppm the error at the end of a
4,096-symbol burst is about 0.35 samples, and at most 0.5 samples at 0 dB, in the fixed-point
model.

At the reset value, bursts of every modulation at the longest data length decode with symbol rate
offsets up to ±60 ppm, from 0.5 dB above each modulation's 1% point to 28 dB: no such offset adds
more than 1% packet errors to those at zero offset. High Es/N0 sets this limit. At ±75 ppm, 2.5% of
16APSK bursts at 28 dB end not converged, while near its 1% point each modulation holds ±100 ppm.
These bursts carry the right payload and CRC. Each is lost on a parity bit of a degree-one column
whose full-scale wrong LLR and saturated check message cancel, and whose APP of exactly zero then
reads as bit 0 and fails its check. Beyond ±60 ppm, software must set an integral shift of 14 or 13
(LOOP 0xE7 or 0xD7). By the same rule these hold ±250 ppm and ±200 ppm. The figures are from
``make rates`` on the fixed-point model (measured results, section 6). With both shifts at 15 the
strobes follow the feedforward estimate exactly. The supported shifts are given with the LOOP
register (interface specification, section 12.1).

3.7 Symbol output
-----------------

Symbol k is written as one ``rbd_symbuf_wr_t`` with the burst's tag, its symbol buffer region,
index k and data {y_on_q, y_on_i}, Q in bits 23 to 12 and I in bits 11 to 0. After each accepted
write, ``sym_written`` carries the burst's tag and the count k + 1. A burst of L symbols
(``desc.burst_len``) gives symbols 0 to L − 1, in order.

3.8 Ring reads and the burst end
--------------------------------

The burst end is E = ``est.end_sample`` = ``est.start_sample`` + 2L, one past the burst's last
sample. A tap at sample E or later reads zero, whether or not the carrier has sent that sample.

Ring words are read ahead of the symbols into a store of four words per context, where word w
sits in slot w mod 4. Counted from the word that holds the first tap (p − 2) of the context's next
strobe, up to four words may be in the store or requested. A word is requested only when the
carrier's ``sample_count`` covers the whole word or every sample below the reach. The reach is E
from the estimate on. Near the end of the burst the loop offers p + 3·(L − k) for the next symbol
k, because the strobe moves at most 2.5 samples a symbol, and the reach takes it where it is
lower. A word that starts at or past the reach is never requested, and samples of a word beyond
``sample_count`` are never used by a tap. A burst therefore waits for no sample past its own end
and completes once ``sample_count`` reaches E, whatever the carrier sends after it.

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
may read a word. A context steps its own word when it is chosen, and its threshold and reach flag
follow a clock later, so it is left out of the choice in the two clocks after each request and in
the two clocks after its write-back, while its bounds are being updated. The ring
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
     - 0.963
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
reads a word in a clock without a functional read, checks it two clocks later, writes a corrected
word back in a clock without a functional write, and abandons the write-back if a functional write
reached the word after its read. It reads at most one word every three clocks.

The macro word of every read is registered before the SECDED decode. The response is decoded from
that register and leaves the buffer unregistered, still two clocks after the read, and the reader
must register it before further logic. Read events and claims are registered after the decode, so
they reach their queues three clocks after the read. An event that finds its queue full is
dropped and counted on ``mem_event_lost``.

5. Phase tracker
================

The tracker removes frequency and phase from every symbol of a burst and passes the symbols to
the demapper. It measures the preamble and each pilot block from the timing engine's write
stream (``symbuf_wr``) as the symbols are written, so the symbol buffer's read port carries only
the emission. All arithmetic below is in integers. Angles are unsigned turns in Q0.16 and wrap
modulo 2^16, and a signed angle is the same 16 bits read in two's complement. ``>>>`` is an
arithmetic shift, which rounds towards minus infinity.

5.1 Burst geometry
------------------

Positions n count symbols from the first preamble symbol. A burst of D data symbols has
B = ceil(D / 32) pilot blocks. Segment k (0 to B - 1) starts at 64 + 34k and holds
len(k) = 32 data symbols, except the last, which holds D - 32(B - 1). Pilot block k closes
segment k at positions p(k) = 64 + 34k + len(k) and p(k) + 1, and its centre is
c(k) = 2p(k) + 1 in half symbols. The preamble centre is c(-1) = 63. Boundary b (1 to B - 1) lies
in segment b, between blocks b - 1 and b. Segment 0 has no boundary and is never tested.

5.2 CORDIC arithmetic
---------------------

Two CORDIC forms are used, from rbd_cordic_rotate and rbd_cordic_vector. Their arithmetic is
exact as follows, with G = ceil(log2(I)) + 2 guard bits for I iterations and a table
a(i) = floor(atan(2^-i) / (2 pi) x 2^T + 0.5) in 2^-T turns.

**Rotation** ROT_w(x, y, theta) of w-bit inputs by the 16-bit angle theta, with I = w
iterations and T = max(16, w) + G. When bits 15 and 14 of theta differ, x and y are negated and
bit 15 is inverted, which turns the vector by half a turn. Then x and y are shifted left by G,
and z is the angle as a signed T-bit value (the 16 bits followed by T - 16 zeros). Iteration i
(0 to I - 1) forms, from the values before it, x - (y >>> i) and y + (x >>> i) with z - a(i) when
z >= 0, or x + (y >>> i) and y - (x >>> i) with z + a(i) when z < 0. The result is multiplied by
g = floor(2^(w + 2) / K + 0.5), where K is the product of sqrt(1 + 2^-2i) over the I iterations,
then 2^(w + 1 + G) is added, the sum is shifted right by w + 2 + G (arithmetic) and saturated to
w bits signed.

**Vectoring** VEC(x, y) of a signed vector, with I = 16, G = 6 and T = 22. When x < 0, x and y
are negated and z starts at 2^21 (half a turn), otherwise z starts at 0. After the shift left by
G, iteration i forms x + (y >>> i) and y - (x >>> i) with z + a(i) when y >= 0, or x - (y >>> i)
and y + (x >>> i) with z - a(i) when y < 0, with z modulo 2^22. The angle is
((z + 32) mod 2^22) >> 6. The registers are wide enough that nothing overflows, so the result
does not depend on the input width. Note that VEC(0, 0) is not zero, because every iteration then
takes the y >= 0 branch.

The CORDIC uses and their widths are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Use
     - Form
     - Input
   * - Symbol derotation, measure and emit
     - ROT_12, 12 iterations
     - Written symbol, 12 bits
   * - Block phasor rotation by the drift
     - ROT_14, 14 iterations
     - Block phasor sign-extended to 14 bits
   * - Block, preamble, window and drift angles
     - VEC
     - Sums as formed, up to 36 bits

5.3 Measurement
---------------

The NCO phase of position n is nco(n) = phase0 + f n (mod 2^16), where f is ``est.freq`` in
turns per symbol (Q0.16) and phase0 = ``est.phase`` - ((f x 63) >>> 1) moves the estimator's
phase from the preamble centre to position 0. Every written preamble and pilot symbol y(n) is
derotated with its known symbol removed:

    u(n) = ROT_12(y(n), -(nco(n) + r(n)))

The reference r(n) is 8192 + 16384 q(n) for preamble symbol n, where q(n) is bits 2n + 1 and 2n
of the unique word, and 8192 for a pilot. The block phasor is z(k) = u(p(k)) + u(p(k) + 1), 13
bits signed, and its angle is theta(k) = VEC(z(k)). The preamble phasor is zP, the sum of u(n)
over the 64 preamble symbols (18 bits signed), and its angle is thetaP = VEC(zP). The preamble
energy E is the sum of i^2 + q^2 of the 64 written preamble words (29 bits unsigned), and
P = zPx^2 + zPy^2 (36 bits unsigned).

5.4 Es/N0 class
---------------

The slip margin depends on the preamble's Es/N0 estimate P / (64E - P), which is placed in one
of 16 classes without a divide. The class e is the number of thresholds j (0 to 14) for which
1024 P >= E x R(j), with R(j) = round(65536 rho(j) / (1 + rho(j))) and rho(j) = 10^((2j - 2) / 10).
The thresholds are listed in the following table, with the class's design Es/N0, which is its
lower edge (-4 dB for class 0).

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - j
     - R(j)
     - j
     - R(j)
     - j
     - R(j)
   * - 0
     - 25353
     - 5
     - 56570
     - 10
     - 64514
   * - 1
     - 32768
     - 6
     - 59578
     - 11
     - 64887
   * - 2
     - 40183
     - 7
     - 61646
     - 12
     - 65125
   * - 3
     - 46875
     - 8
     - 63027
     - 13
     - 65276
   * - 4
     - 52379
     - 9
     - 63930
     - 14
     - 65372

5.5 Drift
---------

The product across boundary b is Q(b) = z(b) conj(z(b - 1)), each part 27 bits signed and
formed exactly, with z taken as zero for a block outside the burst. The NCO already removes the
preamble's frequency estimate, so the prior of the drift sum is real. The final sum S (36 bits
signed, never saturating) starts at ((P x W_DRIFT) >> 16, 0), which weighs the preamble's
frequency estimate as W_DRIFT / 64 blocks of products, because P is 1,024 times the power of one
block phasor. A boundary becomes final when its test in the set-up of block b - 1 (section 5.6)
is decided. S then gains Q(b) if no slip was declared there, and the product count n(S) is
increased by one. The job drift D = VEC(S) is taken as S stands when a set-up job starts, which
is fixed by the block index.

A job also uses the products of its own boundaries k0 + 1 to k0 + 4, which are not yet final.
Sums below are 36 bits signed. The drift of the test of boundary b leaves out the product across
b itself:

    D(b) = VEC(S + sum of Q(j) over j = k0 + 1 to k0 + 4, j != b)

The smoothing drift leaves out the products across the boundaries at which this job found a
slip:

    Ds = VEC(S + sum of Q(j) over j = k0 + 1 to k0 + 4 not found)

Both enter only as corrections to angles formed with D, as given below, so the window phasors
are rotated once.

5.6 Set-up of a block
---------------------

The measurement of block m starts a set-up job. When m < B - 1 and m >= 4, the job sets up block
k0 = m - 4. When m = B - 1 it is the burst's last job and sets up blocks k0 = max(0, B - 5) to
B - 1. Otherwise no job starts. Jobs of one context run in block order, and each starts only
after the previous one has updated S.

The job first rotates the block phasors of blocks k0 - 4 to k0 + 4 back by the drift times their
distance from k0, with zero for a block before 0 or after m:

    v(i) = ROT_14(z(i), ((k0 - i) D) mod 2^16)

Sums of v below are 18 bits signed.

**Slip tests.** Boundaries b = k0 + 1 to m are tested. Let c be the last boundary declared a slip
before this job, or 0. The left window holds blocks b - nL to b - 1 with nL = min(4, b - c), and
the right window blocks b to m with nR = m - b + 1 (at most 4). With L and R the sums of v over
the two windows, the step is the signed angle

    Delta(b) = VEC(R) - VEC(L) - (((nL + nR) x (D(b) - D)) >>> 1)   (mod 2^16)

where D(b) - D is read as a signed angle and the product is formed in 21 bits. Its size is the
magnitude of Delta(b), with -32768 taken as 32768, and an untested boundary has size 0. A slip
inside a right window also shows, reduced, at the boundaries before it, so only the tested
boundary with the largest size can be found, the lowest b winning a tie. It is found when its
test is on and the square of its size exceeds the squared margin M2 (section 5.7). The test of boundary k0 + 1 is final and declares the slip. The tests of later
boundaries are provisional and only limit the smoothing, except in the last job, where every
test is final. The slip count is the number of declared slips.

**Smoothing.** For each block k set up by the job, the left extent a(k) is min(4, k - c(k)),
where c(k) is the last boundary at or below k declared before or in this job, or 0. The right
extent r(k) counts the boundaries k + 1, k + 2 and so on, up to m, before the first at which a
slip was found in this job. The smoothed phase is

    phi(k) = VEC(W) + (k - k0) D + (((a(k) - r(k)) x (Ds - D)) >>> 1)   (mod 2^16)

where W is the sum of v(i) over i = k - a(k) to k + r(k), Ds - D is read as a signed angle, and
the product is formed in 21 bits. Each distance counts blocks, so the last block, which may close
a shorter segment, is taken one whole stride from its neighbour.

5.7 Slip margin
---------------

The margin is MT = min(65535, (SIGMA(e) x SHAPE(nL, nR, d) + 2048) >> 12), where e is the Es/N0
class and d = min(15, n(S) + t - 1) counts the products in the test's drift, t being the number
of boundaries the job tests. The squared margin adds the share of phase noise:

    M2 = MT^2 + PN(nL, nR, d)

The tables are generated at elaboration from the constants listed below, with round() to the
nearest integer:

    SIGMA(e) = round(Z_FALSE x 65536 / (2 pi) x sqrt(1 / (4 rho_e)))
    SHAPE(nL, nR, d) = round(4096 x sqrt(1/nL + 1/nR + ((nL + nR) / 2)^2 V(d)))
    V(d) = 1 / (1 / V_PRIOR + d^2 / 2)
    PN(nL, nR, d) = round((Z_FALSE x 65536 / (2 pi))^2 x Q_PN x (K(nL, nR) + ((nL + nR) / 2)^2 U(d)))
    K(nL, nR) = 1 + sum of (m / nL)^2 over m = 1 to nL - 1 + sum of (m / nR)^2 over m = 1 to nR - 1
    U(d) = (64 PRIOR_PN + d) / (8 + d)^2

1/(4 rho_e) is the variance in square radians of one block phase at the class's design Es/N0
rho_e, and V(d) is the drift's variance per block relative to it, from the preamble's frequency
bound and d products. K weighs a phase walk over the two windows, and U(d) its share in the
drift, where the preamble's frequency estimate takes up the walk's slope. The test is on when
M2 <= LIMIT^2, where LIMIT is round(65536 theta Z_FALSE / (Z_FALSE + Z_MISS)) for the slip angle
theta (1/4, 1/8 or 1/12 turn) of the modulation. So the margin lies Z_FALSE deviations from zero,
and the test is switched off where a true slip would lie less than Z_MISS deviations beyond it.
The RTL holds M2 saturated to 28 bits, which changes no decision because LIMIT^2 is below 2^28.

Z_FALSE is set above the two-sided Gaussian value for 10^-5 (4.42) because only the largest of
up to four steps in a job can be found, and V(d) leaves out the second-order noise of the product
sum. With 4.42 the fixed-point model declared 3e-5 to 1.2e-4 false slips per boundary on QPSK
bursts between 6 and 15 dB, and 5.0 brings them to 2e-5 or below. The constants are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Constant
     - Value
     - Meaning
   * - W_DRIFT
     - 512
     - Preamble prior in the drift sum, 8 blocks of products
   * - Z_FALSE
     - 5.0
     - Margin in deviations, for about 10^-5 false slips per boundary
   * - Z_MISS
     - 2.33
     - Deviation for 99% detection of a true slip
   * - V_PRIOR
     - 0.106
     - Variance of the preamble's frequency over one 34-symbol stride, relative to a block phase
   * - Q_PN
     - 6.5e-4
     - Phase noise variance over one 34-symbol stride, in square radians
   * - PRIOR_PN
     - 0.637
     - Variance of a walk's least-squares slope over the 64 preamble symbols per stride squared,
       relative to the walk's variance over one stride
   * - LIMIT
     - 11176, 5588, 3725
     - QPSK, 8PSK and 16APSK

5.8 Interpolation and emission
------------------------------

Data symbol n of segment k takes its phase from the two blocks that close the segment. The left
phase phiL is thetaP for k = 0 and phi(k - 1) otherwise, and the right phase phiR is phi(k). With
anchor a = c(k - 1), span s = c(k) - a and offset o = 2n - a, all in half symbols, the
segment's slope is delta x INV(s), where delta is phiR - phiL as a signed angle and
INV(s) = floor((65536 + floor(s / 2)) / s). The phase is

    psi(n) = phiL + ((delta x INV(s) x o) >>> 16)   (mod 2^16)

When boundary k was declared a slip, psi(n) is phiL where 2o < s and phiR otherwise, so each half
of the segment takes the phase of its nearer block.

Every symbol leaves as ROT_12(y(n), -(nco(n) + psi(n))), where psi is thetaP for the preamble,
theta(k) for the pilots of block k and the interpolated phase for data. Symbols leave in this
order: the 64 preamble symbols, the pilots of blocks 0 to min(4, B - 1), then the data of each
segment k followed by the pilots of block k + 5 where it exists. The last data symbol carries
``last``. The demapper's amplitude and Es/N0 therefore see the preamble and the first five pilot
blocks, or all of them in a shorter burst, before the first data symbol. After the last symbol
the tracker releases the symbol region and sends MET_SLIPS once with the slip count.

5.9 LLR region
--------------

The tracker asks for the context's LLR region (``POOL_LLR``) when the context reaches its first
data symbol, and emits no data symbol of the context until the grant for its tag has been seen.
Meanwhile the other contexts are served, and the waiting context holds its symbol region, so the
timing engine and the ring absorb the wait. One request is presented at a time, and the waiting
contexts are taken round robin by context number, so a context is asked for after at most one
request of every other waiting context. A request for a context that has been killed is
taken and dropped by the region pool.

5.10 Implementation
-------------------

The measurement follows the write stream with its own rotation and vectoring CORDICs, so it
takes one written symbol per clock. The block phasors go into a ring of 16 blocks per context
(a two-port RAM), and the block angles into a second ring that the emission reads for the pilots.

A set-up job reads its nine window blocks in nine clocks, one a clock, so a new job can start
every nine clocks. The context's drift sum S is taken in the first of these clocks, and the four
boundary products are added to it one a clock as they are formed. S cannot change while the job
runs, because the context's next commit waits for the job to end. The total, S and all four
products, is kept per job slot. Four vectorings on 36 bits give the test drifts while the rotated
phasors return, the eight window angles follow, and the decision, the smoothing sums and the
smoothing drift come after them. The smoothing drift sum is the job's total less the product
across the boundary found, which equals the sum of section 5.5 because a job finds at most one
boundary. Additions wrap in 36 bits, so the order of the additions does not change the result. The smoothed phases of a job leave about 62 clocks after it starts, one
a clock. Jobs of different contexts overlap, with up to eight in flight. A job that finds its
context's drift angle still being formed after the previous job's commit waits at the head of
the job queue, which holds 32 entries.

The emission keeps a piece cursor per context (preamble, a first pilot block, a data segment or a
later pilot block). A piece is ready when its angle is measured, or when its block is set up and
the context holds its LLR region. A round-robin pick among the contexts that were ready in the
clock before prepares one run in four clocks (context words taken, geometry, ring reads registered,
then the interpolation slope), and up to four prepared runs wait in a queue. Four lanes take runs
from the queue and send one symbol a clock, taking turns, within a credit of 24 symbols that
matches the output queue. The symbols of up to four contexts are interleaved because the dematcher
accepts a beat of a context only three clocks after the previous beat of the same context. A run
waits at the head of the queue while a lane holds its context, so each context's symbols leave in
order, and the next run of a context alone starts in the clock after the last symbol of its
previous run. A symbol reads the symbol buffer one clock after issue, and the answer is registered
before the rotation. The symbol region is released and MET_SLIPS is sent once the last data symbol
has been read.

A context is urgent when its count of measured pilot blocks m reaches the value in the following
table for the piece it waits to send. Its symbol region then holds about six blocks behind that
piece and has room for about 50 more writes. The pick serves the urgent contexts first, round
robin among them, and the others only when no urgent context is ready. Without it, a context whose
region had filled could wait while the other contexts sent their runs, and its writes stalled.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Piece waited for
     - Urgent when
   * - Preamble
     - m >= 4
   * - First pilot block
     - m >= 6
   * - Data segment k
     - m >= k + 6
   * - Later pilot block k
     - m >= k + 2

Every stored word is registered after its RAM read before any logic uses it. The unit synthesis
of syn/units.sh on afeb2c7 (slow corner, before placement) gave -1.42 ns register to register,
+0.92 ns input to register and +2.98 ns register to output, with 603,187 cells in 7.84 mm². The
worst paths ended in the smoothing drift sums and in the Es/N0 class compare of the preamble
power (-1.11 ns). The drift sum is now taken at the job's start, as described above, and the
class thresholds are scaled by the energy a clock before their compare. The tracker has not been
timed since.

The tracker's rates from ``make test TESTS="phase_tracker phase_tracker_crowd"`` are given in
the following table. The phase_tracker test writes nine bursts of 70 to 1,200 data symbols at up
to one symbol per clock over all bursts and one every eight clocks per burst, and
phase_tracker_crowd adds 16 bursts of 2,340 data symbols. In the pass of the longest burst alone
the demapper takes the tracker's symbols, so the last LLR beat is timed as well.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Measurement
     - Result
   * - Region-full stalls of the writes at full rate
     - 0
   * - Symbols out per clock while eight bursts drain after the last write
     - 1.0 (1,087 in 1,087 clocks)
   * - Last symbol out after the last write, 1,340-symbol burst alone
     - 245 clocks
   * - Last LLR beat out of the demapper after the last write, 1,340-symbol burst alone
     - 257 clocks
   * - First and last burst done after the last write, eight bursts ending together
     - 288 and 1,087 clocks
   * - Region-full stalls of the writes, 25 bursts at one write a clock (phase_tracker_crowd)
     - 0
   * - Last LLR beat out of the demapper after the last write, 2,552-symbol burst alone
       (phase_tracker_crowd)
     - 263 clocks

5.11 Notes
----------

A slip of 30 degrees in a 16APSK burst at 15 dB cannot be found 99% of the time under a margin
for 10^-5 false slips where the drift is known only from the preamble and a few blocks. For a
block phase deviation of 5.1 degrees, a seven-block burst and a slip at boundary 3, even a joint
fit of phase, drift and step over all blocks leaves a deviation of 5.9 degrees on the step,
against the 4.1 degrees that the two rates need. The rule above then switches the test off at
such boundaries, and the slip is smoothed over and not reported. The test is kept off rather
than run with a lower margin, because a margin small enough to find these slips would declare
false slips at several percent of the boundaries of every such burst, and each false slip is
reported and stops the smoothing.

The phase noise term switches the 8PSK test off at most boundaries of short bursts at 15 dB, so
slips there are smoothed over and not reported (design review T12).

The drift's prior assumes that the preamble's frequency error is near its bound. A frequency
bias in the estimator makes the first blocks' drift too small, which bends their smoothed phases
and, at high Es/N0, can declare false slips.

The product count d is capped at 15, so the margin of a long burst does not shrink further as
its drift improves. In the fixed-point model this keeps the 16APSK test on at only 5% of the
boundaries of the longest burst at 15 dB.

6. Demapper
===========

6.1 Estimation symbols
----------------------

The demapper estimates the amplitude and Es/N0 of a burst from its known symbols and then forms one
LLR beat per data symbol. The known symbols are the 64 preamble symbols and the first ten pilot
symbols (pilot blocks 0 to 4), or every pilot of a burst with fewer than five pilot blocks, so
the count is N = 64 + 2 min(5, ceil(D/32)). The tracker sends them all ahead of the burst's first
data symbol (section 5.8). Pilots that arrive after the first ten, or after the first data symbol,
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

The state of each context sits in a state RAM with SECDED: the modulation, ring ratio and
expected amplitude, the sums C, E and N, and after the first data symbol the gains in their
place. The allocation writes the whole word. A symbol reads its context's word as it leaves the
input stage and updates it three clocks later, when the word returns. Every write to the context
issued after the read is forwarded to it, by the RAM up to the clock before the word returns and
by the two hold stages and the update stage from then on, so one context's symbols can follow in
consecutive clocks. Every update is written back, which also returns a corrected word. An
uncorrectable word ends its context with outcome memory error and reason state ECC and is
replaced by a word marked failed, so the context's later symbols are dropped without another
report. Each corrected or uncorrectable word is logged once on the demapper's memory event port.

The gains and the three reports are formed by one sequence with one multiplier and one
normalizer, the gains first while the first data symbol waits. The LLRs then leave a pipeline of
nine stages that takes one symbol per clock. The symbol and its gains are registered, normalized,
multiplied by the point cosines and projected on ten directions below half a turn, the
projection on the opposite direction being the negative. Each metric is placed at its label
shifted up to four bits, so the minima for label bit b are always taken over the eight indices
with bit 3 - b clear and the eight with it set. The minima share one tree: pairs that differ in
index bit 0 serve the bits above it, and so on up. The metrics and their differences stay below
2^19 for every ring ratio and are held in 20 bits. The last two stages multiply the difference by
the scale and then round and saturate it.

7. Verification
===============

Each unit has a self-checking testbench with expected values from a Python model written from the
burst format and the algorithms above. The demapper's and the timing engine's testbenches also
compare every output with the fixed-point model over DPI. Every testbench applies backpressure, a
reset under traffic and an access in the first clock after reset. The results of
``make test TESTS="symbuf demapper phase_tracker phase_tracker_crowd timing"`` are given in the
following table.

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
     - Every label of the three constellations at 40 dB, 3,393 LLR beats and the three reports of
       32 bursts from -2 to 40 dB equal bit for bit to the fixed-point model over DPI, symbols in
       the tracker's order with the later pilots among the data, Es/N0 within four standard
       deviations of the true value. One context in consecutive clocks, two and three in turn
       and allocations under traffic, with no input stall in 594 clocks of symbols in turn
       behind ready output. Kills at a first data symbol, in the data, with the output holding
       reads in flight, and a context allocated again at once. Single bit errors in the state
       RAM with the LLRs unchanged and one event each (one lost with the port not ready), double
       bit errors in three contexts, two at once, each ending only its context with one claim
       and one event. No output after a reset that leaves a data symbol of a ready context in
       the input stage
     - pass
   * - phase_tracker
     - Frequency and phase residuals removed, slips of pi/2 (QPSK) and pi/4 (8PSK) at early,
       middle and late boundaries of bursts of 3 to 38 blocks counted once each, order, no data
       symbol before its LLR region with grants held back for 3,000 clocks, region release,
       kill, the nine bursts again at full rate, ending together, a context started in the
       clock of another context's second pilot write of blocks 0 and 2, and the longest burst
       alone through the demapper, with every symbol equal to the first full pass and to the
       fixed-point model
     - pass, 11,692 symbols equal to the model, largest error 17.0 LSB from the ideal
   * - phase_tracker_crowd
     - The same passes with 16 more bursts of 2,340 QPSK data symbols, 25 in all, written at one
       symbol a clock, with no region-full stall
     - pass, 135,400 symbols equal to the model
   * - timing
     - Every write equal bit for bit to the fixed-point model over DPI, with LOOP written during
       each burst, Farrow response against the cubic model with a fractional start, a drift of
       1,500 ppm tracked from a start 0.3 samples off, rate with the detector reading the ring,
       full-region stall, ring overrun claim, kill
     - pass, 0.76 LSB and 49.5 LSB

The phase tracker's rates from this test are given in section 5.10. Each burst's symbols and
slip count are compared bit for bit with the fixed-point model of section 5 (rbd_model_track over
DPI), and each symbol also with the ideal one within 24 LSB.

The ring ECC claim of the timing engine is not covered by these tests.
