==========================================
Roanne-BDM preamble detector and estimator
==========================================

1. Function
===========

The preamble detector finds a burst in its detection window and gives its coarse timing and
frequency. The preamble estimator then refines frequency, timing and phase from the same samples.
One detector engine and one estimator serve all 16 carriers. The detection threshold is scaled from
the carrier's idle noise floor, which the ingress measures.

A window runs from 8 symbols before the nominal start to 72 symbols after it. The detector waits
until the ring holds the whole window, reads it as 41 ring words at no more than one word every two
clocks and writes it into a double-buffered window store with SECDED(104,96). The window's
descriptor waits in a 16-entry table, one entry per carrier, held as three 90-bit segments with
SECDED(98,90) each. The differential correlation is formed while the words arrive, so a window is
evaluated about 90 clocks after its first read and the next window loads into the other bank. The
estimator reads the window back from the store and releases the bank once it holds the samples.

Every result depends only on the burst's own window samples, the carrier's earlier samples through
the noise floor, the register values and the burst's position. Sections 2 to 4 give the arithmetic
exactly, so that a fixed-point model reproduces every output bit. All shifts of signed values are
arithmetic, so a right shift rounds toward minus infinity, and all sums wrap at the stated width
unless saturation is stated. The sample count of a carrier (n) counts its samples from reset and
wraps at 2^32.

2. Noise floor
==============

2.1 Average
-----------

The ingress keeps one noise floor per carrier. Sample n, with 12-bit parts i and q, has the power
p(n) = (i² + q² + 128) >> 8, an unsigned 17-bit value, rounded so that the floor does not read half
an LSB low. The average is held as an accumulator A (28 bits), a depth d (0 to 12) and a sample
counter m (14 bits, saturating at 2^14 − 1). Let S be the NOISE register, with values above 12
acting as 12. An included sample updates the state in this order:

1. m' = min(m + 1, 2^14 − 1).
2. If d < S and bit d + 1 of m' is set, then B = 2·A and d' = d + 1. Otherwise, if d > S, then
   B = A >> 1 and d' = d − 1. Otherwise B = A and d' = d.
3. A' = B + p(n) − (A >> d), modulo 2^28.

The floor is F = A >> d, reduced modulo 2^16 (it never exceeds 2^15 for 12-bit samples). Until a
carrier has 2^S included samples after reset, its floor is close to their mean, and afterwards it is
a leaky average with weight 2^−S. Reset sets A, d and m to zero.

2.2 Hold and checkpoints
------------------------

A sample is excluded from the average while its carrier is held. The hold is set by each window
that the detector accepts, and it covers the window, the burst and the matched filter's tail:

* Checkpoints. When sample n with n mod 64 = 0 arrives, the state (A, d, m) before that sample is
  copied into checkpoint (n >> 6) mod 2, whether or not the sample is then included.
* Window. When the detector accepts a window request (win_req_valid and win_req_ready) for
  carrier c with nominal start ns and burst length L, let P = (ns − 32) with its six low bits
  cleared. If n − P < 128 (modulo 2^32), the state is restored from checkpoint (P >> 6) mod 2, and
  both checkpoints are set to that state. The carrier is held until sample ns + 2L + 32, that is,
  every sample up to ns + 2L + 31 is excluded.
* A sample that arrives in the clock of the restore is excluded, and if it is a checkpoint sample
  its checkpoint takes the restored state.

P lies between 32 and 95 samples before the nominal start, so the early edge of a burst that
arrives 8 symbols early, and the pulse tail before it, never reach the floor that its window uses.
The restore also discards the samples between P and the request, so the floor does not depend on
the clock in which the request arrives. The hold ends 16 symbols after the nominal end, which is 8
symbols for the latest burst end and 8 symbols for the RRC pulse tail. A new window that arrives
while the carrier is held moves the end of the hold.

Here n is the number of the carrier's samples that the ingress has received when it takes the
request. The condition n − P < 128 holds whenever the request arrives within 33 samples of the
nominal start. The context manager normally sends the request within a few samples of it, and later
only when the plan walk reaches the entry late. A later request restores nothing, and its floor is
the one in use when the request arrives. A burst that gets no context sends no request, so its
samples enter the floor.

2.3 Floor of a window
---------------------

