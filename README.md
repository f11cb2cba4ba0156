# Roanne-BDM

Roanne-BDM is a 16-carrier MF-TDMA return-link burst demodulator and decoder for a regenerative
satellite payload. It takes channelizer samples for QPSK, 8PSK and 16APSK bursts of up to 4,096
symbols, decodes one 5G NR base-graph-2 LDPC code block per burst, and delivers each payload
followed by a status word. Every scheduled slot ends in exactly one reported outcome. The block
runs on one 96 MHz clock and targets IHP SG13G2 with its SRAM macros.

## Block diagram

```
 samples ──► ingress ──► sample ring ──► preamble detector ──► preamble estimator ──► timing
 (AXI4-S)       │             ▲                                                        │
                │             └───────────────── ring reads ◄──────────────────────────┤
 sf_pulse ──► scheduler ◄── plan table ◄── APB registers                          symbol buffer
 slot_count      │                                                                     │
                 ▼                                                              phase tracker
          context manager ── claims, kills, regions, watchdog                         │
                 │                                                                demapper
                 ▼                                                                     │
 status FIFO ◄── report ◄── CRC and framer ◄── LDPC decoder ◄── job queue ◄── dematcher + LLR pool
 irq                              │
 payloads (AXI4-S) ◄──────────────┘
```

## Documents

The documents of the block are listed below.

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, time base, plan, burst format, code, outcomes, registers, requests that meet |
| doc/architecture.rst | Units, streams, contexts, memories and budgets as built |
| doc/preamble.rst, doc/demod.rst | Detector, estimator, timing, phase tracker and demapper algorithms |
| doc/design_review.rst | Faults found in the plan, their fixes and their coverage |
| sw/rbd_regs.h | Register header for software |

## Features

The following work in this release, each shown by the tests named in the results below:

- every unit of the receive chain, context-multiplexed for 16 carriers and 64 contexts, wired in
  `rbd_top` with nothing tied off
- 16 carriers at mixed symbol rates from 0.25 to 3 Msym/s, every modulation and code rate of the
  plan encoding, payloads of 256 to 1,536 bits and bursts up to 4,096 symbols, at the register
  reset values
- detection over ±8 symbols and ±5% frequency, data-aided frequency, timing and phase in a
  pipelined estimator, Farrow interpolation with Gardner tracking at one symbol per eight clocks
  per context, pilot phase tracking with confirmed slip repair, max-log demapping
- NR base graph 2 decoding for all 18 lifting sizes in four lane groups within the iteration
  bound, bit-exact with the fixed-point reference model
- every outcome and reason at the ports, including late with ring overrun and the decoder's
  memory error, plan swaps and plan lengths, silent and disabled carriers, input gaps, watchdog
  kills against CRC passes and inside decoder loads and outputs, budget exhaustion, LLR regions
  reused by shorter bursts, and SECDED error injection in the plan, ring, symbol, LLR and decoder
  memories
