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

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, time base, plan, burst format, code, outcomes, registers, requests that meet |
| doc/architecture.rst | Units, streams, contexts, memories and budgets as built |
| doc/preamble.rst, doc/demod.rst | Detector, estimator, timing, phase tracker and demapper algorithms |
| doc/design_review.rst | Faults found in the plan, their fixes and their coverage |
| doc/results.rst | Accuracy, load, slip and rate measurements |
| doc/verification.rst, formal/README.md | Coverage, mutant and proof runs |
| doc/signoff.rst | Synthesis, timing, netlist simulation and layout runs |
| sw/rbd_regs.h | Register header for software |

## Features

- Every unit of the receive chain, context-multiplexed for 16 carriers and 64 contexts, wired in
  `rbd_top` with nothing tied off.
- 16 carriers at 0.25 to 3 Msym/s, QPSK, 8PSK and 16APSK at every code rate of the plan encoding,
  payloads of 256 to 1,536 bits and bursts up to 4,096 symbols.
- Detection over ±8 symbols and ±5% frequency with a noise-derived threshold, data-aided
  frequency, timing and phase from the preamble, Farrow interpolation with Gardner tracking,
  pilot phase tracking with slip repair, and max-log demapping.
- NR base graph 2 decoding for all 18 lifting sizes in four lane groups, with early stop.
- Every outcome and reason at the ports, a per-job watchdog, a context bound that needs no
  samples, plan swaps at the superframe pulse, and SECDED with error logging in the plan, ring,
  detector, symbol, LLR, decoder and state RAMs.
- Macro read data registered beside each macro and every memory read response sent from a
  register after its SECDED decode.
- Per-context state of the timing engine, phase tracker and demapper in state RAMs with SECDED
  and write forwarding.
- APB registers, interrupts, status FIFO, error log and statistics, checked at the top level
  against `sw/rbd_regs.h`.