At the window request the ingress latches the floor of the restored state, max(F, 1), as the
carrier's window floor, and outputs it as noise_floor. The floor of one keeps a window on a carrier
that has had no idle sample since reset, whose F is zero, from passing the power test of section 3.4
with a zero threshold. The detector reads it when it dispatches the window, which is always before
the next request of the same carrier can be accepted. N denotes this value below.

3. Detection
============

3.1 Window store
----------------

The window store holds the 41 ring words from word (ns − 17) >> 2. Store index j (0 to 163) holds
sample 4·((ns − 17) >> 2) + j, so the window start ws = ns − 16 sits at store index a + 1, where
a = (ns − 17) mod 4. Each sample word holds I in bits 11:0 and Q in bits 23:12 as 12-bit signed
values.

3.2 Correlation
---------------

Hypothesis h (0 to 32) places the first preamble symbol at sample s = ws + h. The differential
products are

z(n) = x(n) · conj(x(n − 2)),
Re z = (i(n)·i(n−2) + q(n)·q(n−2) + 128) >> 8,
Im z = (q(n)·i(n−2) − i(n)·q(n−2) + 128) >> 8,

each kept in 17 bits. With q(k) the unique word's QPSK index of symbol k (bits 2k + 1 and 2k of
UNIQUE_WORD = 0x27078790D8419FFB11FE98682C47F16F, symbol k is exp(j(π/4 + q(k)·π/2))) and
c(k) = (q(k − 1) − q(k)) mod 4, the correlation is

C(h) = sum over k = 1..63 of z(s + 2k) · j^c(k),

summed in 23-bit signed values. The rotation by j^c(k) is exact (a swap and negation).

3.3 Pair search
---------------

The power of one hypothesis is P(h) = (Re C(h))² + (Im C(h))², exact in 48 bits. Pair h (0 to 31)
joins hypotheses h and h + 1, with power Q(h) = P(h) + P(h + 1) and phasor
D(h) = C(h) + C(h + 1) in 24 bits. The pairs are scanned from h = 0 upward, and an eligible pair
replaces the best one only when its power is strictly larger, so the lowest h wins a tie. The
reported hypothesis of the best pair h is h + 1 when P(h + 1) > P(h), and h otherwise.

A pair is eligible when h ≥ g. With E the carrier's last burst end (section 3.5), let
v = E − ns + 15 as a signed 32-bit value. Then g = 0 when no end is known or v < 0, g = v when
0 ≤ v ≤ 32 and g = 32 when v > 32, in which case no pair is eligible. A pair is therefore eligible
when its first hypothesis starts no more than one sample before E. A margin of one symbol after the
end would remove the true start of an on-time burst that follows a late one with a one-symbol
guard, so the margin lies before the end.

3.4 Threshold and test
----------------------

The threshold is T = (N² · η) << 4 in 48 bits, where N is the window floor of section 2.3 and η is
the DETECT register (UQ4.4), both read when the window is dispatched. This equals η·(16·N)². The
best eligible pair passes when all of the following hold:

* Q(h) > T;
* Re D(h) > 0;
* abs(Im D(h)) ≤ Re D(h).

The last two conditions keep the phasor within 45 degrees of the positive real axis. The phasor
angle is 2π times the frequency offset in turns per symbol, so the limit of 1/8 turn per symbol is
2.5 times the search range of ±5 %. The largest pair of a noise-only window has a uniform angle,
so the limit refuses three quarters of them, while a burst at −0.15 dB gives an angle within
18 degrees plus an error of about 7 degrees rms.

A window that passes sends a hit to the estimator with its hypothesis, the pair phasor D(h), the
pair power Q(h) and N. A window that fails claims outcome no burst (RSN_DETECT). A refused
descriptor (section 5) claims memory error (RSN_RING_ECC), a ring response with status overrun
claims late (RSN_RING_OVERRUN), and one with status ECC claims memory error (RSN_RING_ECC), in
that order of priority and whatever the correlation gives. A kill that arrives in the clock of the
decision drops the window's result.

3.5 Burst ends
--------------

The last burst end E of a carrier is set in two ways:

* the estimator's detected end of each burst, end_sample of the detected port;
* the end of a window whose descriptor is refused (section 5), set when the window leaves the
  detector. When the window would pass the test of section 3.4, the end is ns − 16 + h' + 2L,
  where h' is the reported hypothesis, and otherwise it is the nominal end ns + 2L.

