==========================
Roanne-BDM measured results
==========================

1. Measurements
===============

Every figure in this document was measured by the make target named beside it, on the commit it
names. The targets are those of the requirements, and a figure from an earlier commit is marked
with that commit. The design itself is specified in the interface, architecture, preamble and
demodulator documents, and the synthesis, timing and layout figures are given in the sign-off
document.

2. Packet error and detection
=============================

The implementation loss, detection and twin figures are given in the following table. Every
rbd_top run compares each burst with the fixed-point twin stage by stage.

.. list-table::
   :header-rows: 1
   :widths: 28 12 44 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Target 2, implementation loss at 1% packet error, QPSK 1/3, 1,536 bits, random offsets
     - under 0.5 dB
     - 16 carriers on 51f6499 (the RTL of this release): rbd_top 1% point −0.03 dB (95% interval
       −0.11 to 0.13 dB) against the double twin's −0.16 dB, a loss of 0.13 dB (95% interval
       −0.00 to 0.27 dB), on 4,096 bursts of 8 runs (seeds 160 to 167). Bracket −0.3 to 0.4 dB
       in 0.1 dB steps, 512 bursts a point, with 16, 9, 4, 5, 6, 1, 1 and 1 failed. Every burst
       was equal to the fixed twin in every stage, and none reported a slip
     - ``make accuracy``
   * - Target 2, implementation loss at 1% packet error, 16APSK 2/3, 1,536 bits, random offsets
     - under 0.5 dB
     - 16 carriers on 51f6499: rbd_top 1% point 10.08 dB (95% interval 10.04 to 10.15 dB)
       against the double twin's 9.94 dB, a loss of 0.14 dB (95% interval 0.01 to 0.21 dB), on
       6,144 bursts of 12 runs (seeds 260 to 271). Bracket 9.8 to 10.5 dB in 0.1 dB steps, 768
       bursts a point, with 36, 28, 13, 6, 3, 2, 0 and 0 failed. Every burst was equal to the
       fixed twin in every stage
     - ``make accuracy``
   * - Double-precision model 1% points, QPSK 1/3 and 16APSK 2/3, 1,536 bits, random offsets
     - reference
     - −0.16 dB (95% interval −0.20 to −0.06 dB) and 9.94 dB (9.90 to 10.07 dB), 7,000 bursts
       each, seed 1, on 9d98ec5 and again with equal counts on 7a75f8f
     - ``make accuracy``, or ``rbd_targets.py sweeps <folder>``
   * - Fixed-point model 1% points, same bursts: front-end model, revised tracker, demapper and
       fixed decoder at the register reset values (normalization 7/8)
     - within 0.3 dB of the double twin
     - −0.06 dB (−0.15 to 0.05 dB), 0.10 dB above the double twin. 10.11 dB (10.07 to 10.21 dB),
       0.17 dB above. On 7a75f8f, whose slip test is off at every boundary at these points, as
       it is with the Z_FALSE of 9c7db3e
     - same
   * - Fixed-point and double twins with the normalization of 7/8 and the estimator's frequency
       correction of this release, 1,000 bursts a point, seed 1, random offsets
     - fixed within 0.3 dB of double
     - QPSK 1/3 failures at −0.5, 0.0 and 0.5 dB: fixed 69, 6 and 1, double 112, 1 and 0. 16APSK
       2/3 at 9.8, 10.0, 10.2 and 10.5 dB: fixed 60, 16, 5 and 2, double 28, 7, 1 and 0. About
       0.15 dB between the twins at 1% in both modes by interpolation, too few bursts for an
       interval
     - ``rbd_targets.py model <folder> --mode qpsk13`` and ``--mode apsk23 --points 9.8 10.0
       10.2 10.5``
   * - Fixed decoder widths against the double twin, ideal channel (all-zero codeword through a
       random scrambler), 1,536 bits, 4,000 frames, seed 51
     - within 0.3 dB
     - Frame errors at QPSK 1/3 −0.8 dB and 16APSK 2/3 9.5 dB: double twin 75 and 40, design
       widths with normalization 6/8 80 and 211 (about 0.13 dB lost at 16APSK), with 7/8 6 and
       42
     - same
   * - Target 3, missed detection through rbd_top at −0.15 dB (at or below the QPSK 1/3 1%
       points of both twins), QPSK 1/3 256-bit bursts with random offsets, register reset values
     - under 1%
     - 16 carriers on 51f6499: 7 missed of 3,072 (0.23%, 95% upper bound 0.43%), seeds 300 to
       311. Every detected burst was equal to the fixed twin in every stage
     - ``make accuracy`` (its detection case)
   * - Target 3, false detection on empty windows through rbd_top at −0.15 dB
     - under 0.1%
     - 16 carriers on 51f6499: 0 of 3,072 empty windows (95% upper bound 0.097%), seeds 300 to
       311
     - ``make accuracy`` (its detection case)
   * - False detection on empty windows, detector unit, including the 57 windows after refused
       bursts
     - under 0.1%
     - 4 of 5,989 (0.067%)
     - ``make test TESTS=preamble_detector``
   * - Missed detection at Es/N0 −0.15 dB, ±8 symbols, ±5%, detector unit
     - under 1%
     - 6 of 3,196 (0.19%)
     - ``make test TESTS=preamble_detector``
   * - Timing and phase error variance at −0.5 dB, estimator unit
     - under 2 × MCRB
     - 1.28 and 1.58 × MCRB
     - ``make test TESTS=preamble_est``