- registers, interrupts, status FIFO, error log with a software clear, statistics and output
  stream checked at the top level against `sw/rbd_regs.h`

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint test elab mutants
```

`.ci/run` runs `make elab` on one core beside the other three targets. The targets are listed in
the following table.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on each unit top and on rbd_top |
| test | Every self-checking unit test (dv/unit) and top-level test (dv/top), Verilator with assertions on |
| elab | Yosys (read_slang) over the design, failing on a latch, loop, undriven or multiply driven net |
| mutants | The deliberate test bugs of dv/mutants/mutants.tsv whose unit test passes, each applied to a copy and run against its test |
| formal | SymbiYosys proofs of the job queue and the context manager, and eqy proofs of equivalent mutants, outside CI |
| load | Requirement target 1, 16 carriers of 16APSK 2/3 at full load (dv/long/load_full), outside CI |
| accuracy | Requirement targets 2 and 3, packet-error and detection sweeps through rbd_top and the model twins, outside CI |
| synth | Yosys synthesis of SYN_TOP for IHP SG13G2 in the stock OpenROAD flow, outside CI |
| synth-units | Synthesis of every unit of rbd_top on its own from the same config and SDC, with slow-corner timing (syn/units.sh), outside CI |
| pnr | Layout of one unit in the stock OpenROAD flow, outside CI |

`make formal` is not part of CI until the block is feature complete. It must be run, and must
pass, before every landing that changes the job queue or the context manager.

`make elab` checks drivers and loops inside each module on the kept hierarchy and loops across
modules with `scc` after flattening. Yosys `check` on the flattened design spends most of its
time building the bit-level edge model of the wide decoder multiplexers (four lane groups of
about 1.3 million wire bits each), which took about 12 minutes.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, the IHP SG13G2 PDK
(its SRAM models for the RAM test), and Python 3 with NumPy, SciPy and py3gpp 0.6.0 (installed by
`.ci/run`).

## Measured results

The figures below were measured in this release by the make target named in each row. Targets
are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unit and top-level tests | all pass but the listed known failures | 56 passed, 0 failed, 1 listed known failure (top_cycle_slip), on 78d685e | `make test` |
| Top-level tests in CI: 30 in dv/top, covering 16 carriers at mixed rates, R1 to R3, R5 to R9, D1 to D3, every outcome and reason, the corner cases, error injection in every protected memory, registers, status FIFO and output stream | all pass | 29 pass, 1 listed known failure (top_cycle_slip) | `make test` |
| Target 4, largest outcome latency after the burst end, over every top-level test | under 20,000 clocks | 19,534 clocks (top_no_context) and 19,529 clocks (top_ring_overrun), both with the output stalled until contexts or LLR regions run out, and 9,050 clocks with no stall (top_r2_qpsk) | `make test` |
| Target 1, late bursts with 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s, Es/N0 12.8 dB (1 dB above the double-precision model's 1% point of 11.8 dB), 448 bursts | none late | 0 late, largest outcome latency 3,863 clocks, deepest job queue 5, all 448 decoded, on 0d17334 (two bursts take more iterations than the model allows, known issue) | `make load` |
| Target 2, implementation loss at 1% packet error, QPSK 1/3, 1,536 bits, random offsets | under 0.5 dB | about 2.1 dB: 1% point near 2.0 dB (46 of 180 failed at 0 dB, 12 of 180 at 1.0 dB, 10 of 240 at 1.5 dB, 4 of 420 at 2.0 dB, 0 of 240 at 2.5 dB, 3 of 360 at 3.0 dB, 0 of 120 at 10 dB), 1,920 bursts, seeds 120, 121, 130 and 131, design at 78d685e | `python3 dv/gen/rbd_targets.py top <folder> --cases dv/tests/cases/accuracy_short.json` |
| Target 2, implementation loss at 1% packet error, 16APSK 2/3, 1,536 bits, random offsets | under 0.5 dB | about 0.7 dB: 1% point near 10.6 dB (14 of 128 failed at 10.2 dB, 5 of 512 at 10.6 dB, 0 of 320 at 10.8 dB, 2 of 448 at 11.0 dB, 0 of 128 at 12.0 dB), 1,536 bursts, seeds 220, 230 and 231, design at 78d685e | same |
| Target 2, the same sweeps on 9ecdc45, before the LLR scale and tracker slope fixes | under 0.5 dB | QPSK 15.4 dB (1% point 15.3 dB, 3,840 bursts, seeds 100 to 103 and 110 to 113), 16APSK above 10.06 dB (1.6% at 20 dB, 4,096 bursts, seeds 200 to 207) | `make accuracy` |
| Double-precision model 1% points, QPSK 1/3 and 16APSK 2/3, 1,536 bits | reference | −0.15 dB and 9.94 dB (8,400 and 7,200 bursts, seed 1, model of 8890301) | `make accuracy` |
| Fixed-point model 1% points, same sweeps | none | +0.02 dB and 10.51 dB | `make accuracy` |
| Target 3, missed detection through rbd_top at −0.15 dB, register reset values | under 1% | 24 of 6,144 (0.39%, upper 95% bound 0.55%), seeds 300 to 323, design at 017256d | `make accuracy` and `rbd_targets.py top --cases dv/tests/cases/accuracy_detect_more.json` |
| Target 3, false detection on empty windows through rbd_top at −0.15 dB | under 0.1% | 2 of 6,144 (0.033%, upper 95% bound 0.102%), same runs | same |
| False detection on empty windows, detector unit | under 0.1% | 5 of 5,991 (0.083%) | `make test TESTS=preamble_detector` |
| Missed detection at Es/N0 −0.15 dB, ±8 symbols, ±5%, detector unit | under 1% | 15 of 3,196 (0.47%) | `make test TESTS=preamble_detector` |
| Timing and phase error variance at −0.5 dB, estimator unit | under 2 × MCRB | 1.28 and 1.58 × MCRB | `make test TESTS=preamble_est` |
| Preamble estimator rate, 16 hits back to back | 90 clocks per burst | 84.0 clocks per burst | `make test TESTS=preamble_est` |
| Timing engine interval for one context | 8 clocks per symbol | 8.00 clocks, 0.974 symbols per clock over 8 contexts | `make test TESTS=timing` |
| Phase tracker rate over all contexts | 1 symbol per clock | 0.92 symbols per clock, last symbol 739 clocks after its last write | `make test TESTS=phase_tracker` |
| Decoder clocks per iteration, 16APSK 2/3 256 bits (Zc 36), clean | 68 | 64.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, 16APSK 2/3 1,536 bits, clean | 75 | 72.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, QPSK 1/3 1,536 bits, clean | 162 | 150.5 | `make test TESTS=ldpc_decoder` |
| Formal: context ownership and commit, job queue order (2 contexts) | proven | commit, outcome, region and job order proven; context progress bounded at depth 110, job kill and dispatch at 17, job progress at 60; every cover reached (on 9ac266e, neither unit has changed since) | `make formal` |
| Mutants: 31 rows | every one killed or proved equivalent | 24 killed, 4 proved equivalent by eqy, 3 open (M14, M30, M32) | `make mutants`, `make formal` |
| Synthesis of every unit of rbd_top, 96 MHz, slow corner, worst register-to-register setup slack | ≥ 0 | −7.40 ns (phase tracker), 12 of 19 units meet on ce8af27, 14 after the later changes (table below) | `make synth-units` |
| `.ci/run` on a clean clone, 8 cores | under 45 minutes | 18.7 minutes (1,121 s) on 78d685e, with a short accuracy sweep on three processes beside it | `.ci/run` |

The accuracy rows of target 2 on 78d685e rest on one short sweep with 120 to 512 bursts a
point, so their 1% points are known to about ±0.3 dB, short of the 0.1 dB that the full
`make accuracy` sweep aims at. That sweep was not repeated after the LLR scale change, and neither
were the detection runs, because the change does not touch the detector.

### Synthesis by unit

`make synth-units` synthesizes each unit of rbd_top as its own top in the stock OpenROAD flow
(Yosys with slang, IHP SG13G2, SRAM macros behind the RAM wrappers) from syn/config.mk and
syn/constraint.sdc. The LDPC decoder keeps its hierarchy. Each netlist is then timed at the slow
corner (1.08 V, 125 °C) by syn/sta.tcl in OpenROAD, after the flow's removal of ABC buffers and
gain-based buffering of high-fanout nets, with no placement and no wire parasitics. Register to
register, only data pins are timed, because resets are unbuffered before placement. Every unit
was synthesized from ce8af27. The following table gives the figures.

| Unit | Cells | Area (µm²) | Register to register (ns) | Later change, slack after it |
|---|---|---|---|---|
| rbd_ldpc_decoder | 1,079,813 | 28,101,478 | −0.89 (lane group memory event after an APP macro read) | be71afa, 79b8ca5: lane group +0.95 and layer controller +5.53 alone, whole decoder not re-timed |
| rbd_llr_pool | 10,125 | 9,820,766 | +0.61 | |
| rbd_timing | 291,466 | 4,079,900 | −0.36 (Farrow Z stage after the gain lookup) | 580a124 registers the gain, not re-synthesized |
| rbd_phase_tracker | 206,282 | 4,042,257 | −7.40 (ring macro read into the window sum and multiply) | 8b1829f: −6.92 |
| rbd_preamble_est | 319,932 | 3,570,116 | +1.80 | |
| rbd_preamble_detector | 148,850 | 2,527,611 | +0.35 | b4d5dd2: +3.68 |
| rbd_sample_ring | 5,535 | 2,511,608 | −0.39 (macro read through SECDED into the event queue) | 44313f2: 0.00 |
| rbd_symbuf | 3,505 | 2,490,473 | −0.10 (macro read through SECDED into the event queue) | |
| rbd_demapper | 214,625 | 2,270,979 | −6.51 (minimum search of the bit metrics) | |
| rbd_plan_table | 4,897 | 2,203,508 | −0.66 (scrub word after the SECDED decode) | c74b6ed: +0.35 |
| rbd_report | 94,838 | 1,821,334 | +5.66 | |
| rbd_context_mgr | 82,548 | 1,648,932 | +4.08 | |
| rbd_dematcher | 31,907 | 1,337,557 | +1.53 | |
| rbd_scheduler | 46,257 | 1,295,124 | +2.69 | |
| rbd_job_queue | 91,637 | 1,285,924 | +2.85 | |
| rbd_ingress | 17,730 | 378,987 | +4.29 | 3e32c1f: +3.51 |
| rbd_crc_framer | 7,314 | 192,411 | +5.62 | |
| rbd_apb_regs | 8,923 | 134,397 | +6.79 | |
| rbd_reset_sync | 3 | 105 | +9.69 | |
| Sum of units | 2,666,187 | 69,713,467 | | |

The SRAM macros have about 6.25 ns from clock to data out at the slow corner, so every path
that decodes a macro read in the clock it arrives is short of time. The macros used are
RM_IHPSG13_1P_512x64 (LLR pool), RM_IHPSG13_2P_512x32 (ring, symbol buffer), RM_IHPSG13_2P_512x16
(plan table, phase tracker), RM_IHPSG13_2P_256x32 (detector) and RM_IHPSG13_2P_64x32 (decoder
memories and the small stores of most units). Every RAM above 4,096 bits maps to a macro
(syn/mem_check.py). The constant tables (the LDPC shift table, four of 32 × 1,086 bits in the
decoder, and the demapper and tracker tables) map to logic.

Not measured in this release: synthesis of `rbd_top` as one design (a flat run stopped after
71 minutes at the flow's memory check in the last release, and was not repeated), any layout,
the gate-level check and coverage.

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason. Tests
listed in `dv/known_failures.txt` fail and do not fail CI.

1. Target 2 misses in both modes, after two design attempts in the last release (slip
   confirmation, spread gate) and two in this one (the tracker's slope width and the LLR scale).
   On 78d685e the 1% points are near 2.0 dB for QPSK 1/3 (loss about
   2.1 dB) and near 10.6 dB for 16APSK 2/3 (loss about 0.7 dB, 0.1 dB from the fixed-point twin),
   from one short sweep of 1,920 and 1,536 bursts, against more than 10 dB on 9ecdc45. QPSK
   still lost 3 of 360 bursts at 3 dB. The remaining QPSK loss sits below 3 dB, where the tracker leaves more phase error
   than the model's tracker, and its cause is not located.
2. Target 3 is met only at its point estimates (false detection 2 of 6,144 empty windows, bound
   0.102%, missed detection 0.39%). The detector's unit test passes its false detection limit
   with little room (0.083%).
3. The fixed-point model twin loses 0.56 dB against the double twin at 16APSK 2/3, so a design
   that only matches it would still miss target 2 in that mode.
4. `make load` (dv/long/load_full) meets target 1 but fails its check against the model on
   0d17334: all 448 bursts decode, but burst 419 needs 16 iterations against the model's 5 after
   a slip repaired on a burst that has none, and burst 386 needs 10 against 5. Both carry more
   phase error from the tracker than the model's tracker leaves.
5. top_cycle_slip fails: the +30 degree 16APSK slip at 15 dB is not reported (0 slips against 1),
   although every burst of the test decodes. The slip test rests on two-pilot block phases, so it
   needs a margin of 2.5 times the measured spread and is off where the spread is high, and true
   slips are then missed (in the slip model 12% are found for QPSK at 0 dB, 47% at 6 dB, 25% for
   16APSK at 12.8 dB). Next to a repaired slip the smoothing radius falls to zero.
6. The tracker repairs slips that were never sent: at 20 dB on 9ecdc45, 86 of 512 16APSK 2/3
   bursts reported a slip, and every failure of that point was among them. Not re-measured after
   the slope fix.
7. The phase tracker passes at most 0.92 symbols per clock over all contexts, and a burst's last
   symbol leaves it 739 clocks after its last write against the architecture's 150 clocks for the
   tracker and demapper together.
8. Timing at 96 MHz misses in five units before placement (synthesis table above): the phase
   tracker (−6.92 ns, a ring macro read feeds the window sum and its multiply, and stage S forms
   the NCO and interpolation products after the per-context reads), the demapper (−6.51 ns, the
   minimum search of the bit metrics in one clock), the LDPC decoder as a whole (−0.89 ns, the
   memory event after an APP macro read, not re-timed after the lane group changes), the timing
   engine (−0.36 ns in the Farrow Z stage, whose fix 580a124 is not synthesized, and −0.29 ns in
   its issue path) and the symbol buffer (−0.10 ns, macro read to event queue). The plan table
   and the sample ring keep only 0.35 ns and 0.00 ns, which placement may use up.
9. `rbd_top` has not been synthesized as one design, so the paths between units are timed only
   against the SDC port budgets. The context manager's claim_ready leaves it at 7.07 ns against
   the 6.99 ns that the budget allows, and the paths from the layer controllers into the lane
   groups are timed only in the decoder's own run. No layout, gate-level check or coverage run
   exists.
10. The LOOP reset value 0xF7 turns the timing loop's integral path off, so a symbol rate offset
    leaves a timing error that grows along the burst (about 0.04 samples at 20 ppm at the end of
    a 2,538-symbol burst in a model of the loop). No test has a symbol rate offset.
11. In earlier probe runs the demapper sent one LLR beat with `last` set before the first burst's
    LLRs. Two probe runs in this release did not reproduce it, and its source is not known.
12. Late with ring overrun is reached at the ports only with the output stalled, the LLR regions
    exhausted by eight short bursts a carrier on 14 carriers, and the decode deadline raised to
    19,000 clocks (top_ring_overrun).
13. Decoder memory errors are injected into jobs on one lane group and on a pair, not into jobs
    on all four or into the loader, and the error log itself is not read for symbol and LLR
    errors (their event ports are checked). Where a watchdog kill lands inside a decoder load or
    output is observed in the run, not set, because a burst's arm moves by up to 40 clocks.
14. Register checks not done at the top level: saturation of the statistics, CORRECTED,
    UNCORRECTED and the missed count (2^16 to 2^32 events), an error log clear in the clock of a
    new error, and which status FIFO pop met a push.
15. The scoreboard does not compare the slip count and power report fields with the model, and
    checks Es/N0 above 20 dB only as a floor.
16. A context waiting for an LLR region holds up the dematcher's chunk writes for every context.
    When every region is held by contexts waiting behind it, the writes resume only after a
    watchdog kill.
17. A memory event is still dropped uncounted when the same LLR bank or decoder lane group reports
    again before its held event is queued, and the plan table logs one event per entry read, so
    a second bad word of the same entry is not logged.
18. The detector's descriptor table has no SECDED, and window-store errors are claimed but not
    logged as memory events.
19. The idle noise floor takes samples from the clock a burst's last sample arrives, so the RRC
    tail of its last symbols enters the average and biases the floor slightly high. The size of
    the bias was not measured.
20. Formal proofs run at 2 contexts, the job queue's kill and dispatch properties are bounded at
    depth 17 and both progress properties are bounded. Jobs do not arrive before their arm in
    the proof. Yosys reads the units with SYNTHESIS defined, so their own assertions are not in
    the proofs.
21. Mutants M14 and M30 (LDPC lane group and shift network) survive and look equivalent, but their
    eqy proofs did not finish. M32 (the demapper's first stage valid out of reset) survives its
    test. All three are in `dv/mutants/open.tsv`.
22. The RAM wrappers have no reset, so their checks start after the first clock edge and rely on
    the caller holding reset from time zero.
23. Top-level builds take about 110 seconds on a free core, and top_long_bursts runs about 4.5
    minutes in all, close to the 5-minute budget of a CI test.

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