A window is not dispatched while a hit of an earlier window on its carrier has neither sent its
detected end nor been killed. So E is always the end of the carrier's previous burst that was
found or refused, and it never depends on how far the estimator lags. The next window of a carrier
is ready at least 310 samples after the previous one, and an end follows its hit by about 220
clocks, so the wait costs nothing in normal operation.

3.6 Threshold setting
---------------------

A floating-point model of the test without the phasor limit was run on 100,000 noise-only windows
and on 4,000 bursts at Es/N0 = −0.5 dB, with timing offsets uniform over ±8 symbols and frequency
offsets uniform over ±5 % of the symbol rate, and with the true noise power as N. Its operating
points are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Threshold (N² units)
     - detect_factor
     - False detection per empty window
     - Missed detection
   * - 1,124
     - 70.3 (4.39)
     - 0.10 %
     - 0.45 %
   * - 1,227
     - 76.7 (4.79)
     - 0.05 %
     - 0.78 %
   * - 1,290
     - 80.6 (5.04)
     - 0.03 %
     - 0.93 %

The reset value is 73 (4.5625). The phasor limit was modelled on its own with 100,000 noise-only
windows and 24,000 bursts per Es/N0 at that value. The results are given in the following table.
This model also counts a start more than two hypotheses off as missed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Without the limit
     - With the limit
   * - False detection per noise-only window
     - 0.064 %
     - 0.011 %
   * - Missed detection at −0.15 dB
     - 0.38 %
     - 0.39 %
   * - Missed detection at −0.5 dB
     - 0.82 %
     - 0.88 %

4. Estimation
=============

4.1 Samples
-----------

The estimator works from the detected hypothesis h and start s = ws + h. It reads the window store
from word max(0, (h + a − 1) >> 2) and keeps the 131 samples x(s − 2) to x(s + 128) as

e(k) = x(s − 2 + 2k) for k = 0 to 65 and o(k) = x(s − 1 + 2k) for k = 0 to 64.

A sample outside store indices 0 to 163 is zero. The unique word is removed from a sample by the
factor j^−q(k), which leaves the common rotation of π/4:

u(x, k) = x · j^−q(k), exact in 13-bit signed parts.

4.2 Lag correlations
--------------------

With y(k) = u(e(k + 1), k), the on-time preamble samples, the autocorrelation at lag m is

R(m) = sum over k = m..63 of y(k) · conj(y(k − m)),

for m = 4, 16 and 32. Every product is exact, and the sums are kept in 32-bit signed values.

4.3 Vectoring
-------------

Phasors are vectored in groups that share one scaling shift, so that their magnitudes stay
comparable. For a group, M is the bitwise OR of abs(Re) and abs(Im) of its members, each as a 32-bit
value. If the highest set bit of M is at position b ≥ 13, the shift is σ = b − 12, and otherwise
σ = 0. Each member enters the CORDIC as X = (Re >> σ) and Y = (Im >> σ), kept in 16 bits.

The vectoring CORDIC works on 24-bit signed values x, y, which start at X·2^6 and Y·2^6, and a
22-bit angle z in units of 2^−22 turn. If X < 0, x and y are negated and z starts at half a turn,
and otherwise z starts at 0. Then for i = 0 to 15, with both right shifts taken from the values
before the step:

* if y < 0: x ← x − (y >> i), y ← y + (x >> i), z ← z − α(i);
* otherwise: x ← x + (y >> i), y ← y − (x >> i), z ← z + α(i).

The magnitude is ((x + 32) >> 6) in 17 bits, which includes the CORDIC gain of 1.64676, and the
angle is ((z + 32) >> 6) mod 2^16 in turns (UQ0.16). The table α(i) = round(atan(2^−i)/2π · 2^22)
is given in the following table, rounded half up.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 20 10 20

   * - i
     - α(i)
     - i
     - α(i)
     - i
     - α(i)
   * - 0
     - 524,288
     - 6
     - 10,430
     - 12
     - 163
   * - 1
     - 309,505
     - 7
     - 5,215
     - 13
     - 81
   * - 2
     - 163,534
     - 8
     - 2,608
     - 14
     - 41
   * - 3
     - 83,012
     - 9
     - 1,304
     - 15
     - 20
   * - 4
     - 41,667
     - 10
     - 652
     -
     -
   * - 5
     - 20,854
     - 11
     - 326
     -
     -