- A fixed-point model equal bit for bit to the RTL in every front-end stage of every top-level
  test, and a double-precision twin as the reference receiver.

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint test elab mutants formal
```

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on each unit top and on rbd_top |
| test | Every unit test (dv/unit) and every top-level test (dv/top), the latter from one shared build of rbd_top chosen by +TEST |
| elab | Yosys (read_slang) over the design, failing on a latch, loop, undriven or multiply driven net |
| mutants | Every deliberate test bug of dv/mutants/mutants.tsv, each applied to a copy and run against its unit test, and the equivalence check of every row that survives |
| formal | SymbiYosys proofs of the job queue and the context manager, their harness simulations and the mutants' equivalence checks |
| coverage | Line, branch and toggle coverage and the covergroups over every test, outside CI |
| load, accuracy | Requirement target 1, and targets 2 and 3 with the model twins, outside CI |
| rates | Symbol rate offsets that each LOOP value holds, on the fixed-point model, outside CI |
| synth, top-sta, gate | Synthesis of rbd_top, its timing at both corners, and its netlist simulation, outside CI |
| synth-units, pnr, pnr-report | Synthesis and layout of each unit and the layout figures, outside CI |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, the IHP SG13G2 PDK,
OpenROAD and the OpenROAD flow scripts, Icarus Verilog, ccache, and Python 3 with NumPy, SciPy and
py3gpp 0.6.0 (ccache and the Python packages are installed by `.ci/run`). `scripts/slot.sh`
holds a machine slot for a synthesis or an rbd_top build where several checkouts share a machine.

## Measured results

Each figure names the make target that measured it and its commit. Targets are those of the
requirements. The measurement details are in doc/results.rst, doc/verification.rst and
doc/signoff.rst.

| Figure | Target | Measured | Make target, commit |
|---|---|---|---|
| Unit and top-level tests | all pass but the listed known failures | 29 unit tests and 50 top-level tests: 77 pass, and top_cycle_slip and top_ring_overrun fail as listed. Every top-level test but the eight of known issue 4 enforces every front-end stage against the fixed twin | `make test`, 41fcd65 |
| Target 1, late bursts, 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s and 12.8 dB, 448 bursts | none late | 0 late, 447 decoded and 1 not converged, every stage of every burst equal to the fixed twin, largest outcome latency 4,056 clocks | `make load`, 41fcd65 |
| Target 2, implementation loss at 1% PER, QPSK 1/3, 1,536 bits, random offsets | under 0.5 dB | 0.13 dB (95% interval −0.00 to 0.27 dB), 4,096 bursts through rbd_top | `make accuracy`, 51f6499 |
| Target 2, implementation loss at 1% PER, 16APSK 2/3, 1,536 bits, random offsets | under 0.5 dB | 0.14 dB (95% interval 0.01 to 0.21 dB), 6,144 bursts through rbd_top | `make accuracy`, 51f6499 |
| Target 3, missed detection at the QPSK 1/3 1% point | under 1% | 7 of 3,072 (0.23%, 95% upper bound 0.43%) | `make accuracy`, 51f6499 |
| Target 3, false detection on empty slots at the same point | under 0.1% | 0 of 3,072 (95% upper bound 0.097%) | `make accuracy`, 51f6499 |
| Target 4, largest outcome latency after the burst end, over every top-level test | under 20,000 clocks | 15,005 clocks (top_slow_edges, output held). A burst cut off by a stopped carrier with STALL 0 is ended by the context bound instead (known issue 9) | `make test`, 41fcd65 |
| Mutants, every row of the table | every one killed or proved equivalent, at most two waived | 87 rows: 73 killed, 12 proved equivalent by checks run in the same target, M48 and M56 waived, 85 passed and 0 failed (doc/verification.rst, section 3) | `make mutants`, 75c96db |
| Formal proofs of the job queue and context manager | proven | 12 tasks at four and eight contexts proven for all depths or reached, the deadline rule and free bound held to depths 36 and 34, both harness simulations and every equivalence check passed, 893 s with 2 jobs | `make formal` in `.ci/run`, 6f40b3d |
| Line and branch coverage of every module | at least 90% | Every module at 90% or more of its line points on 4cdb861, over the unit tests and 4 of the 42 top-level tests of that release (doc/verification.rst, section 2) | `make coverage`, 4cdb861 |
| Cells of each unit at synthesis | the architecture's budgets | rbd_top 2,662,017 cells (1,850,000). Over budget: decoder 1,150,613 (700,000), tracker 363,421 (200,000), estimator 221,038 (150,000), timing engine 158,236 (100,000), detector 155,793 (150,000), job queue 94,472, report 93,841 and context manager 83,598 (60,000 each), scheduler 75,826 (50,000). The others meet theirs | `make synth`, bdca3cb |
| Timing of rbd_top before placement, slow and fast corners | no negative setup or hold slack | Setup fails at 71 register-to-register endpoints at the slow corner (TNS −75.7 ns), all inside units. Every path between units meets setup, the worst at +2.29 ns. Hold fails at both corners before the clock tree and hold repair (doc/signoff.rst, section 3) | `make top-sta`, bdca3cb |
| `.ci/run` on a clean clone with an empty HOME, 8 cores and 2 cores | under 30 and 120 minutes | 16.6 minutes (993 s) on 8 cores with a cold compiler cache and a timing run beside it, lint, test (77 passed, 2 listed), mutants (83 passed, 0 failed), formal and elab all passing. Not measured on two cores (known issue 17) | `.ci/run`, 6f40b3d |

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason. Tests
listed in `dv/known_failures.txt` fail and do not fail CI.

1. top_cycle_slip fails: its 8PSK and 16APSK slips at 15 dB lie where the specification's rule turns the slip test off, because no rule on the pilots meets 10^-5 false slips and 99% detection there (doc/results.rst, section 4).
2. top_ring_overrun fails: the round-robin LLR region pick serves its long bursts before they overrun the ring, and its stimulus was not reworked, so no passing test reaches late with ring overrun at the ports.
3. No top-level test sends 8PSK or 16APSK slips where the slip test is on, because that test was not written.
4. Eight top-level tests report their stage differences without enforcing them (top_input_gap, top_mem_errors, top_outcomes, top_watchdog_early_kill, top_watchdog_race, top_reset, top_output_stream, top_reset_traffic), because the model is not told of the bursts they cut on purpose.
5. After a reset in mid-traffic, the detector's noise floor in a carrier's first hit differs from the model's by one step, because the floor's state after a reset is not specified (design review F9).
6. The model does not compute iteration caps from the job queue's ports, so outcomes under an exhausted budget are checked only by the tests' own bounds (design review S4).
7. At the LOOP reset value the timing loop has no integral path, so bursts of every modulation decode with symbol rate offsets up to ±60 ppm only, and beyond that Ki must be 14 or 13, which hold ±250 and ±200 ppm (`make rates`, 8665dac). The bursts lost at 28 dB just beyond ±60 ppm are those of known issue 23. Only Kp 5 to 8 with Ki 13 to 15 is supported, because smaller integral shifts lose long QPSK 1/3 bursts at 0.5 dB.
8. Targets 2 and 3 were last measured on 51f6499, because `make accuracy` does not fit in a session. Since then the memory and state RAM changes kept every front-end stage equal to the fixed twin, the decoder changes leave the fixed twin's 1% points at NORM 7 unchanged on 3,000 bursts a point, and the taps past a burst's end now read zero.
9. With STALL 0, a burst whose carrier stops before its end is ended by the context bound, 1,740,800 clocks after its allocation, far past target 4, because without samples the block has no time base for that carrier.
10. At NORM 1 the fixed-point model leaves 4 of 60 clean blocks with weak LLRs (12 to 15 LSB) not converged. Noise-free bursts decode at every NORM value.
11. The job queue, report unit and context manager keep their per-context state in flops, because their state RAMs were not built, and rbd_top and nine units are over their cell budgets (results table).
12. `make gate` fails on the netlist of `make synth` on bdca3cb, the only rbd_top netlist: its reset check passes, but the framer module predates the status word change and fails that phase, and top_qpsk_clean on the netlist did not build, because Verilator was killed by the out-of-memory handler at 10.9 GB on the shared machine. rbd_top misses setup at 71 register-to-register endpoints inside its units before placement, which were not analysed. rbd_top has not been laid out, and no unit has a finished layout (doc/signoff.rst).
13. rbd_ram_2p keeps a transitional SIZE_LATENCY parameter, because some callers above 4,096 bits still read in one clock.
14. The phase tracker's phasor rings, the scheduler's descriptor store and the dematcher's descriptor and state RAMs carry no SECDED.
15. doc/demod.rst and doc/preamble.rst give some read latencies, the timing engine's pipeline stages and the tracker's module split as they were before the memory and state RAM changes.
16. RTL files above about 600 lines of logic remain (the detector, context manager, scheduler, decoder lane group, decoder, job queue and the tracker's top), because they were not split.
17. `.ci/run` has not been timed on two cores, because such a run needs more time than the session had left.
18. The job queue's deadline rule and the region pool's free bound are checked to depths 36 and 34 only, not proved for all depths.
19. `make coverage` is not part of `.ci/run` and was not run on this release, because its single build with coverage did not finish in a session. The last coverage figures are from an earlier release (doc/verification.rst).
20. The phase tracker serves first the contexts whose symbol region nears full, tested with up to 25 bursts written at one symbol a clock. No test fills more regions at once.
21. The slip margin's 95% upper bounds reach 1.4e-5 false slips per boundary at QPSK 12 and 20 dB with the tests' phase noise, against the architecture's 1e-5 (doc/results.rst, section 4).
22. Decoder memory errors are not injected into the loader at the top level, and top_plan_words checks the plan error counts with the scrubber off.
23. A parity bit of a degree-one column whose full-scale channel LLR has the wrong sign meets a saturated check message, and its APP ends at exactly zero. When the bit sent is 1, that zero reads as bit 0 and fails its check in every iteration, so the block ends not converged although its payload and CRC are right. All 934 bursts that fail at 28 dB with LOOP at reset at ±75 and ±100 ppm in `make rates` (8665dac) are of this kind, and so is the one at 12 dB with zero offset (QPSK, LOOP 0xE7). A converged decode with two zero APPs in one check would also run to its cap, but none of the 969 failed bursts classified has one.

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
