==========================================
Roanne-BDM preamble detector and estimator
==========================================

1. Function
===========

The preamble detector finds a burst in its detection window and gives its coarse timing and
frequency. The preamble estimator then refines frequency, timing and phase from the same samples.
One detector engine and one estimator serve all 16 carriers.

A window runs from 8 symbols before the nominal start to 72 symbols after it. The detector waits
until the ring holds the whole window, reads it as 41 ring words at no more than one word every two
clocks and writes it into a double-buffered window store with SECDED(104,96). The window's
descriptor waits in a 16-entry table, one entry per carrier, held as three 90-bit segments with
SECDED(98,90) each. The differential correlation is formed while the words arrive, so a window is
evaluated about 90 clocks after its first read and the next window loads into the other bank. The estimator reads the window back from
the store and releases the bank once it holds the samples.

2. Detection
============

2.1 Correlation
---------------

Hypothesis h (0 to 32) places the first preamble symbol at the window start plus h half symbols.
For each hypothesis the detector forms

C(h) = sum over k = 1..63 of z(s + 2k) · conj(d(k)),  with z(n) = x(n) · conj(x(n − 2)),

where s is the hypothesis start and d(k) is the unique word's phase step from symbol k − 1 to k, a
multiple of 90 degrees. Products z are rounded to 17 bits (a right shift by 8) and the sums are
kept in 23 bits.

2.2 Test
--------

Two adjacent hypotheses form a pair whose power is the sum of the squared magnitudes of C(h) and
C(h + 1), so that a quarter-symbol offset does not lose the peak. The best eligible pair passes when its power exceeds

T = detect_factor · (16 · N)²

and its phasor C(h) + C(h + 1) lies within 45 degrees of the positive real axis (the imaginary
part no larger in magnitude than the real part). detect_factor is UQ4.4. The hypothesis of the pair
with the larger single power is reported with the pair phasor, whose angle is the coarse frequency.

The phasor angle is 2π times the frequency offset in turns per symbol, so the limit of 1/8 turn per
symbol is 2.5 times the search range of ±5 %. The largest pair of a noise-only window has a uniform
angle, so the limit refuses three quarters of them. A burst at −0.15 dB gives an angle within
18 degrees plus an error of about 7 degrees rms, and very few are refused.

N is the carrier's noise power (mean sample power shifted right by 8, in LSB²). It is the larger of
the ingress noise floor and noise_ref, the last decoded burst's noise estimate, which counts only
when its valid bit is set. Both vary by 12 to 15 % rms from window to window at −0.15 dB in
rbd_top, and noise_ref reads about 9 % low on average. The larger value is taken because the false detection
rate rises much faster as N falls than the missed detection rate rises as N grows. In the
floating-point model a reference 10 % low raises the false detection rate on noise from 0.064 % to
0.42 % (without the phasor limit), while one 10 % high raises missed detection at −0.15 dB from
0.38 % to 0.73 %.

A pair whose first hypothesis starts more than half a symbol (one sample) before the carrier's
last detected burst end is not eligible. The end comes from the estimator's detected broadcast.
A margin of one symbol after the end would remove the true start of an on-time burst that follows
a late one with a one-symbol guard, so the margin lies before the end.

A window that fails the test claims outcome no burst (RSN_DETECT). A ring response with status
overrun claims late (RSN_RING_OVERRUN), and one with status ECC claims memory error (RSN_RING_ECC).

2.3 Threshold setting
---------------------

A floating-point model of this test was run on 100,000 noise-only windows and on 4,000 bursts at
Es/N0 = −0.5 dB, with timing offsets uniform over ±8 symbols and frequency offsets uniform over
±5 % of the symbol rate. Its operating points are given in the following table.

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

The tests use detect_factor = 73 (4.5625). The margin against the targets of 0.1 % and 1 % is
small, so the setting should stay between 70 and 80.

The phasor limit was added later and modelled on its own, with 100,000 noise-only windows and
24,000 bursts per Es/N0 at detect_factor 4.5625 and the true noise power. The results are given in
the following table. This model also counts a start more than two hypotheses off as missed, and
its figure at −0.5 dB is higher than that of the table above.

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

3. Estimation
=============

The estimator keeps the 131 samples from two samples before the detected start to the end of the
preamble. The unique word is removed from the on-time samples y(k), and the frequency is refined
by autocorrelations at lags 4, 16 and 32 symbols. Each lag resolves the phase ambiguity of the
next, starting from the detector's lag-1 angle, so f grows by wrap(angle(R(m)) − m · f) / m.

With the frequency removed by phasors exp(−j2πf(k − 31.5)), the unique word is correlated at five
taps, from two samples before to two samples after the detected start. The strongest of the three
inner taps is the centre. A parabola through the magnitudes of the centre and its neighbours gives
the fraction r, which is corrected for the raised-cosine main lobe as r · (1.1563 − 0.6621 · r²).
The phase is the angle of the centre tap, referred to the preamble centre (symbol 31.5).