4.4 Frequency cascade
---------------------

The detector's pair phasor D(h) is vectored alone, and then R(4), R(16) and R(32) as one group. The
frequency f is held in 24 bits as turns per symbol (Q0.24). With θ the 16-bit angle of a phasor,
written as a 24-bit value Θ = θ·2^8:

1. f = Θ of D(h).
2. For (m, μ) = (4, 2), (16, 4) and (32, 5) in that order, r = Θ of R(m) − (f << μ) modulo 2^24
   as a signed value, and then f ← f + (r >> μ).

The step removes the ambiguity of each lag with the estimate of the one before. The lags are taken
at the detected hypothesis before the timing is known, and at a timing offset of τ symbols the
unique word's intersymbol interference turns their angles by about −3.3·10^−3·τ turns per symbol,
which is −8.5·10^−4 at a quarter symbol. The reported frequency therefore adds 27·o, where o is
the fine offset of section 4.7 in Q5.10 samples, which removes that bias to within 3·10^−4 turns
per symbol (20 LSB of the result) for τ within ±0.25 and offsets within ±5 % of the symbol rate:

freq = (f + 27·o + 128) >> 8 in 16 bits (Q0.16, turns per symbol),

with the sum formed in 24 bits and the result wrapping modulo 2^16. The derotation of section 4.5
uses f without the term.

4.5 Derotation phasors
----------------------

Symbol k (0 to 63) of the preamble is derotated by a phasor of angle −f·(k − 31.5), so that the
correlation phase refers to the preamble centre. The product 63·f is formed at full width
(31 bits), shifted right by one and then reduced modulo 2^24 to give A(0), and
A(k + 1) = A(k) − f, modulo 2^24. The CORDIC angle is φ(k) = ((A(k) >> 8) + bit 7 of A(k)) mod
2^16, in turns.

The rotation CORDIC turns the vector (16,000, 0) by φ(k). It works on 25-bit signed values, which
start at the input times 2^7, and a 23-bit signed angle in units of 2^−23 turn. If bits 15 and 14
of φ differ, the vector is negated first and bit 15 of φ is inverted, which moves the angle by
half a turn. z then starts at φ·2^7 read as a signed 23-bit value. Then for i = 0 to 17, with both
shifts taken from the values before the step:

* if z < 0: x ← x + (y >> i), y ← y − (x >> i), z ← z + β(i);
* otherwise: x ← x − (y >> i), y ← y + (x >> i), z ← z − β(i).

The gain is removed by G = 159,188 = round(2^18 / 1.646760258), giving
X = sat16((x·G + 2^24) >> 25) and the same for Y, saturated to 16-bit signed values. The phasor
taken into the correlation is p(k) = ((X + 4) >> 3, (Y + 4) >> 3) in 13 bits. The table
β(i) = round(atan(2^−i)/2π · 2^23) is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 20 10 20

   * - i
     - β(i)
     - i
     - β(i)
     - i
     - β(i)
   * - 0
     - 1,048,576
     - 6
     - 20,859
     - 12
     - 326
   * - 1
     - 619,011
     - 7
     - 10,430
     - 13
     - 163
   * - 2
     - 327,068
     - 8
     - 5,215
     - 14
     - 81
   * - 3
     - 166,025
     - 9
     - 2,608
     - 15
     - 41
   * - 4
     - 83,335
     - 10
     - 1,304
     - 16
     - 20
   * - 5
     - 41,708
     - 11
     - 652
     - 17
     - 10

4.6 Timing taps
---------------

Tap t (0 to 4) correlates the unique word with the samples starting t − 2 samples from s:

T(t) = sum over k = 0..63 of u(w_t(k), k) · p(k),

where w_0(k) = e(k), w_1(k) = o(k), w_2(k) = e(k + 1), w_3(k) = o(k + 1) and w_4(k) = e(k + 2).
Each product is exact in 26 bits, and the sums are kept in 32-bit signed values.

4.7 Fine timing and phase
-------------------------

The five taps are vectored as one group (section 4.3), giving magnitudes m(0) to m(4) and angles.
The centre c is 1 when m(1) > m(2) and m(1) ≥ m(3), otherwise 3 when m(3) > m(2), and otherwise 2.
With l = m(c − 1), q = m(c) and r = m(c + 1):