3. Load and latency
===================

The load and latency figures are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 12 44 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Target 1, late bursts with 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s, Es/N0 12.8 dB
       (1 dB above the double-precision model's 1% point of 11.8 dB), 448 bursts
     - none late
     - 0 late, largest outcome latency 3,787 clocks, deepest job queue 1, 447 decoded and 1 not
       converged. Every stage of all 448 bursts and every outcome equal to the fixed twin, with
       the comparison enforced and no outcome difference allowed, on 51f6499 (this release's
       RTL). 3,784 clocks on bd30a50 before the tracker's last changes
     - ``make load``
   * - Target 4, largest outcome latency after the burst end, over every top-level test
     - under 20,000 clocks
     - 15,005 clocks (top_slow_edges, output held) on da243d5
     - ``make test``

On 6cbad1b, with this release's memory read registers and state RAMs, ``make load`` gave no late
burst of 448, 447 decoded and 1 not converged, every stage of every burst equal to the fixed twin
and a largest outcome latency of 4,299 clocks. The largest outcome latency over every top-level
test of ``make test`` on the same commit is 15,005 clocks (top_slow_edges).

On 41fcd65, where the timing engine reads taps past a burst's end as zero, ``make load`` gave no
late burst of 448, 447 decoded and 1 not converged, every stage equal to the fixed twin and a
largest outcome latency of 4,056 clocks. ``make test`` on that commit gives 15,005 clocks
(top_slow_edges) over every top-level test. top_stall_off is left out of that figure, because its
cut burst is ended by the context bound (interface specification, section 9).

4. Phase tracker and slips
==========================

The slip figures are given in the following table. The tracker model is the sweep program that
``rbd_targets.py sweeps <folder>`` builds (<folder>/sweep/track_sweep).

.. list-table::
   :header-rows: 1
   :widths: 28 12 44 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Bursts reporting a repaired slip where none was sent, 16APSK 2/3 at 14, 17 and 20 dB
     - none
     - 23, 10 and 3 of 512 on ad4af2a, against 117, 81 and 86 on 3905c53, seeds 200 to 207
     - same
   * - False slips per boundary, tracker model of the specification, slip-free bursts built from
       synthetic timing engine words (drift error at the preamble bound, no estimator bias),
       40,000 bursts per point, seeds 41 to 44
     - about 1e-5 (architecture)
     - Margin as built (with the phase noise term), tracker step of ``make accuracy`` on
       51f6499. Without phase noise, in bursts of 3,794 data symbols: QPSK 0 dB and 16APSK 12.8
       dB 0 of 4,720,000 each (the test off at every boundary), 16APSK 20 dB 0 of 4,720,000
       (test on at 50%). Short bursts without phase noise: QPSK 12 dB with 816 data symbols 0 of
       1,000,000, QPSK 15 dB with 408 0 of 480,000, 8PSK 15 dB with 352 0 of 400,000 (test on at
       14%), 16APSK 20 dB with 198 0 of 240,000 (test on at 24 boundaries). With the tests'
       phase noise of 0.004 rad per sample: 8 of 1,000,000 at QPSK 12 and 20 dB (8.0e-6, 95%
       upper bound 1.4e-5), 1 of 400,000 at 8PSK 30 dB, 4 of 4,720,000 at 16APSK 20 dB and 2 of
       600,000 at 16APSK 30 dB
     - ``make accuracy``, or ``rbd_targets.py sweeps <folder>``
   * - False slips per boundary with a phase noise term in the margin (Q_PN 6.5e-4 rad², in the
       RTL and the fixed twin since 19d773b), the same synthetic bursts with the tests' phase
       noise, 40,000 bursts per point (4,000 for 3,794 data symbols), seeds 21 and 41
     - about 1e-5 (architecture)
     - 5 of 1,000,000 at QPSK 12 dB (816 data symbols), 3 of 480,000 at QPSK 15 and 20 dB (408),
       3 of 1,000,000 at QPSK 30 dB (816), 2, 1 and 3 of 400,000 at 8PSK 15, 20 and 30 dB (352),
       1 of 472,000 at 16APSK 20 dB (3,794), 1 and 0 of 600,000 at 16APSK 24 and 30 dB (485), 0
       of 472,000 at 16APSK 30 dB (3,794). Where the test is on, 99.6% or more of true slips are
       found at every point tried. The test is on at 14% of boundaries at 8PSK 15 dB (352) and
       46% at 16APSK 20 dB (3,794), on aec6a47
     - the sweep program that ``rbd_targets.py sweeps <folder>`` builds
       (<folder>/sweep/track_sweep), with ``phase_noise=0.004 q_pn=6.5e-4``

5. Rates of the units
=====================

The throughput figures of the units, each measured in its unit test, are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 28 12 44 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Preamble estimator rate, 16 hits back to back
     - 90 clocks per burst
     - 86.0 clocks per burst
     - ``make test TESTS=preamble_est``
   * - Timing engine interval for one context
     - 8 clocks per symbol
     - 8.00 clocks, 0.976 symbols per clock over 8 contexts, 0.965 with the detector reading the
       ring (0.747 before the read-ahead)
     - ``make test TESTS=timing``
   * - Phase tracker rate over all contexts
     - 1 symbol per clock
     - 1.0 symbols per clock while eight bursts drain (1,087 in 1,087 clocks). No region-full
       stall of the writes with 25 bursts at one write a clock (phase_tracker_crowd). On 19d773b
     - ``make test TESTS="phase_tracker phase_tracker_crowd"``
   * - Last symbol of a burst alone out of the demapper, after its last write
     - within 300 clocks
     - Last LLR beat 257 clocks after the last write of a 1,340-symbol burst (tracker output at
       245 clocks), and 263 clocks for a 2,552-symbol burst in phase_tracker_crowd, the demapper
       taking the tracker's symbols in the unit test. On 19d773b
     - ``make test TESTS="phase_tracker phase_tracker_crowd"``
   * - Decoder clocks per iteration, 16APSK 2/3 256 bits (Zc 36), clean
     - 68
     - 64.0
     - ``make test TESTS=ldpc_decoder``
   * - Decoder clocks per iteration, 16APSK 2/3 1,536 bits, clean
     - 75
     - 72.0
     - ``make test TESTS=ldpc_decoder``
   * - Decoder clocks per iteration, QPSK 1/3 1,536 bits, clean
     - 162
     - 150.5
     - ``make test TESTS=ldpc_decoder``

The unit tests of this release's memory and state RAM changes give 64.5, 72.5 and 151.0 decoder
clocks per iteration for the three configurations above, 86.0 clocks per burst for the
estimator, 8.00 clocks per symbol for one timing engine context and 0.972 symbols per clock over
eight, and one tracker symbol per clock while bursts drain, with the last LLR beat of a burst
alone 270 clocks after its last write.

6. Bit-exact comparison and rate offsets
========================================

The comparison with the fixed-point twin, the symbol rate offset test and the offsets that the
LOOP values hold are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 12 44 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Front end against the fixed-point model, bit for bit
     - every record equal
     - Estimator unit test 1,594 of 1,594 estimates, timing unit test every write, demapper unit
       test 3,393 LLR beats and 96 reports. Top level: every stage (detector hit, estimate,
       timing engine writes, tracker output, LLRs, slip counts) of every burst enforced in 34 of
       the 42 top-level tests, which pass but top_cycle_slip (its missed slips, every stage
       equal): the 29 newly enforced ones run on the tree of 5c9ba47, the other five in the CI
       run of 89c3b73, and in load_full. The other eight report the stages, equal up to the
       bursts they cut on purpose (known issue 1). All 16,384 bursts of the accuracy runs on
       51f6499 equal in every stage
     - ``make test``
   * - Symbol rate offset of 0, ±20 and ±100 ppm, 2,538-symbol QPSK and 8PSK bursts at 6 dB and
       short 16APSK 4/5 bursts at 30 dB
     - every burst within ±20 ppm decodes
     - 30 of 30 decoded (6 at each offset), timing error at the end of a long burst up to 0.10
       samples at ±20 ppm and 0.32 samples at ±100 ppm, on 9230f93
     - ``make test TESTS=top_rate_offset``
   * - Symbol rate offsets held by LOOP 0xF7 (reset), 0xE7 and 0xD7, 192-byte bursts at the
       longest data length (QPSK 3,794, 8PSK 2,574, 16APSK 1,931 symbols), random timing,
       frequency and offset sign, fixed-point model
     - none set by the requirements
     - ±60, ±250 and ±200 ppm: no offset up to these adds more than 1% packet errors to zero
       offset, for any modulation, at 0.5 dB above its 1% point (−0.68, +0.02 and +2.53 dB at
       zero offset) or at 12 or 28 dB, 1,000 bursts a point. At the reset value, ±75 ppm fails 25 of
       1,000 16APSK bursts at 28 dB and 4 of 1,000 8PSK bursts at 12 dB, and ±100 ppm fails 172 8PSK
       and 737 16APSK bursts of 1,000 at 28 dB, while 0.5 dB above each 1% point ±100 ppm adds at
       most 1 failure. Every burst failed at 28 dB in these three cells ends not converged with its
       payload and CRC right, on one parity bit whose APP is exactly zero. On 8665dac, 19 minutes
       with 4 processes
     - ``make rates``