The results, their format and their destination are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Field
     - Format
     - Meaning
   * - est.start_sample, est.start_frac
     - sample count, UQ0.8
     - Estimated time of the first preamble symbol's on-time sample
   * - est.freq
     - turns per symbol, Q0.16
     - Carrier frequency offset
   * - est.phase
     - turns, UQ0.16
     - Carrier phase at the preamble centre
   * - est.end_sample, detected.end_sample
     - sample count
     - start_sample + 2L
   * - metric MET_FREQ
     - Q0.16
     - Equal to est.freq
   * - metric MET_TIMING
     - Q8.8 samples
     - Estimated start minus the nominal start

An uncorrectable word in the window store claims memory error (RSN_RING_ECC).

4. Memory errors
================

Both detector stores are read through a SECDED decoder. A single-bit error is corrected and
logged. In the descriptor table an uncorrectable segment refuses the descriptor: its window is not
loaded, its bank is freed and the detector claims memory error (RSN_RING_ECC) for the slot, whose
tag is held apart from the table. An uncorrectable window store word is flagged to the estimator,
which claims the same outcome.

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

5. Ports
========

Both units follow the common port conventions for win_req, the ring read port, claims, kill,
detected, est and metric. The detector also outputs sweep_done, which is set when its window
store has been swept after reset, and the memory event port of section 4 (mem_event_valid,
mem_event_ready, mem_event and mem_event_lost). The two units connect to each other through the ports in the
following table.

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
       power and noise power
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

6. Timing
=========

The detector loads one window in about 90 clocks and evaluates it while the next one loads. The
estimator is a pipeline of four stages that each hold one burst: the window fetch, the frequency
cascade, the timing taps and the fine timing with the results. A stage passes its burst on when
the next stage is idle, and the sample window travels with it, so three windows of 131 samples
are held in flops. The frequency and fine timing stages each have their own vectoring CORDIC.

The timing taps stage is the longest, with 64 phasor rotations and the CORDIC latency, so the
estimator accepts a new burst every 84 clocks and keeps up with the detector. One burst takes
about 217 clocks from its hit to its estimate, so when all 16 windows complete together the last
estimate follows the last detection by about 217 clocks.

A kill marks the burst in whichever stage holds it. The fetch stops reading and releases the bank
once the reads in flight have returned. In the later stages the burst finishes the stage's work
and is then dropped, so no result of a killed burst leaves the estimator.

7. Verification
===============

Two unit tests run with fixed seeds from Python vectors (RRC roll-off 0.25, two samples per
symbol, AWGN, timing and frequency offsets), with backpressure on every ready, kills, ring errors
and a reset under traffic. In the detector test the floor and noise_ref of one group of noise-only
windows are drawn as seen in rbd_top, the floor with 12 % rms about the true noise power and
noise_ref 9 % low with 12.5 % rms. The results of ``make test TESTS="preamble_detector preamble_est"``
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Result
     - Limit
   * - False detection, 5,937 empty windows (1,198 noise only, 2,340 after a 10 dB 16APSK burst
       with a one-symbol guard, 2,399 noise only with the floor and noise_ref drawn apart)
     - 5, 0.084 %
     - 0.1 %
   * - The 6,000 empty windows generated, under the previous rule (noise_ref replacing the
       floor, no phasor limit), floating-point model
     - 40, 0.67 %
     - none
   * - Missed detection or start more than two hypotheses off at −0.15 dB, 3,190 windows
     - 15, 0.47 %
     - 1 %
   * - The same at −0.5 dB, 1,600 windows
     - 16, 1.0 %
     - none
   * - Errors injected into 10 dB bursts: descriptor table 49 single and 57 double, window
       store 51 single and 72 double in 299,751 words read back
     - every word corrected or flagged, 229 events as expected, 57 refusals
     - all
   * - Back-to-back bursts, the first one symbol late and the second on time, 48 pairs
     - all at the true start
     - all
   * - Timing error variance at −0.5 dB, 1,471 estimates
     - 1.28 × MCRB
     - 2 × MCRB
   * - Phase error variance at −0.5 dB
     - 1.58 × MCRB
     - 2 × MCRB
   * - Estimator rate, 16 hits offered at once to a second estimator, estimates equal to the
       main run
     - 84.0 clocks per burst, last estimate 1,478 clocks after the first hit
     - 90 clocks per burst

The detector test also checks every decision against the floating-point model outside a band of
±10 % around the threshold. A refused burst broadcasts no end, so the empty window after it can
find its tail, and those 57 windows are left out of the false detection count. Estimates whose
timing error exceeds one sample come from a misplaced detection and are counted apart from the
variance (5 of 1,476).