* numerator ν = r − l and denominator δ = 4q − 2l − 2r, as signed values;
* if δ ≤ 0 or 2·abs(ν) ≥ δ, the fraction is ρ = 512, and otherwise ρ = floor(abs(ν)·2^10 / δ);
* ρ2 = (ρ·ρ) >> 10, slope κ = 1,184 − ((ρ2·678) >> 10);
* Δ = (ρ·κ) >> 10, negated when ν < 0;
* the offset is o = Δ + (c − 2)·2^10 in samples, Q5.10.

The correction κ/1024 = 1.15625 − 0.66211·ρ² fits the parabola through three samples of the
raised-cosine main lobe. The phase at the preamble centre is the angle of tap c minus 1/8 turn
(8,192), modulo 2^16.

4.8 Results
-----------

The hypothesis start is ns − 16 + h. The results, their format and their destination are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - Field
     - Format
     - Value
   * - est.start_sample
     - sample count
     - ns − 16 + h + (o >> 10)
   * - est.start_frac
     - UQ0.8 sample
     - bits 9:2 of o
   * - est.freq
     - Q0.16 turns per symbol
     - freq of section 4.4, with the timing term
   * - est.phase
     - UQ0.16 turns
     - phase of section 4.7
   * - est.end_sample, detected.end_sample
     - sample count
     - est.start_sample + 2L
   * - metric MET_FREQ
     - Q0.16
     - freq, sent first
   * - metric MET_TIMING
     - Q8.8 samples
     - ((h − 16) << 8) + (o >> 2) in 16 bits, sent second

An uncorrectable word in the window store claims memory error (RSN_RING_ECC), and the burst sends
no estimate, metric or detected end.

5. Memory errors
================

Both detector stores are read through a SECDED decoder. A single-bit error is corrected and
logged. In the descriptor table an uncorrectable segment refuses the descriptor. The window is
still loaded and searched, because ns and L are held with the slot's tag apart from the table, but
it sends no hit. It sets the carrier's last end (section 3.5), and the detector claims memory error
(RSN_RING_ECC) for the slot. The found end is used rather than the nominal one because a refused
burst that arrived late would otherwise leave up to 8 symbols of its tail in the next window. An
uncorrectable window store word is flagged to the estimator, which claims the same outcome.

Every corrected or uncorrectable word is sent as one event (rbd_mem_event_t) on the mem_event port,
with the fields given in the following table. A descriptor read can give up to three events, and
the next window is not dispatched until they have been queued, so none is lost. A window store event
finds the four-entry queue full only when mem_event_ready has been low for several clocks, and it is
then dropped with a pulse on mem_event_lost.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Window store
     - Descriptor table
   * - mem
     - 5 (detector)
     - 5 (detector)
   * - address
     - 0x00 to 0x7F, bank in bit 6 and word below
     - 0x80 + 4 · carrier + segment
   * - syndrome
     - Parity in bit 7, Hamming syndrome below
     - Parity in bit 7, Hamming syndrome below
   * - uncorrectable
     - Set for a double-bit error
     - Set for a double-bit error
   * - tag
     - Burst that owns the bank
     - Slot whose descriptor was read

6. Ports
========

Both units follow the common port conventions for win_req, the ring read port, claims, kill,
detected, est and metric. The detector takes the window floor of each carrier on noise_floor and
outputs sweep_done, which is set when its window store has been swept after reset, and the memory
event port of section 5 (mem_event_valid, mem_event_ready, mem_event and mem_event_lost). The two
units connect to each other through the ports in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Port
     - Dir
     - Width
     - Function
   * - hit_valid, hit_ready, hit
     - det → est
     - rbd_det_hit_t
     - Detected window: tag, descriptor, bank, store alignment, hypothesis, pair phasor, pair
       power and window floor
   * - store_rd_en, store_rd_addr
     - est → det
     - 1, 7
     - Window store read, bank in the top address bit, data two clocks later
   * - store_rd_data, store_rd_error
     - det → est
     - 96, 1
     - Corrected word and its uncorrectable flag
   * - release_valid, release_bank
     - est → det
     - 1, 1
     - The estimator no longer needs the bank

7. Timing
=========

