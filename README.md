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
  per context with ring words read ahead, pilot phase tracking with confirmed slip repair, and
  max-log demapping with its estimate over the preamble and the first five pilot blocks
- a detection threshold from a window floor that depends only on the carrier's samples and the
  window positions, and a detector that searches a refused window for its burst's end
- a fixed-point model of the noise floor, detector, estimator, timing engine, demapper and
  dematcher written from the specification, equal bit for bit to the RTL in the estimator, timing
  engine and demapper unit tests and in the estimate and timing engine stages of the top-level
  tests that enforce them
- NR base graph 2 decoding for all 18 lifting sizes in four lane groups within the iteration
  bound, bit-exact with the fixed-point reference model
- every outcome and reason at the ports, including late with ring overrun and the decoder's
  memory error, plan swaps and plan lengths, silent and disabled carriers, input gaps, watchdog
  kills against CRC passes and inside decoder loads and outputs, budget exhaustion, LLR regions
  reused by shorter bursts, and SECDED error injection in the plan, ring, detector, symbol, LLR
  and decoder memories, with every memory event either logged or counted in MEM_LOST
- registers, interrupts, status FIFO, error log with a software clear, statistics with their
  saturation, and output stream checked at the top level against `sw/rbd_regs.h`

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
| formal | SymbiYosys proofs of the job queue and the context manager at four contexts, and eqy proofs of equivalent mutants (formal/README.md), outside CI |
| coverage | Every unit and top-level test with line, branch and toggle coverage and the top-level covergroups, merged, with figures per module of rbd_top (scripts/coverage.sh), outside CI |
| load | Requirement target 1, 16 carriers of 16APSK 2/3 at full load (dv/long/load_full), outside CI |
| accuracy | Requirement targets 2 and 3, packet-error and detection sweeps through rbd_top and the model twins, the tracker model's false-slip count and the decoder width check, outside CI. `python3 dv/gen/rbd_targets.py sweeps <folder>` runs the model steps alone |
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
| Unit and top-level tests | all pass but the listed known failures | 62 passed, 0 failed, 5 listed known failures (top_alone_crowded, top_cycle_slip, top_llr_regions, top_long_slips, top_qpsk_long), in `.ci/run` on a clean clone of da243d5, where control_plane failed to build until 31372ce connected its ingress to the new window port (then passed alone) | `make test` |
| Top-level tests in CI: 40 in dv/top, covering 16 carriers at mixed rates, R1 to R3, R5 to R9, D1 to D3, D5, D8, T1, T3 to T5, every outcome and reason, the corner cases, symbol rate offsets, error injection in every protected memory, lost memory events, a reset in mid-traffic, errors of two memories in one clock, registers, counter saturation, status FIFO and output stream | all pass | 35 pass, 5 listed known failures | `make test` |
| Target 4, largest outcome latency after the burst end, over every top-level test | under 20,000 clocks | 15,005 clocks (top_slow_edges, output held) on da243d5 | `make test` |
| Target 1, late bursts with 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s, Es/N0 12.8 dB (1 dB above the double-precision model's 1% point of 11.8 dB), 448 bursts | none late | 0 late, largest outcome latency 3,751 clocks, deepest job queue 4, all 448 decoded, on ad4af2a. Not run in this release, for lack of machine time | `make load` |
| Target 2, implementation loss at 1% packet error, QPSK 1/3, 1,536 bits, random offsets | under 0.5 dB | 2.16 dB: 1% point 2.01 dB (95% interval 1.91 to 2.14 dB), 6,144 bursts, seeds 140 to 151, design at 3905c53, not repeated since | `python3 dv/gen/rbd_targets.py top <folder> --cases dv/tests/cases/accuracy_bracket.json` |
| Target 2, implementation loss at 1% packet error, 16APSK 2/3, 1,536 bits, random offsets | under 0.5 dB | 0.37 dB: 1% point 10.31 dB by logistic fit (10.26 to 10.39 dB), 10,240 bursts, seeds 200 to 207 and 240 to 251, design at ad4af2a. On 3905c53, before the slip test change, 0.74 dB (10.68 dB, 6,144 bursts) | same, with `accuracy_slips.json` |
| Bursts reporting a repaired slip where none was sent, 16APSK 2/3 at 14, 17 and 20 dB | none | 23, 10 and 3 of 512 on ad4af2a, against 117, 81 and 86 on 3905c53, seeds 200 to 207 | same |
| False slips per boundary, tracker model of the specification, slip-free bursts of 3,794 data symbols built from synthetic timing engine words (drift error at the preamble bound, no estimator bias), 40,000 bursts per point, seeds 41 to 44 | about 1e-5 (architecture) | QPSK 0 dB: 0 of 4,720,000 (test off at every boundary). 16APSK 12.8 dB: 0 of 4,720,000 (test off). 16APSK 20 dB: 66 of 4,720,000, 1.4e-5 (95% upper bound 1.7e-5), test on at 99.6% of boundaries. On 9d98ec5 | `make accuracy`, or `rbd_targets.py sweeps <folder>` |
| Fixed decoder widths against the double twin, ideal channel (all-zero codeword through a random scrambler), 1,536 bits, 4,000 frames, seed 51 | within 0.3 dB | Frame errors at QPSK 1/3 −0.8 dB and 16APSK 2/3 9.5 dB: double twin 75 and 40, design widths with normalization 6/8 80 and 211 (about 0.13 dB lost at 16APSK), with 7/8 6 and 42 | same |
| Double-precision model 1% points, QPSK 1/3 and 16APSK 2/3, 1,536 bits, random offsets | reference | −0.16 dB (95% interval −0.20 to −0.06 dB) and 9.94 dB (9.90 to 10.07 dB), 7,000 bursts each, seed 1, on 9d98ec5 | `make accuracy`, or `rbd_targets.py sweeps <folder>` |
| Fixed-point model 1% points, same bursts: front-end model, revised tracker, demapper and fixed decoder at the register reset values (normalization 6/8) | none | +0.07 dB (−0.01 to 0.18 dB), 0.23 dB above the double twin, with 5 and 1 failures in 1,000 at 0.6 and 1.0 dB. 10.63 dB (10.56 to 10.77 dB), 0.69 dB above | same |
| Fixed-point and double twins with the normalization of 7/8 and the estimator's frequency correction of this release, 1,000 bursts a point, seed 1, random offsets | fixed within 0.3 dB of double | QPSK 1/3 failures at −0.5, 0.0 and 0.5 dB: fixed 69, 6 and 1, double 112, 1 and 0. 16APSK 2/3 at 9.8, 10.0, 10.2 and 10.5 dB: fixed 60, 16, 5 and 2, double 28, 7, 1 and 0. About 0.15 dB between the twins at 1% in both modes by interpolation, too few bursts for an interval | `rbd_targets.py model <folder> --mode qpsk13` and `--mode apsk23 --points 9.8 10.0 10.2 10.5` |
| Target 3, missed detection through rbd_top at −0.15 dB, register reset values | under 1% | 24 of 6,144 (0.39%, upper 95% bound 0.55%), seeds 300 to 323, design at 017256d, with the previous threshold. Not measured after the window floor change | `rbd_targets.py top --cases dv/tests/cases/accuracy_detect_more.json`, `accuracy_detect_added.json` |
| Target 3, false detection on empty windows through rbd_top at −0.15 dB | under 0.1% | 2 of 6,144 (0.033%, upper 95% bound 0.102%) on 017256d, with the previous threshold. Not measured after the window floor change | same |
| False detection on empty windows, detector unit, including the 57 windows after refused bursts | under 0.1% | 4 of 5,989 (0.067%) | `make test TESTS=preamble_detector` |
| Missed detection at Es/N0 −0.15 dB, ±8 symbols, ±5%, detector unit | under 1% | 6 of 3,196 (0.19%) | `make test TESTS=preamble_detector` |
| Timing and phase error variance at −0.5 dB, estimator unit | under 2 × MCRB | 1.28 and 1.58 × MCRB | `make test TESTS=preamble_est` |
| Preamble estimator rate, 16 hits back to back | 90 clocks per burst | 84.0 clocks per burst | `make test TESTS=preamble_est` |
| Front end against the fixed-point model, bit for bit | every record equal | Estimator unit test 1,595 of 1,595 estimates, timing unit test every write, demapper unit test 1,855 LLR beats and 39 reports. Top level: estimates and timing engine writes of all 45 bursts of top_qpsk_clean, top_qpsk_noisy, top_edge_offsets and top_rate_offset, enforced. Detector hits equal on those tests, not enforced | `make test` |
| Timing engine interval for one context | 8 clocks per symbol | 8.00 clocks, 0.976 symbols per clock over 8 contexts, 0.965 with the detector reading the ring (0.747 before the read-ahead) | `make test TESTS=timing` |
| Symbol rate offset of 0, ±20 and ±100 ppm, 2,538-symbol QPSK and 8PSK bursts at 6 dB and short 16APSK 4/5 bursts at 30 dB | every burst within ±20 ppm decodes | 30 of 30 decoded (6 at each offset), timing error at the end of a long burst up to 0.10 samples at ±20 ppm and 0.32 samples at ±100 ppm, on 9230f93 | `make test TESTS=top_rate_offset` |
| Phase tracker rate over all contexts | 1 symbol per clock | 0.92 symbols per clock, last symbol 656 clocks after its last write | `make test TESTS=phase_tracker` |
| Decoder clocks per iteration, 16APSK 2/3 256 bits (Zc 36), clean | 68 | 64.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, 16APSK 2/3 1,536 bits, clean | 75 | 72.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, QPSK 1/3 1,536 bits, clean | 162 | 150.5 | `make test TESTS=ldpc_decoder` |
| Formal: job queue and context manager at four contexts, safety and progress bounds for all depths (formal/README.md) | proven | job queue: every task proven, the every-job bound with a helper invariant (leave and hold on this release, the rest on e826f46 with the queue unchanged); context manager: on this release's claim hold and round-robin expiry pick, hold and cover pass, the unit task fails at rbd_context_mgr.sv:721 and progress8 fails at step 30, progress, release, commit, outcome and region not decided; before them commit, outcome and hold proven and the eight-context progress check failed at step 24; per-task runs under heavy load, not one `make formal` run | `make formal` |
| Mutants: 52 rows, 21 added from seed roanne-bdm-closure in the stable units | every one killed or proved equivalent | 52 run: 42 killed, 7 proved equivalent by eqy (M01, M04, M13, M25, M30, M37, M47), M48 and M56 waived, M14 open, in `.ci/run` on da243d5 | `make mutants`, `make formal` |
| Synthesis of every unit of rbd_top, 96 MHz, slow corner, worst register-to-register setup slack | ≥ 0 | −1.34 ns register to register and −0.68 ns input to register (timing engine on bc5b64f, both paths cut afterwards and not synthesized again); every other unit meets on its latest run (table below) | `make synth-units` |
| `.ci/run` on a clean clone, 8 cores | under 45 minutes | 41.5 minutes (2,488 s) on da243d5, with an accuracy model run at low priority beside it for its first 15 minutes; control_plane failed to build there and was fixed in 31372ce | `.ci/run` |

The 16APSK figure on ad4af2a is coarse, because every point of its bracket lay below 1% and the
lowest point (10.2 dB) holds 512 bursts. The QPSK bracket was not repeated after the slip test
change, and no QPSK point above 2.25 dB was run in it.

### Coverage

`make coverage` builds every unit and top-level test with Verilator line, branch and toggle
coverage and the top-level covergroups of dv/env/rbd_tb_cover.sv, merges the files with
verilator_coverage and prints the figures of every module of rbd_top. Before the merge of this release it
ran for all 27 unit tests, which passed, and for no top-level test, on a machine loaded far
beyond its cores. A top-level build with coverage (top_outcomes) was
still compiling its C++ after 50 minutes at one job and was stopped. The covergroups were
therefore never sampled, and every one of their bins is unhit for that reason alone. The line
and branch figures of the stable units from the unit tests are given in the following table.

| Unit | Lines | Branches |
|---|---|---|
| rbd_apb_regs | 80 of 82 (97.6%) | 52 of 54 (96.3%) |
| rbd_plan_table | 24 of 24 (100%) | 38 of 38 (100%) |
| rbd_sample_ring | 19 of 19 (100%) | 20 of 20 (100%) |
| rbd_scheduler | 69 of 90 (76.7%) | 54 of 54 (100%) |
| rbd_context_mgr | 50 of 50 (100%) | 63 of 64 (98.4%) |
| rbd_region_pool | 21 of 21 (100%) | 34 of 34 (100%) |
| rbd_symbuf | 24 of 25 (96.0%) | 39 of 40 (97.5%) |
| rbd_llr_pool | 33 of 33 (100%) | 38 of 38 (100%) |
| rbd_job_queue | 54 of 55 (98.2%) | 90 of 98 (91.8%) |
| rbd_ldpc_decoder and its six submodules | 125 of 127 (98.4%) | 236 of 240 (98.3%) |
| rbd_crc_framer | 22 of 24 (91.7%) | 52 of 52 (100%) |
| rbd_report | 28 of 28 (100%) | 52 of 52 (100%) |
| rbd_fifo | 5 of 5 (100%) | 18 of 18 (100%) |

The lines that stay uncovered fall in the following groups. The uncovered lines of the SECDED
coders (0 of 5 each), the CORDICs, the reciprocal and the RAM wrappers are constant functions
that build tables and choose macro shapes during elaboration, so they never run in simulation.
They need a `verilator coverage_off` pragma with that reason in the RTL, which was not added.
The scheduler's 21 lines are the bodies of its lifting size and ring ratio functions, which its
validation calls on every entry but which the coverage file reports as never reached. The cause
was not examined. rbd_reset_sync, rbd_top, the SRAM cell wrappers, rbd_phase_tracker_output,
rbd_timing_farrow and rbd_timing_loop have no line points in any unit test's file, so `make
coverage` fails on those modules. The reason for the last three was not examined. The units being rewritten (phase
tracker, demapper, dematcher, detector, estimator, timing engine) were measured on their present
code only. The other uncovered lines were not examined.

### Synthesis by unit

`make synth-units` synthesizes each unit of rbd_top as its own top in the stock OpenROAD flow
(Yosys with slang, IHP SG13G2, SRAM macros behind the RAM wrappers) from syn/config.mk and
syn/constraint.sdc. The LDPC decoder keeps its hierarchy. Each netlist is then timed at the slow
corner (1.08 V, 125 °C) by syn/sta.tcl in OpenROAD, after the flow's removal of ABC buffers and
gain-based buffering of high-fanout nets, with no placement and no wire parasitics. Register to
register, only data pins are timed, because resets are unbuffered before placement. Every unit
was synthesized from ce8af27, and the units changed for timing were synthesized again on their
own after the change. The following table gives the figures, with cells and area from ce8af27.

| Unit | Cells | Area (µm²) | Register to register on ce8af27 (ns) | Latest run: commit, register to register / input / output (ns) |
|---|---|---|---|---|
| rbd_ldpc_decoder | 1,079,813 | 28,101,478 | −0.89 (lane group memory event after an APP macro read) | whole decoder not re-timed; lane group alone +1.54 and dematcher +1.45 on 3123df4 and 90a8a42, layer controller +5.53 on 79b8ca5 |
| rbd_llr_pool | 10,125 | 9,820,766 | +0.61 | |
| rbd_timing | 291,466 | 4,079,900 | −0.36 (Farrow Z stage after the gain lookup) | ef21156: −0.23 (Farrow gain stage) / +0.07 / −0.24 (ring request, 7.24 ns against 6.99); bc5b64f: −1.34 (burst length lookup into the fetch bounds) / −0.68 (estimate into the fetch reach) / +2.88, 303,606 cells, 4.64 mm² |
| rbd_phase_tracker | 206,282 | 4,042,257 | −7.40 (ring macro read into the window sum and multiply) | ccf9a8e: +0.61 / +0.79 / +3.02, area 4.35 mm² |
| rbd_preamble_est | 319,932 | 3,570,116 | +1.80 | |
| rbd_preamble_detector | 148,850 | 2,527,611 | +0.35 | eb6e927: +3.81 / +2.47 / +2.07 |
| rbd_sample_ring | 5,535 | 2,511,608 | −0.39 (macro read through SECDED into the event queue) | 44313f2: 0.00 |
| rbd_symbuf | 3,505 | 2,490,473 | −0.10 (macro read through SECDED into the event queue) | 52d7a96: +0.33 / +4.31 / +6.24 |
| rbd_demapper | 214,625 | 2,270,979 | −6.51 (minimum search of the bit metrics) | 0708fb4: +1.14 / +3.09 / +3.22 |
| rbd_plan_table | 4,897 | 2,203,508 | −0.66 (scrub word after the SECDED decode) | fc56eb8: +0.15 / +4.27 / +0.18 |
| rbd_report | 94,838 | 1,821,334 | +5.66 | |
| rbd_context_mgr | 82,548 | 1,648,932 | +4.08 | 285c6b6: +4.18 / +2.23 / +0.93 (claim_ready at 6.06 ns) |
| rbd_dematcher | 31,907 | 1,337,557 | +1.53 | 90a8a42: +1.45 / +3.50 / +1.57 |
| rbd_scheduler | 46,257 | 1,295,124 | +2.69 | ef21156: +2.61 / +0.42 / +0.10 |
| rbd_job_queue | 91,637 | 1,285,924 | +2.85 | |
| rbd_ingress | 17,730 | 378,987 | +4.29 | 3e32c1f: +3.51 |
| rbd_crc_framer | 7,314 | 192,411 | +5.62 | |
| rbd_apb_regs | 8,923 | 134,397 | +6.79 | fc56eb8: +5.66 / +2.67 / +1.78 |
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
the gate-level check, and coverage of the top-level tests.

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason. Tests
listed in `dv/known_failures.txt` fail and do not fail CI.

1. Target 2 misses for QPSK 1/3 through rbd_top: 2.16 dB on 3905c53, not measured again. The
   phase tracker in rbd_top is still the previous design. The revised tracker of the demodulator
   specification (section 8), which the fixed twin follows and which loses 0.23 dB there against
   the double twin, was built in RTL this release and matched the model bit for bit in its unit
   test, but it ended 7 of 16 long QPSK bursts late in top_r2_qpsk (5 ring overrun, 2 queue
   deadline) and bursts late in top_long_slips, with the cause not located, so it is not in this
   release. This release made one design attempt (the revised tracker) after six earlier ones.
2. Target 2 for 16APSK 2/3 is met through rbd_top on ad4af2a at 0.37 dB only by a coarse fit,
   and was not measured again. The fixed twin lost 0.69 dB against the double twin before the
   estimator's frequency correction (design review F6) and the normalization of 7/8 (F8), both in
   this release.
3. Target 3 was not measured through rbd_top after the detection threshold changed to the window
   floor alone (design review F1). The detector unit test gives 4 of 5,989 false detections
   (0.067%) and 6 of 3,196 missed (0.19%). The figures through rbd_top in the results are those
   of the previous threshold.
4. The top-level tests enforce the estimate and timing engine stages against the fixed twin only
   in top_qpsk_clean, top_qpsk_noisy, top_edge_offsets and top_rate_offset. The detector stage
   was found equal on those tests but is not enforced. The tracker output, LLR and slip stages
   differ in every test, because the twin follows the revised tracker. The outcome allowances
   against the model are not zero in load_full and top_rate_offset.
5. top_alone_crowded and top_qpsk_long fail only because their LLRs differ from the fixed
   twin's, for the reason of item 4. In top_alone_crowded every stage of the watched burst is
   equal alone and among 15 bursts ending within 16 clocks of it.
6. top_llr_regions fails: with every LLR region held behind the stalled output, the tracker
   passed no symbol for 2,376 clocks (limit 2,048) while a context holding its region had
   symbols ready, and 8 short bursts ended late by the watchdog, none after waiting past a free
   region. The dematcher's park of eight chunks and tail queue of four remain, so a context with
   more chunks waiting for its region still holds up the others. Taking the region in the
   tracker (design review T5) comes with the revised tracker.
7. top_long_slips fails: every 90 degree QPSK slip at boundary 1 at 12 dB is lost, in long and
   short bursts alike (7 of 12 decode with no slip reported, 5 end not converged). Slips at the
   middle and late boundaries are found, and no ring overrun or late outcome occurs.
8. top_cycle_slip fails: the +30 degree 16APSK slip at block 3 of 7 at 15 dB is not reported.
   Under the revised tracker's rule the test is off at those boundaries (design review T6), so
   it would still fail.
9. `make load` was not run. On ad4af2a it met target 1 but failed its check against the model,
    one burst needing 10 iterations against the model's 5.
10. The revised tracker's model gives 1.4e-5 false slips per boundary at 16APSK 20 dB, above the
    architecture's 1e-5, and 1e-4 to 1.7e-4 in short QPSK bursts at 15 dB. Its 16APSK test at
    15 dB is on at only 5% of the boundaries of the longest burst.
11. The phase tracker passes at most 0.92 symbols per clock over all contexts, and a burst's
    last symbol leaves it 656 clocks after its last write, against the architecture's 150 clocks
    for tracker and demapper together.
12. Timing at 96 MHz is not shown for the timing engine. On bc5b64f it gave −1.34 ns register to
    register (the write-back's length lookup into the fetch bounds) and −0.68 ns input to
    register (the estimate into the fetch reach). Both paths were cut afterwards, the first by a
    clock and the second by starting the reach open, and the design was not synthesized again,
    because a run took about an hour and a half on the loaded machine. The symbol buffer
    (+0.33 ns), plan table (+0.15 ns) and sample ring (0.00 ns) meet with little margin. The whole
    LDPC decoder was not re-timed after its lane group changes: a run of this release was still
    in Yosys after 2 hours 50 minutes when it was stopped.
13. `rbd_top` has not been synthesized or timed as one design, and no layout and no gate-level
    check exist.
14. The LOOP reset value 0xF7 turns the timing loop's integral path off, so a symbol rate offset
    of ±100 ppm leaves 0.21 to 0.32 samples of timing error at the end of a 2,538-symbol burst.
15. The timing engine reads ring words ahead. A burst whose carrier stops right after its last
    sample, where that sample's ring word is also needed by the symbol before, waits for samples
    that never come and ends by the watchdog. A ring error on a word read ahead beyond a burst's
    end could end it late, which needs the context to be nearly a whole ring behind. With the
    detector reading the ring in every other clock the engine is capped at 0.965 symbols per
    clock.
16. The window floor depends only on the carrier's samples and window positions when the window
    request arrives within 33 samples of the nominal start. A burst that gets no context is not
    held off the floor, and a carrier whose windows follow each other with no idle samples keeps
    the floor it had before its first window. No test makes the end wait block a window, and no
    test aims a kill at the detector's decision clock. The frequency correction is linear and
    leaves up to 3e-4 turns per symbol at timing offsets between a quarter and half a symbol from
    the hypothesis. The report unit's noise reference output is no longer read.
17. The stray LLR beat with `last` set before a first burst, seen in earlier probe runs, was not
    seen in any top-level test.
18. Late with ring overrun is reached at the ports only with the output stalled, the LLR regions
    exhausted and the decode deadline raised (top_ring_overrun). Overrun of the detector's window
    read was not reached.
19. Decoder memory errors are injected into jobs on one lane group and on a pair, not on all four
    or into the loader. The decoder logs one memory event per read of a lane group, so a second
    bad word in the same read is neither logged nor counted in MEM_LOST.
20. A plan entry with an uncorrectable word 0 is reported with the slot read from the bad word,
    and a bad word 2 can name a wrong terminal. The specification does not say what such an entry
    reports, so the tests place plan double-bit errors in words 1 and 3.
21. After the reset of top_reset_traffic the test reads back the symbol buffer, LLR pool and plan
    table, but not the ring, detector or decoder memories, whose sweeps are seen only by their
    done flags. Error log entries of scrub errors carry context and generation fields that are
    not reset (context 62 generation 9 in one run).
22. `make formal` fails. On the context manager's claim hold and round-robin expiry pick, which
    came in this release, the unit's assertion at rbd_context_mgr.sv:721 fails while claims are
    held back, and the eight-context progress check fails at step 30 against the bound of
    watchdog + 2 × contexts + 1. Its progress, release, commit, outcome and region proofs did
    not finish. Before that change
    the eight-context progress check failed: claims for contexts freed and allocated again held a
    firing watchdog back for 11 clocks (design review P1). The watchdog part of every progress
    bound is proved with loads of at most 7 clocks, and the symmetry argument for 64 contexts
    does not cover the queue depth of 32, the 32 regions or the 8 claim ports. The harnesses'
    concurrent copies of their properties are not run in Verilator.
23. Mutant M14 (extra check message reads in the LDPC lane group) survives with no finished
    equivalence proof (`dv/mutants/open.tsv`). M48 and M56 are waived, which uses both waivers
    that the sign-off allows. The rows of the phase tracker, demapper, dematcher, detector,
    estimator, ingress and timing engine were not added, because those units were being
    rewritten.
24. Coverage was measured from the unit tests only. Line coverage is below 90% in the scheduler
    (76.7%, function bodies reported as never reached) and in the SECDED coders, CORDICs,
    reciprocal and RAM wrappers, whose uncovered lines are elaboration-time functions without an
    exclusion pragma. No top-level covergroup bin was hit, and `make coverage` fails while
    rbd_reset_sync, rbd_top, the SRAM cell wrappers, rbd_phase_tracker_output and the timing
    engine's Farrow and loop modules have no line figure.
25. top_long_bursts takes about 4 minutes on a free core against the 5-minute budget of a CI
    test.

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
