=========================
Roanne-BDM design review
=========================

1. Method
=========

The architecture plan was reviewed against the requirements before design work began. Each finding
is a concrete case worked through the plan, with the fix taken into the design. A second reading
of the plan added cases D1 to D4. Cases E1 to E4 and F1 to F8 were found when the timing engine
and the preamble units were specified bit for bit and a fixed-point model was written from the
text, and T1 to T6 come from the review of the revised phase tracker. C1 and C2 were found by
reading the RTL of the error paths, P1 by a proof and Y1 by a synthesis. S1 to S5 come from the
review of the memory read rule, the state RAMs, the cell budgets and the shared testbench build. The column "Covered by" names the test or
run that covers the case and says whether it exists in this release.

2. Findings
===========

The findings, their severity, their fix and their coverage are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Sixteen carriers of back-to-back 256-bit 16APSK 2/3 bursts, aligned. With one code block
       per decoder and 32 contexts that each hold an 8,192-LLR region, the 16 jobs need about
       6,700 clocks per 5,600-clock period and the third burst on a carrier finds no context.
     - high
     - The decoder lanes form four groups that decode one, two or four blocks at once by Zc.
       There are 64 contexts, and symbol and LLR regions are allocated separately at first use.
     - Top-level test top_r1_apsk, 256 bursts on 16 carriers at 17 dB, and ``make load``,
       448 bursts at 12.8 dB. Neither has a late outcome (deepest job queue 2 and 7). Both fail
       on bursts that end not converged where the model decodes them (README known issues).
   * - R2
     - Sixteen QPSK 1/3 1,536-bit bursts end together. The plan counted 108 circulants instead of
       121, and with serial loads the last job ends past the 20,000-clock bound.
     - medium
     - The APP memory is double-buffered so that loads hide behind decoding, and the budget was
       redone from the true row weights.
     - Top-level test top_r2_qpsk, no late outcome and every outcome within 11,757 clocks of its
       burst end. It fails on one burst that ends not converged where the model decodes it
       (README known issues). The decoder testbench checks the clocks per iteration of every
       decode against the bound (147.8 against 162 for this case).
   * - R3
     - At 0.25 Msym/s, a watchdog armed at the end of the detection window fires up to 25,600
       clocks after an early burst, and one armed at detection kills a long burst while it still
       arrives.
     - high
     - The watchdog and the job deadline are armed at the detected burst end, with a bound of at
       most 19,500 clocks.
     - Context manager unit test (arming at the detected end). Top-level test top_slow_edges,
       0.25 Msym/s bursts 8 symbols early and late with the output held, committed within 1,339
       clocks of the true burst end.
   * - R4
     - A non-data-aided timing estimate at roll-off 0.25 and Es/N0 of −0.5 dB has about eight times
       the modified Cramér-Rao bound and can slip a whole symbol.
     - high
     - Data-aided maximum-likelihood timing on the unique word, after the frequency cascade.
     - Preamble estimator testbench, 1.28 and 1.58 times the bound for timing and phase.
   * - R5
     - An empty slot after a strong 16APSK burst with a one-symbol guard. Hypotheses that span the
       burst's tail pass the detection test about 80% of the time.
     - medium
     - Hypotheses that start before the previous burst's detected end are excluded (margin revised
       by D3).
     - Preamble detector testbench, no false detection in 2,388 empty windows after a strong
       burst. Top-level test top_back_to_back.
   * - R6
     - A silent carrier, or an entry for a disabled carrier, fills its carrier queue and stops the
       walk for every carrier. Entries never walked get no outcome.
     - high
     - Queued entries expire on slot missed or input stall, entries for disabled carriers are
       invalid, and at each pulse the walk finishes the old bank before the swap.
     - Scheduler and control plane unit tests. Top-level test top_silent_carrier, with a silent
       carrier, a disabled carrier and a skipped slot.
   * - R7
     - A watchdog kill in the clock of a decoded outcome, or during a payload on a stalled output.
       Two outcomes result, or a packet is cut off and merged with the next.
     - high
     - Single commit point, unit claims beat the watchdog, the framer claims before its first beat
       and kills carry the generation.
     - Context manager and framer unit tests, and the formal proof of the commit (one commit per
       context instance, claim beats watchdog, no kill after a framer commit). Top-level tests
       top_watchdog_race and top_watchdog_early_kill, with the watchdog bound swept across the
       decode time on an output that takes one beat in five, and top_decoder_faults, with kills
       placed inside a decoder load and inside a decoder output.
   * - R8
     - Without an end marker the walk reads the whole bank, so after reset 512 empty entries report
       errors and a shorter plan inherits an older tail.
     - high
     - Per-bank entry count, frozen by the swap.
     - Plan table, scheduler and control plane unit tests, and the top-level tests top_plan_swap
       and top_plan_lengths.
   * - R9
     - A reused LLR region keeps the previous burst's values in the partly transmitted last column,
       and the loader reads them as channel values.
     - high
     - The dematcher zero-fills to the end of the last column, and the decoder loads zero at and
       beyond the transmitted end.
     - Dematcher unit test with a region reused from a longer burst. Top-level test
       top_region_reuse, 16 short bursts in LLR regions last held by longer ones, decoded and
       matching the model, with the decoder input checked against the demapper output.
   * - D1
     - A carrier goes silent, or is disabled, after its context was allocated. The watchdog is
       never armed because no burst end is seen, so the slot gets no outcome and the context and
       regions are held for ever.
     - high
     - The stall timeout also applies to started contexts, and a disabled carrier counts as
       stalled. The context commits late (input stall), is killed and frees its regions.
     - Context manager and control plane unit tests. Top-level test top_input_gap, with carriers
       going silent before and after detection.
   * - D2
     - All carriers pause for the stall timeout plus 600 clocks. Every queued entry expires, the walk
       refills and expires the rest of the bank in about 500 clocks, and most reports overflow the
       status FIFO.
     - high
     - An entry expires for input stall only after its slot has begun, and the walk pauses while
       the outcome path cannot accept.
     - Scheduler unit test, with a gap that must not end entries not yet due. Top-level test
       top_input_gap, with a 3,000-clock gap on every carrier.
   * - D3
     - Back-to-back bursts with a one-symbol guard, the first one symbol late and the second on
       time. Excluding hypotheses up to one symbol past the first burst's end removes the second
       burst's true start.
     - high
     - Only hypotheses that start more than half a symbol before the previous detected end are
       excluded.
     - Preamble detector testbench, 48 back-to-back pairs found at their true starts. Top-level
       test top_back_to_back, with the first burst one symbol late and with the second one symbol
       early.
   * - D4
     - A partial first write to an LLR chunk reads and merges a word of the region's previous owner.
       A double-bit upset left there ends the new burst with a memory error, and every later burst
       in that region too.
     - medium
     - A burst's first write to a chunk writes zeros in the positions it does not cover without
       reading. Only chunks the burst has already written are read and merged.
     - Dematcher unit test with a double-bit error left in a free region.
   * - D5
     - The plan's LLR unit of 1/4 nat with saturation at ±31 saturates most channel LLRs above
       10 dB. A wrong-sign LLR at the limit on a degree-1 parity column then outweighs the largest
       message its one check can return, so the code block never reaches a zero syndrome although
       its information bits are right.
     - high
     - The demapper sends two LSB per nat, as the fixed-point model does. The information and
       parity LLRs keep the same saturation.
     - Top-level tests top_r2_qpsk and top_mixed, which lost such bursts, and the accuracy sweeps
       of make accuracy.
   * - D6
     - The SRAM macros take about 6.25 ns from clock to data out at the slow corner, which leaves
       under 4 ns of the 10.4 ns cycle. A SECDED decode, an event queue or arithmetic on a macro
       read in the clock it arrives does not fit.
     - high
     - A macro read is registered before any logic deeper than a few gates, and the latency of
       every memory read path counts that register. The phase tracker, the symbol buffer, the
       detector's window store and the decoder's lane group follow it since this release.
     - make synth-units, worst register-to-register slack of each unit at the slow corner.
   * - D7
     - The dematcher writes chunks in arrival order. A context that waits for an LLR region holds
       up the chunks of every other context, and when the contexts behind it hold every region
       the writes resume only after a watchdog kill.
     - high
     - Chunks of a context without a region wait in a park of eight entries, and chunks of
       contexts that hold a region pass them. Each context keeps its own write order. A context
       with more waiting chunks than the park holds still blocks, which the known issues list.
     - Dematcher unit test, with one context's grant withheld while three others complete.
   * - D8
     - Each memory with SECDED holds one event for the error log. A second event of the same
       source before the first is queued was dropped, so software could not tell that errors were
       missing.
     - medium
     - Every event that finds its source's hold or the log full is counted in MEM_LOST, which
       ERRLOG_CLEAR zeroes. The detector's window store and its new descriptor table SECDED are a
       sixth event source.
     - Unit tests of the LLR pool, the decoder and the symbol buffer with a stalled event queue.
       Top-level tests top_lost_events, top_detector_errors and top_counters.
   * - D9
     - A context that waits for its LLR region with more chunks than the dematcher's park of D7
       holds stops every other context's writes, and when those contexts hold every region the
       writes resume only after a watchdog kill.
     - high
     - With the region taken by the tracker (T5), no beat reaches the dematcher for a context
       without one. The dematcher takes the region from the grant broadcast, and its region
       requests, park and tail reordering are removed, so its chunks and tail fills pass in
       arrival order.
     - Dematcher unit test, with one context's grant withheld until the others of its phase
       have been checked and none of its beats sent before its grant. top_llr_regions on
       9c7db3e.
   * - E1
     - When the timing engine's chosen job needed a ring word in a clock where the ring served
       the detector, no job issued. With the detector asking for the ring in every clock, eight
       contexts got 0.747 symbols a clock.
     - medium
     - Ring words are read ahead into a store of four words per context, and a job issues only
       when its words are in the store, so issue never waits for the ring.
     - Timing unit test, eight bursts with the detector busy, 0.964 symbols a clock against a
       bound of 0.95.
   * - E2
     - The timing engine's gain stage missed 96 MHz by 0.23 ns, and its ring request left 7.24 ns
       after the clock against the 6.99 ns of the port budget. Registering the request or
       splitting the stage each added a clock to the eight-clock loop of a context.
     - high
     - The request leaves a register, and the gain takes a product stage and a rounding stage.
       The ring is off the job loop since E1, and a context's next job issues in the clock its
       state is written back and takes that state, so a context is still served every eight
       clocks.
     - Timing unit test (8.00 clocks a symbol for one context). syn/units.sh on rbd_timing at
       bc5b64f met the gain stage and the request port (register to output +2.88 ns) but found
       −1.34 ns from the write-back's length lookup into the fetch bounds and −0.68 ns from the
       estimate into the reach. Both were cut in later commits, which were not synthesized again.
   * - E3
     - Each timing engine job read the loop shifts from the LOOP register, so a write to LOOP
       during a burst took effect at a symbol set by traffic.
     - low
     - The shifts are latched per context when the estimate is accepted.
     - Not covered. No test writes LOOP during a burst.
   * - E4
     - With words read ahead, a ring error is found up to three words before the symbols that
       need them, and the symbols of the burst still in flight would be written after its claim.
     - low
     - A ring error marks the context killed, which drops those symbols at the queue's head.
     - Timing unit test, ring overrun case, which fails on any write after the claim.
   * - F1
     - The detection threshold took the larger of the idle floor and the last decoded burst's
       noise estimate when the window was dispatched. Both change with load (the floor with the
       clocks at which windows open and close, the estimate with when a decode finishes), so the
       same burst could pass alone and fail among 15 others, and no bit-exact model could follow.
     - high
     - The decoded burst's estimate is no longer used. The ingress restores the floor from a
       checkpoint 32 to 95 samples before the nominal start at each window request and holds it
       to 32 samples past the nominal end, so the window floor depends only on the carrier's
       samples and the window positions.
     - Ingress unit test, 285 window floors equal to the model of the preamble specification.
       Detector unit test for target 3. A burst that gets no context and a request more than
       33 samples late are outside the rule, which the known issues list.
   * - F2
     - The idle floor took samples from the clock a burst's detected end was passed, so the RRC
       tail of its last symbols and the early edge of a burst that arrived early entered the
       average.
     - medium
     - The hold of F1 covers the 8-symbol timing range and an 8-symbol RRC tail on each side.
       With dv/unit/ingress/floor_bias.py (1,000 slots, 132-symbol bursts, 24-symbol gaps, NOISE
       8) the floor read 5.3 % high at 0 dB and 43 % high at 10 dB before, and 0.7 % high at both
       after, with its rms spread down from 7.4 % and 32 % to 5.8 %.
     - floor_bias.py, run by hand. Detector unit test, false and missed detection no worse.
   * - F3
     - A descriptor refused for an uncorrectable segment sent no end, so the next window on its
       carrier could detect the refused burst's own tail. With the nominal end alone, 5 of 57
       empty windows after a refused late 10 dB burst still passed.
     - medium
     - The refused window is still loaded and searched from the start and length held apart
       from the descriptor table. Its end is the found start plus 2L, or the nominal end when
       nothing passes, and it claims memory error.
     - Detector unit test, the 57 windows after refused bursts counted as empty windows, none
       detected.
   * - F4
     - The exclusion after a burst used the carrier's last end as it stood when the next window
       was evaluated. Under load the estimator can lag, so the previous burst's end could be
       missing and its tail searched.
     - medium
     - A window is not dispatched while an earlier hit on its carrier has neither sent its end
       nor been killed.
     - Detector and estimator unit tests, with the estimator's claims followed by kills.
   * - F5
     - A kill in the clock in which the detector loaded its hit register passed the dead
       context's hit to the estimator, which then sent an estimate and an end for it.
     - low
     - A kill in the clock of the decision drops the result.
     - Detector unit test with kills at random clocks. No test aims a kill at that clock.
   * - F6
     - The frequency cascade runs on the samples at the detected half-symbol hypothesis before the
       timing is known. The unique word's intersymbol interference at a timing offset of τ
       symbols biased the estimate by about −3.3·10^−3·τ turns per symbol, −8.5·10^−4 at a
       quarter symbol. That is about 10 degrees per pilot stride, and the tracker, which starts
       its drift from this estimate, declared false slips on clean 40 dB bursts in the
       fixed-point model, where it was found.
     - high
     - The reported frequency adds 27 times the fine offset (Q5.10 samples) in Q0.24, which
       leaves under 3·10^−4 turns per symbol for τ within ±0.25 and offsets within ±5%. The tap derotation keeps the
       uncorrected value.
     - Estimator unit test, rms frequency error at 20 dB 9.0·10^−5 turns per symbol (from
       4.67·10^−4) and at −0.5 dB 2.09·10^−3 (from 2.18·10^−3).
   * - F7
     - The specification did not say whether 63·f of the tap derotation is reduced to 24 bits
       before or after its shift. The two readings differ by half a turn for offsets above about
       0.8 % of the symbol rate. Found when the fixed-point model was written from the text.
     - low
     - The text now gives the RTL's order: the product at full width, the shift, then the
       reduction modulo 2^24.
     - Estimates equal to the model, with the term of F6 on both sides, on every burst of
       top_qpsk_clean, top_qpsk_noisy, top_edge_offsets and top_rate_offset (45 bursts) and on
       the 1,595 estimates of the estimator unit test, compared by the model's author.
   * - F8
     - The decoder's normalization of 6 eighths with a floor takes the whole of a check message
       of 1 LSB and half of one of 2 LSB. On an ideal channel the fixed decoder then needs about
       0.1 dB more than the double twin at 16APSK 2/3 (211 against 40 frame errors in 4,000 at
       9.5 dB).
     - medium
     - Normalization of 7 eighths with the same floor, at the same widths (LLR unit 1/2 nat,
       LLR_W 6, Q_W 8, R_W 6): 42 errors at 16APSK and 10 against the double twin's 78 at QPSK
       1/3, -0.8 dB.
     - Width step of make accuracy (dv/tests/cases/accuracy.json, "widths").
   * - F9
     - After a reset in traffic, the first detector hit of some carriers carries a noise floor
       one step away from the fixed twin's (terminals 101 and 117 of top_reset_traffic, six
       terminals of top_output_stream). The floor behind the threshold then depends on the
       reset's timing and not only on the burst's own samples.
     - low
     - Open. The cause (the ingress checkpoint after reset, or the model's start of the floor)
       was not examined.
     - top_reset_traffic and top_output_stream report the difference and do not enforce the
       detector stage (README known issues).
   * - T1
     - A slip test that stops the smoothing at slips needs block k + 7 before block k is final,
       272 symbols ahead, but a symbol region holds 256, so the context stalls until the ring
       overruns.
     - high
     - Block k is set up when block k + 4 is measured. Each boundary up to it is judged with the
       blocks then present on its right, and only the test with four blocks on the right, or the
       burst's last set-up, declares a slip.
     - Unit test phase_tracker, no region-full stall at full rate. top_long_slips (the longest
       QPSK bursts at 12 dB with slips) on 99c4621, every slip count equal to the one sent. Not
       run on the final commit.
   * - T2
     - A margin for one false slip in 10,000 longest bursts, switched off above the half-angle
       threshold, turns the test off for 16APSK at 15 dB.
     - high
     - The margin is set for about 10^-5 false slips per boundary from the preamble's Es/N0
       class, the window sizes and the drift's error, and the test is off where a true slip
       would be found less than 99% of the time. See T6 for the short bursts and T9 for the
       value of Z_FALSE.
     - Tracker sweep program (dv/model/rbd_track_sweep.c) with Z_FALSE 5.0, slip-free bursts:
       QPSK at 6, 10 and 12 dB with 816 data symbols 1.8e-5, 6e-6 and 1.6e-5 per boundary (9, 3
       and 8 in 500,000), QPSK at 15 dB with 408 data symbols none in 480,000, 8PSK at 15 dB 1
       in 400,000, 16APSK at 20 dB with 3,794 data symbols 1 in 472,000. The tracker step of
       ``make accuracy`` was not run with Z_FALSE 5.0.
   * - T3
     - A running drift that includes the product across the boundary under test absorbs part of
       the slip.
     - medium
     - Each test corrects its step with a drift that leaves out the product across its own
       boundary, and the final drift sum leaves out declared slips.
     - Unit test phase_tracker, slips at boundaries 1, 2, 3, 5, 19, 37 and the last boundary of
       a three-block burst, each counted once.
   * - T4
     - A drift summed over every block measured so far depends on how far the writes run ahead
       of the emission, so the same burst gives different LLRs alone and among others.
     - high
     - Every set-up value follows from the block index, and jobs of one context run in block
       order. The demapper's estimate takes the preamble and the first five pilot blocks.
     - Unit test phase_tracker, nine bursts under four write patterns, every symbol equal.
       top_alone_crowded on 9c7db3e, every stage of the watched burst equal alone and among 15
       bursts that end within 16 clocks of it, and all 17 bursts equal to the model.
   * - T5
     - The dematcher took the LLR region at the first LLR, and the shared pipeline stalled behind
       the first context without one.
     - medium
     - The tracker asks for the LLR region when a context reaches its first data symbol and
       emits no data of that context until the grant. Other contexts pass it.
     - Unit test phase_tracker, grants held back for 3,000 clocks, no data symbol before its
       grant. top_llr_regions on 9c7db3e, regions exhausted behind a stalled output, all 52
       bursts equal to the model in every stage and no watchdog kill after a wait past a free
       region.
   * - T6
     - top_cycle_slip's 16APSK bursts hold seven blocks, with 30 degree slips at boundaries 3
       and 4 at 15 dB. With 5.1 degrees on one block phase, even a joint fit of phase, drift and
       step over all seven blocks leaves 5.9 degrees on the step, where 10^-5 false slips and 99%
       detection need 4.1. No margin meets both rates there.
     - medium
     - None in the rule. The test stays off at those boundaries, so the slip only widens the
       smoothing and is not reported. A margin low enough to find it gives several percent false
       slips per boundary, which every slips field would show. top_cycle_slip stays a known
       failure for those two bursts.
     - top_cycle_slip on 8e9cb15: QPSK and 8PSK slips reported once each, 16APSK 0 of 2, all six
       bursts decoded. Fixed-point model: 0 of 2,000 found at boundary 3 of 7 at 15 dB.
   * - T7
     - A true slip at boundary j of a burst is declared three times by the revised tracker's slip
       test. The final test of boundary j - 2 has a right window of four blocks of which two are
       past the slip, that of j - 1 has three, and the last set-up job also declares the
       boundaries after a slip found in it, because its left windows end only at earlier slips.
       QPSK at 15 dB with 408 data symbols and a 90 degree slip at boundary 6 gives slips at 4, 5
       and 6 in every burst.
     - high
     - In each set-up job the test with the largest excess over its margin is taken first, and
       each find bounds the windows of the others before they are tested again. The model gives one slip per burst with it.
     - Tracker model sweep (dv/model/rbd_track_sweep.c) and top_cycle_slip.
   * - T8
     - The tracker sent each segment as one run of up to 32 symbols of one context, and the
       dematcher accepts a beat of a context only three clocks after the previous one. The
       tracker was then held to about 0.35 symbols a clock at the top level, below the 0.5 of 16
       carriers at 3 Msym/s, and bursts ended late by ring overrun (top_r2_qpsk 6 of 16, and 32
       of 48 in a QPSK 1/3 accuracy run).
     - high
     - Four lanes hold runs of different contexts and send their symbols in turn, one a clock,
       so up to four contexts are interleaved. A context's next run waits while a lane holds
       the context, which keeps its symbols in order.
     - top_r2_qpsk, 16 of 16 decoded and equal to the model in every stage. Unit test
       phase_tracker, rates unchanged.
   * - T9
     - With Z_FALSE at the two-sided Gaussian value for 10^-5 (4.42), the model declared 3e-5 to
       1.2e-4 false slips per boundary on QPSK bursts between 6 and 15 dB, because only the
       largest of up to four steps in a job is found and V(d) leaves out the second-order noise
       of the product sum. top_region_reuse reported one false slip at 12 dB, equal to the
       model's.
     - medium
     - Z_FALSE is 5.0 in the RTL, the model and the specification. The QPSK slips of
       top_cycle_slip and top_long_slips are still found in every burst of the sweep, and the
       8PSK slips at 15 dB in 97% of them.
     - Tracker sweep program, figures in T2, and top_region_reuse.
   * - T10
     - The revised tracker misses 96 MHz before placement by 1.42 ns. The smoothing job's slot
       selects its descriptor, the descriptor's context selects the drift sum, and up to four
       products are added to it in the same clock (sd_x, sd_y). The Es/N0 class compare of the
       preamble power misses by 1.11 ns.
     - high
     - The drift sum is taken as the job's rotation starts, the four products are added one a
       clock, and each job's total is kept per slot, so the smoothing drift is the total less the
       found product. The class thresholds are scaled by the energy a clock before the compare.
       Every value is unchanged and the prior and class leave a clock later.
     - Unit tests phase_tracker and phase_tracker_crowd, every symbol and slip count equal to
       the model. syn/units.sh on afeb2c7 (603,187 cells, 7.84 mm²) before the change. The
       synthesis of the change did not finish within the session, so it is not shown to meet.
   * - T11
     - A context whose second pilot symbol of block 0 was written in the same clock as another
       context's start lost its pilot position advance, so no later pilot of its burst was
       measured. Its set-up and tail jobs never came, its symbols stopped after the preamble and
       block 0 (66 of 174 in top_r1_apsk), and the burst ended late by the watchdog with its
       symbol region held. Found by top_r1_apsk, top_long_slips and top_ring_overrun.
     - high
     - The pilot position advance and the start are separate updates, and the start overrides
       the advance only for its own context.
     - top_r1_apsk and top_long_slips pass with every stage equal to the model. The tracker unit
       test starts a context in the clock of another context's second pilot write of blocks 0
       and 2. With the former update order applied to a copy of the design, that test stops by
       its cycle watchdog.
   * - T12
     - The slip margin covers thermal noise and the drift's error, but not phase noise. Five
       top-level tests and load_full add a Wiener walk of 0.004 rad per sample (1.09e-3 rad² per pilot
       stride), which moves the one-sided window phases and, through the preamble's frequency,
       the drift prior. top_rate_offset reported 1 or 2 unsent slips in 6 of its 10 16APSK 4/5
       bursts at 30 dB, and top_mixed one in a QPSK burst, each equal to the fixed twin. With the
       walk, the tracker sweep gives 5.8e-5 to 3.4e-2 false slips per boundary between 12 and
       30 dB.
     - high
     - A phase noise term PN(nL, nR, d) is added to the squared margin, from Q_PN = 6.5e-4 rad²
       per stride and the walk's weights over both windows and the drift prior, in the RTL and
       the fixed twin (19d773b). With it the 8PSK
       test at 15 dB in 352-symbol bursts is on at 14% of boundaries, so the 8PSK slips of
       top_cycle_slip are no longer found.
     - Tracker sweep program with the walk and Q_PN 6.5e-4: 0 to 7.5e-6 false slips per
       boundary at QPSK from 12 to 30 dB, 8PSK from 15 to 30 dB and 16APSK from 20 to 30 dB,
       99.6% or more of true slips found where the test is on. Fixed twin on top_rate_offset's stimulus: no slip in its
       16APSK bursts. top_mixed and top_rate_offset pass in the CI run of 89c3b73, with every
       stage enforced.
   * - P1
     - Outcome claims arrive every clock for contexts that are freed, allocated again and claimed
       a few clocks later. Claims always won over an expired watchdog, so the expiry waited as
       long as the claims went on, past the commit bound the interface states. Found by the
       context manager's bounded liveness proof at eight contexts (expiry held 11 clocks).
     - medium
     - A claim that wins while a watchdog, stall or scheduler commit waits holds the claims back
       for one clock, except a claim for the expired context itself, which still beats its own
       watchdog. Expiries are taken in turn (round robin), and the turn moves on when the
       context in turn is committed by its expiry. The stated commit wait bound is 129 clocks
       at 64 contexts.
     - Context manager unit assertions proven (``make formal`` task unit). The eight-context
       progress check still fails at step 30, where a waiting expiry reaches an age of 24
       against the bound of watchdog + 2 x contexts + 1 = 24, so the bound is not shown (README
       known issues). Unit test context_mgr, top_watchdog_race, top_watchdog_early_kill pass.
   * - P2
     - With eight contexts and watchdog loads of 0 to 7 clocks, context 0 expires while the turn
       is at context 2. In every later clock a claim wins. A claim for another context holds
       the claims back, and in the held clock the claim for the context that was in turn goes
       ahead. These claims do not move the turn, so contexts 5, 7, 3 and 6 are committed by
       claims, expire again and come round ahead of context 0, which waits 16 clocks and
       reaches an age of 24 against the bound of 24. The wait has no bound while such claims
       continue. Moving the turn when the claimed context is the one in turn (the trial of P1)
       is not enough, because an expiry arriving in the held clock takes the turn and the held
       claim passes it without moving it. Found by the eight-context progress check.
     - medium
     - The held clock is kept for the expiry that was in turn when the claim passed. In the
       held clock the arbiter is offered only that context, and the turn moves whenever the
       expiry in turn is committed, by its watchdog or by its own claim (89fa2df). Every commit
       in the wait then moves the turn or is a claim followed by one that does. An expiry waits
       at most 2 x contexts clocks including its own commit, within the stated bound.
     - Fixed. ``make formal`` task progress8 fails at step 30 on the design before the fix.
       On a copy of that design with the two changes of the fix, the unit, commit, outcome,
       region and hold tasks are proven, and progress8 on a model without the region pool found no
       failure to step 32 of 40 before its time limit. On c3fcef5 itself progress8 found no
       failure to step 32 of 40 when the run was stopped at the deadline. The four-context
       bound was not decided (README known issues). Unit test context_mgr, top_watchdog_race and
       top_watchdog_early_kill pass on 89fa2df.
   * - C1
     - A plan entry with an uncorrectable word 0 was reported with the slot and carrier decoded
       from the bad word, and counted in that carrier's statistics. One with an uncorrectable
       word 2 named the terminal decoded from it. Neither report showed that a field was wrong.
     - medium
     - The plan table passes the bank with the stored words, and the scheduler flags each
       uncorrectable word. Fields of a flagged word are reported as zero, a plan ECC report
       gives the flags and the bank in word 2 and the status word gives the flags. The entry is
       not counted in the statistics when word 0 is flagged (interface specification, sections
       5.3, 10.2 and 11).
     - Unit tests plan_table (a double-bit error in each word of an entry, and in words 0 and 2
       together, with the bank and the log entry), scheduler (the same cases through the walk,
       with the flags and the fields), context_mgr and report (random plan ECC reports).
       Top-level test top_plan_words, which passes.
   * - C2
     - A decoder lane group that found two or more bad words in the reads of one clock logged
       one and dropped the others without counting them, so MEM_LOST read low.
     - low
     - Each lane group counts every bad word of the clock, logs the first and counts the rest
       in MEM_LOST. A source's lost count per clock is 8 bits wide, enough for 59 bad words
       in each of the four lane groups (interface specification, section 12.3).
     - Unit test ldpc_decoder, with 2 and 4 corrected APP words in one read on each lane group
       alone and on a job ganged across all four. Top-level test top_decoder_counts, which
       passes, with 2 and 4 bad words per read in single-group jobs and in each lane group of
       a job ganged across all four.
   * - Y1
     - syn/units.sh on rbd_timing at 0b40824 gave −0.39 ns register to register. The ring
       request arbiter's grant picked the context's word through a 64-way multiplexer, which was
       then incremented and limited by the reach, all in the grant clock, into every context's
       fetch threshold. The ring's ready input reached the same threshold at −0.05 ns.
     - high
     - A granted context steps its own word, and its threshold and reach flag are formed from
       that word a clock later through the registered grant. The context is left out of the
       choice until then, so it requests at most every third clock.
     - Timing unit test, 8.00 clocks a symbol for one context, 0.977 symbols a clock over eight
       contexts and 0.965 with the detector busy. syn/units.sh on c853be5:
       +0.45 ns register to register, +0.41 ns input to register.


3. Front end against its model
==============================

The fixed-point model of the noise floor, preamble detector, preamble estimator and timing engine
(dv/model/rbd_model_fe.c) was written from the specification alone. It was run on the samples of
top_qpsk_clean, top_qpsk_noisy, top_edge_offsets and top_rate_offset (45 bursts on 16 carriers),
and its window floors, detector hits, estimates and timing engine writes were compared with the
design's records of the same bursts (the stage dump and probe log of the top-level environment).
With the front-end changes F1 to F7 and E1 to E4 in the RTL, all of them are equal. The
estimator and timing engine unit tests compare every estimate and every write with the model
(1,595 estimates and 1,000 writes). Each difference found on the way, the side that was changed
and the run that covers it are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 28 24

   * - Id
     - Difference
     - Severity
     - Resolution
     - Covered by
   * - M1
     - The estimator's phase was specified as the carrier phase at the preamble centre. The
       unique word is removed by quarter turns, which leaves its common rotation of 1/8 turn,
       and the RTL subtracts it while the text did not say so. A model written from the text
       reported every phase 1/8 turn high.
     - low
     - Text changed. The preamble specification (section 4.7) now subtracts 1/8 turn from the
       angle of the centre tap. The RTL is unchanged.
     - The four top-level tests above, every estimate equal.
   * - M2
     - The specification gave the front end's algorithms but not their arithmetic (rounding of
       the differential products, tie-breaks of the pair search, both CORDICs, the frequency
       cascade, the Farrow powers, the gain and the loop filter). A model written from it was one
       LSB off in frequency, phase and start fraction and in most symbol writes.
     - medium
     - Text changed. The preamble specification (sections 2 to 4) and the timing engine section
       of the demodulator specification now give every width, rounding and order of operations.
       The RTL is unchanged.
     - The four top-level tests above, every detector hit, estimate and timing engine write
       equal.
   * - M3
     - Over the other top-level tests, run on the same front end with a different tracker, the
       timing engine writes of 32 bursts differed from the model's by their number alone. Each
       of these bursts was ended early, by an input stall in top_input_gap and by a ring overrun
       of that tracker in top_r2_qpsk, top_qpsk_long, top_long_slips and top_alone_crowded. Its
       writes were equal to the model's first writes, and the model always writes the whole
       burst. Detector hits and estimates were equal in every burst compared.
     - low
     - Neither side changed. The timing stage can be enforced only in tests whose bursts all
       run to their end, and the detector and estimate stages in every test.
     - Reported in the stage summary of every top-level test. Enforced in none of the further
       tests in this release (README known issues).