The detector loads one window in about 90 clocks and evaluates it while the next one loads. The
estimator is a pipeline of four stages that each hold one burst: the window fetch, the frequency
cascade, the timing taps and the fine timing with the results. A stage passes its burst on when
the next stage is idle, and the sample window travels with it, so three windows of 131 samples
are held in flops. No window is indexed. The fetch shifts in four samples a clock, aligned to the
window start. The frequency stage keeps the odd samples and turns the even ones by one position a
clock, and each of its three lag lanes reads two fixed positions, which takes the 140 lag
products in 47 clocks. After a full turn of 66 clocks the window is in order again for the timing
stage, which turns its own copy by one symbol with each phasor and reads its five samples at the
first positions. The rotation by the unique word is applied to the phasor and to the lag products
instead of the samples, so the multipliers take the 12-bit samples, and each complex product
takes three multiplications. One iterative vectoring CORDIC, at three micro-rotations a clock,
serves the frequency and fine timing stages in turn.

The timing taps stage is the longest, with 64 phasor rotations and the CORDIC latency, so the
estimator accepts a new burst every 86 clocks and keeps up with the detector. One burst takes
about 270 clocks from its hit to its estimate, so when all 16 windows complete together the last
estimate follows the last detection by about 270 clocks.

A kill marks the burst in whichever stage holds it. The fetch stops reading and releases the bank
once the reads in flight have returned. In the later stages the burst finishes the stage's work
and is then dropped, so no result of a killed burst leaves the estimator.

8. Verification
===============

Two unit tests run with fixed seeds from Python vectors (RRC roll-off 0.25, two samples per
symbol, AWGN, timing and frequency offsets), with backpressure on every ready, kills, ring errors
and a reset under traffic. In the detector test the floor of one group of noise-only windows is
drawn with 12 % rms about the true noise power, and the other windows use the true noise power.
The ingress test compares every window floor with a model of section 2 under random traffic. The
results of ``make test TESTS="ingress preamble_detector preamble_est"`` are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Result
     - Limit
   * - False detection, 5,989 empty windows (1,200 noise only, 2,394 after a 10 dB 16APSK burst
       with a one-symbol guard, of which 57 follow a refused descriptor, 2,395 noise only with
       the floor drawn apart)
     - 4, 0.067 % (none after a refused descriptor)
     - 0.1 %
   * - Missed detection or start more than two hypotheses off at −0.15 dB, 3,196 windows
     - 6, 0.19 %
     - 1 %
   * - The same at −0.5 dB, 1,599 windows
     - 13, 0.81 %
     - none
   * - Window floors equal to the model, 285 requests (279 restored from a checkpoint)
     - all
     - all
   * - Timing error variance at −0.5 dB, 1,471 estimates
     - 1.28 × MCRB
     - 2 × MCRB
   * - Phase error variance at −0.5 dB
     - 1.58 × MCRB
     - 2 × MCRB
   * - Frequency rms error, 119 estimates at 20 dB with offsets up to ±5 %
     - 9.0·10^−5 turns per symbol (4.67·10^−4 without the timing term of section 4.4)
     - 2·10^−3 for each estimate
   * - Frequency rms error at −0.5 dB
     - 2.09·10^−3 turns per symbol (2.18·10^−3 without the timing term)
     - none
   * - Estimator rate, 16 hits offered at once to a second estimator, estimates equal to the
       main run
     - 86.0 clocks per burst, last estimate 1,558 clocks after the first hit
     - 90 clocks per burst

The detector test also checks every decision against the floating-point model outside a band of
±10 % around the threshold. Estimates whose timing error exceeds one sample come from a misplaced
detection and are counted apart from the variance.

The floor's bias was measured with ``python3 dv/unit/ingress/floor_bias.py --slots 1000 --esn0 E
--data 64`` on one carrier of 132-symbol QPSK bursts in slots with 24-symbol gaps, 20 % of the
slots unscheduled and 10 % of the rest empty, at NOISE 8. The results are given in the following
table as the floor over the true noise power at each window.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - Es/N0 0 dB, mean and rms
     - Es/N0 10 dB, mean and rms
   * - Floor taken between window closes and opens (previous rule)
     - 1.053, 0.074
     - 1.432, 0.324
   * - Floor held from the checkpoint to the nominal end plus 32 samples
     - 1.007, 0.058
     - 1.007, 0.058