4. Memory read rule and state RAMs
==================================

The plan moved every macro read into a register beside the macro, moved per-context state into
state RAMs with SECDED, set cell budgets per unit and gave the top-level tests one build. The
findings of the review of that revision are given in the following table. The results are those
of this release's integration run (``make test``), unless another run is named.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A state read takes two wrapper clocks and a decode, and its update is written about five
       clocks after the read. Three contexts served in turn read a context again before its
       write lands, and when that read returns the write is no longer in flight, so the update
       is lost with no error.
     - high
     - Every write to a context issued after one of its reads was issued reaches that read. The
       state RAM (rbd_state_ram) forwards the writes issued up to the clock before its response,
       and a unit's pipeline forwards the later ones.
     - Unit test state_ram (two widths, about 30,000 reads each, writes forwarded into reads in
       flight, single and double errors): passes. Timing unit test with one context back to back
       and one, two, three and eight in turn, tracker unit test with one to three contexts served
       a symbol a clock, demapper unit test with one context back to back and two and three in
       turn: all pass.
   * - S2
     - The tracker's block set-up reads a context's state, takes many clocks and writes the
       whole word back over the emission pointer and phase that emission moved meanwhile. A new
       context's first word meeting an update write-back in the timing engine fails the same way.
     - high
     - One writer per state word, every write through that word's pipeline, the first included.
       The tracker's measurement and set-up state and its emission state are separate RAMs, each
       unit reading the other's. The timing engine's first word takes an issue slot of its own.
     - Tracker unit test with emission a segment behind the set-up, and timing unit test with
       estimates accepted in another context's write-back clock and in the context's own last
       write-back clock: both pass.
   * - S3
     - The framer claims a context as decoded and the report's read of the context's entry fields
       is uncorrectable. The claim has won, so memory error cannot apply, and the status word
       carries a wrong slot, so that slot gets no outcome.
     - medium
     - The fields that name an outcome stay in flops in the context manager. A word read after
       the commit is logged and flagged in the status word, and the outcome stands.
     - Not reached in this release: the report unit and the context manager keep their state in
       flops, so no state RAM is read after a commit. No test.
   * - S4
     - With the iteration budget exhausted, each job's cap depends on when the front end queued
       it, which a transaction-level twin does not know, so the decoder stage and outcome differ
       on correct RTL. Load-caused late outcomes differ the same way.
     - medium
     - The model computes caps from the enqueue times and superframe pulses seen at the job
       queue's ports, and a load-caused late outcome is a cut whose reason is checked.
     - Not built in this release. The stage comparison of the top-level tests covers the front
       end up to the LLRs and slip counts, which top_iteration_budget enforces for every burst.
       Its decoder outcomes are checked by the test's own bounds, not by caps from the model.
   * - S5
     - The unit budgets summed to more than rbd_top's, and a reduced configuration does not shrink
       the tracker, detector, estimator, timing engine or demapper, so those units could not be
       laid out within a session.
     - low
     - Budgets made to add up to rbd_top's 1,850,000 cells. A unit over 100,000 cells is laid
       out by its submodules, or at a reduced configuration only where the struct scales it.
     - ``make synth-units`` and ``make pnr-report`` were not run on this release's RTL (README
       known issues).

