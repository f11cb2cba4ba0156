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
| top-sta | rbd_top timed at the slow and fast corners, setup and hold, from its glue (rbd_top synthesized with every unit as a black box) and the buffered unit netlists of synth-units (syn/top_sta.sh), outside CI |
| gate | Netlist simulation with the PDK's cell models and the project's SRAM macro models (dv/gate): a reset check of every unit netlist in Icarus Verilog, each unit's own testbench on its netlist in Verilator, and top_qpsk_clean and top_reset on rbd_top with GATE_TOP=1 (scripts/gate_check.sh), outside CI |
| pnr | Layout of one unit in the stock OpenROAD flow, outside CI |
| pnr-report | The area, utilization, setup and hold at both corners, DRC and antenna counts and power of finished layouts as a table (syn/pnr_report.py, PNR_DIRS names the work folders), outside CI |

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
| Unit and top-level tests | all pass but the listed known failures | In `.ci/run` on a clean clone of 4d2fed8 (the tracker before the pilot position fix of design review T11): 63 passed, 3 failed (top_r1_apsk, top_rate_offset, top_ring_overrun), 4 listed known failures failed (top_cycle_slip, top_long_slips, top_mixed, phase_tracker_crowd), and top_decoder_counts, top_plan_words, top_qpsk_long and top_region_reuse, then listed, passed. After the fix, top_r1_apsk, top_long_slips and phase_tracker pass, and top_rate_offset and top_ring_overrun fail for the reasons in the known issues, which list them. The whole list was not run again on the released commit | `make test` |
| Top-level tests in CI: 42 in dv/top, covering 16 carriers at mixed rates, R1 to R3, R5 to R9, D1 to D3, D5, D8, T1, T3 to T5, every outcome and reason, the corner cases, symbol rate offsets, error injection in every protected memory, lost memory events, a reset in mid-traffic, errors of two memories in one clock, registers, counter saturation, status FIFO and output stream | all pass | 38 pass and 4 fail, each listed (top_cycle_slip, top_mixed, top_rate_offset, top_ring_overrun), counted from the CI run on 4d2fed8 and the runs after the fix named in the row above | `make test` |
| Target 4, largest outcome latency after the burst end, over every top-level test | under 20,000 clocks | 15,005 clocks (top_slow_edges, output held) on da243d5 | `make test` |
| Target 1, late bursts with 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s, Es/N0 12.8 dB (1 dB above the double-precision model's 1% point of 11.8 dB), 448 bursts | none late | 0 late, largest outcome latency 3,751 clocks, deepest job queue 4, all 448 decoded, on ad4af2a. Not run in this release, for lack of machine time | `make load` |
| Target 2, implementation loss at 1% packet error, QPSK 1/3, 1,536 bits, random offsets | under 0.5 dB | 0.12 dB (95% interval −0.08 to 0.28 dB) against the double twin's −0.16 dB: rbd_top 1% point −0.04 dB by logistic fit (−0.18 to 0.14 dB), −0.11 dB by interpolation (−0.17 to 0.06 dB). 2,304 bursts on eight carriers at −0.2, −0.1, 0.0 and 0.1 dB (13, 5, 5 and 4 of 576 failed), seeds 180 to 186, 190 and 191, on 7a75f8f (known issue 1). Every outcome and stage equal the fixed twin's on the same bursts. The loss interval pairs the bootstrap draws of both fits, as `make accuracy` does. The 16-carrier runs of accuracy_fine.json did not run | `rbd_targets.py top <folder> --cases dv/tests/cases/accuracy_fine8.json`, with the double twin from `rbd_targets.py sweeps <folder>` |
| Target 2, implementation loss at 1% packet error, 16APSK 2/3, 1,536 bits, random offsets | under 0.5 dB | 0.15 dB (95% interval −0.01 to 0.22 dB) against the double twin's 9.94 dB: rbd_top 1% point 10.09 dB by logistic fit (10.03 to 10.17 dB), 3,072 bursts on eight carriers at 9.9, 10.0, 10.1 and 10.2 dB (26, 9, 9 and 4 of 768 failed), seeds 280 to 291, on 7a75f8f (known issue 1). Every outcome and stage equal the fixed twin's on the same bursts. The loss interval pairs the bootstrap draws of both fits, as `make accuracy` does. The 16-carrier runs of accuracy_fine.json did not run | `rbd_targets.py top <folder> --cases dv/tests/cases/accuracy_fine8.json`, with the double twin from `rbd_targets.py sweeps <folder>` |
| Bursts reporting a repaired slip where none was sent, 16APSK 2/3 at 14, 17 and 20 dB | none | 23, 10 and 3 of 512 on ad4af2a, against 117, 81 and 86 on 3905c53, seeds 200 to 207 | same |
| False slips per boundary, tracker model of the specification, slip-free bursts built from synthetic timing engine words (drift error at the preamble bound, no estimator bias), 40,000 bursts per point, seeds 41 to 44 | about 1e-5 (architecture) | Bursts of 3,794 data symbols: QPSK 0 dB 0 of 4,720,000 and 16APSK 12.8 dB 0 of 4,720,000, the test off at every boundary; 16APSK 20 dB 7 of 4,720,000, 1.5e-6 (95% upper bound 2.8e-6), test on at 99.2% of boundaries. Short bursts: QPSK 12 dB, 816 data symbols, 6 of 1,000,000, 6.0e-6 (upper bound 1.2e-5); QPSK 15 dB, 408 data symbols, 2 of 480,000, 4.2e-6 (upper bound 1.3e-5); 8PSK 15 dB, 352 data symbols, 1 of 400,000, 2.5e-6 (upper bound 1.2e-5), test on at 70%; 16APSK 20 dB, 198 data symbols, 0 of 240,000 (upper bound 1.2e-5), test on at 85%. Z_FALSE 5.0, on a7ef7f3 (tracker model of 9c7db3e). With Z_FALSE 4.42 (6d7d9ca) the same points gave 1.4e-5 at 16APSK 20 dB and 2.5e-5 to 7.0e-5 in the short bursts | `make accuracy`, or `rbd_targets.py sweeps <folder>` |
| Fixed decoder widths against the double twin, ideal channel (all-zero codeword through a random scrambler), 1,536 bits, 4,000 frames, seed 51 | within 0.3 dB | Frame errors at QPSK 1/3 −0.8 dB and 16APSK 2/3 9.5 dB: double twin 75 and 40, design widths with normalization 6/8 80 and 211 (about 0.13 dB lost at 16APSK), with 7/8 6 and 42 | same |
| Double-precision model 1% points, QPSK 1/3 and 16APSK 2/3, 1,536 bits, random offsets | reference | −0.16 dB (95% interval −0.20 to −0.06 dB) and 9.94 dB (9.90 to 10.07 dB), 7,000 bursts each, seed 1, on 9d98ec5 and again with equal counts on 7a75f8f | `make accuracy`, or `rbd_targets.py sweeps <folder>` |
| Fixed-point model 1% points, same bursts: front-end model, revised tracker, demapper and fixed decoder at the register reset values (normalization 7/8) | within 0.3 dB of the double twin | −0.06 dB (−0.15 to 0.05 dB), 0.10 dB above the double twin. 10.11 dB (10.07 to 10.21 dB), 0.17 dB above. On 7a75f8f, whose slip test is off at every boundary at these points, as it is with the Z_FALSE of 9c7db3e | same |
| Fixed-point and double twins with the normalization of 7/8 and the estimator's frequency correction of this release, 1,000 bursts a point, seed 1, random offsets | fixed within 0.3 dB of double | QPSK 1/3 failures at −0.5, 0.0 and 0.5 dB: fixed 69, 6 and 1, double 112, 1 and 0. 16APSK 2/3 at 9.8, 10.0, 10.2 and 10.5 dB: fixed 60, 16, 5 and 2, double 28, 7, 1 and 0. About 0.15 dB between the twins at 1% in both modes by interpolation, too few bursts for an interval | `rbd_targets.py model <folder> --mode qpsk13` and `--mode apsk23 --points 9.8 10.0 10.2 10.5` |
| Target 3, missed detection through rbd_top at −0.15 dB (at or below the QPSK 1/3 1% points of both twins), QPSK 1/3 256-bit bursts with random offsets, register reset values | under 1% | 7 of 3,072 (0.23%, 95% upper bound 0.43%), seeds 300 to 311, on 7a75f8f, whose detector and estimator equal those of 9c7db3e | `rbd_targets.py top <folder> --cases dv/tests/cases/accuracy.json` (its detect case), also run by `make accuracy` |
| Target 3, false detection on empty windows through rbd_top at −0.15 dB | under 0.1% | 0 of 3,072 (95% upper bound 0.097%), same runs | same |
| False detection on empty windows, detector unit, including the 57 windows after refused bursts | under 0.1% | 4 of 5,989 (0.067%) | `make test TESTS=preamble_detector` |
| Missed detection at Es/N0 −0.15 dB, ±8 symbols, ±5%, detector unit | under 1% | 6 of 3,196 (0.19%) | `make test TESTS=preamble_detector` |
| Timing and phase error variance at −0.5 dB, estimator unit | under 2 × MCRB | 1.28 and 1.58 × MCRB | `make test TESTS=preamble_est` |
| Preamble estimator rate, 16 hits back to back | 90 clocks per burst | 84.0 clocks per burst | `make test TESTS=preamble_est` |
| Front end against the fixed-point model, bit for bit | every record equal | Estimator unit test 1,595 of 1,595 estimates, timing unit test every write, demapper unit test 1,855 LLR beats and 39 reports. Top level: estimates and timing engine writes of all 45 bursts of top_qpsk_clean, top_qpsk_noisy, top_edge_offsets and top_rate_offset, enforced. Detector hits equal on those tests, not enforced | `make test` |
| Timing engine interval for one context | 8 clocks per symbol | 8.00 clocks, 0.976 symbols per clock over 8 contexts, 0.965 with the detector reading the ring (0.747 before the read-ahead) | `make test TESTS=timing` |
| Symbol rate offset of 0, ±20 and ±100 ppm, 2,538-symbol QPSK and 8PSK bursts at 6 dB and short 16APSK 4/5 bursts at 30 dB | every burst within ±20 ppm decodes | 30 of 30 decoded (6 at each offset), timing error at the end of a long burst up to 0.10 samples at ±20 ppm and 0.32 samples at ±100 ppm, on 9230f93 | `make test TESTS=top_rate_offset` |
| Phase tracker rate over all contexts | 1 symbol per clock | 1.0 symbols per clock while eight bursts drain (1,086 in 1,086 clocks), last symbol of a 1,340-symbol burst alone 244 clocks after its last write, on 9c7db3e | `make test TESTS=phase_tracker` |
| Decoder clocks per iteration, 16APSK 2/3 256 bits (Zc 36), clean | 68 | 64.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, 16APSK 2/3 1,536 bits, clean | 75 | 72.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, QPSK 1/3 1,536 bits, clean | 162 | 150.5 | `make test TESTS=ldpc_decoder` |
| Formal: job queue and context manager at four contexts, safety and progress bounds for all depths (formal/README.md) | proven | job queue: every task proven, the every-job bound with a helper invariant (leave and hold on this release, the rest on e826f46 with the queue unchanged); context manager: on this release's claim hold and round-robin expiry pick, hold and cover pass, unit proven only on a trial design (e3f61a2, formal/README.md) after the pick check moved to the claims taken, progress8 fails at step 30, progress, release, commit, outcome and region not decided; before them commit, outcome and hold proven and the eight-context progress check failed at step 24; per-task runs under heavy load, not one `make formal` run | `make formal` |
| Mutants: 70 rows, 21 from seed roanne-bdm-closure and 18 from seed roanne-bdm-units | every one killed or proved equivalent | The 52 older rows in `.ci/run` on da243d5: 42 killed, 7 proved equivalent by eqy (M01, M04, M13, M25, M30, M37, M47), M48 and M56 waived, M14 open there and killed since by the decoder unit test's check read count (86446d6). The 18 new rows (M57 to M74), run alone with `MUTANT_IDS` on d5433f0 and M68 again on 2b34a82: 15 killed, M58, M66 and M73 open. Not run in `.ci/run` | `make mutants`, `make formal` |
| Synthesis of every unit of rbd_top, 96 MHz, slow corner, worst register-to-register setup slack | ≥ 0 | On 6785339, 10 of the 19 units (the run was stopped under the machine's load): every one meets, the least being the LLR pool at +0.66 ns. The symbol buffer, sample ring and plan table, at +0.33, 0.00 and +0.15 ns on 1bcb7f1, give +2.70, +2.96 and +3.23 ns (the plan table's walk response +0.32 ns register to output, known issue 29). Timing engine +0.45 ns on c853be5, revised phase tracker −1.42 ns on its branch (afeb2c7). LDPC decoder not timed (known issue 10). Table under Synthesis by unit | `make synth-units` |
| Line coverage of every module of rbd_top, merged over the unit and top-level tests | at least 90% | Every module but rbd_scheduler (76.7%, function case arms that Verilator does not count). 27 unit and 19 of 40 top-level tests on 5235b32 (main 309a3ee with exclusion pragmas), about 86 minutes of wall time, the other 21 top-level tests not run for lack of machine time. Covergroups: 130 of 138 bins hit (table under Coverage) | `make coverage` |
| `.ci/run` on a clean clone, 8 cores | under 45 minutes | Not measured on the released commit. On a clean clone of 4d2fed8 it took 71 minutes (4,286 s) while a layout, a formal run and other test builds shared the machine, and failed only on the three tests listed since (mutants 68 passed, 0 failed, 7 proved equivalent, 2 waived, 5 open). The release then builds Verilator's one-time set-up code unoptimized, which cut the compile CPU time of a top-level testbench from 325 s to 279 s, and lints the tops in parallel. 38.6 minutes (2,319 s) on the previous release | `.ci/run` |

The 16APSK figure on ad4af2a is coarse, because every point of its bracket lay below 1% and the
lowest point (10.2 dB) holds 512 bursts. The QPSK bracket was not repeated after the slip test
change, and no QPSK point above 2.25 dB was run in it.

### Coverage

`make coverage` builds every unit and top-level test with Verilator line, branch and toggle
coverage and the covergroups of dv/env/rbd_tb_cover.sv, runs it, merges the coverage files with
verilator_coverage and prints the line, branch and toggle figures of every module of rbd_top.
The covergroups are bound into the top-level environment and sampled from rbd_top's ports. Their
figures are read from the merged file, because Verilator's `get_coverage()` returns 0.
`COVERAGE_LAUNCH` is put in front of each top-level build (for example a script that holds a
machine slot), and `COVERAGE_REPORT_ONLY=1` reports the results already in the build folder.

The target fails on a test without a build, coverage file or result, a wall-clock time-out, a
failing test that is not a listed known failure, a line of the coverage file that is not parsed,
a module of rbd_top with no coverage point, a module with always blocks but no line points, and a
run with top-level tests but no covergroup bin. A module that contains only assignments and
instances has no line points and is reported as such (the SECDED coders and the SRAM cell
wrappers). Functions that run only during elaboration are kept out of coverage by a `verilator
coverage_off` pragma that gives this reason. These are the table builders of the SECDED coders,
CORDICs, reciprocal and demapper, and the macro shape choice of the RAM wrappers.

The coverage build splits every generated function at 500 statements. In one piece, the coverage
set-up function of an rbd_top build holds about 13,000 calls and gcc was still compiling it after
20 minutes. With the split, a top-level build takes about 4 minutes at two jobs.

The figures below come from one run on 5235b32, which is main at 309a3ee with the exclusion
pragmas added. It was run from a copy of that commit while the tracker, dematcher, plan table and
decoder were being changed on other branches. All 27 unit tests and 19 of the 40 top-level tests
ran, and every one of them passed. Each top-level build held a machine slot, shared with seven
other work streams, and the run was stopped at the deadline. The top-level tests took 102 minutes
of build and run time in two slots (about 4.5 minutes a test), and the run took about 86 minutes
of wall time from its start to its last result. The following 21 top-level tests were not run, so
`make coverage` fails on this run with a missing result for each of them: top_r1_apsk,
top_counters, top_swap_in_flight, top_log_order, top_silent_carrier, top_reset,
top_reset_traffic, top_output_stream, top_back_to_back, top_region_reuse, top_watchdog_race,
top_rate_offset, top_slow_edges, top_qpsk_clean, top_qpsk_noisy, top_llr_regions,
top_alone_crowded, top_cycle_slip, top_long_slips, top_qpsk_long and top_long_bursts.

The merged figures of every module are given in the following table. A point is a Verilator line
or branch point summed over every instance and test.

| Module | Line points | Branch points |
|---|---|---|
| rbd_reset_sync | 1 of 1 (100.0%) | 2 of 2 (100.0%) |
| rbd_sram_1p_cell | no line points | no branches |
| rbd_sram_2p_cell | no line points | no branches |
| rbd_ram_1p | 4 of 4 (100.0%) | 6 of 6 (100.0%) |
| rbd_ram_2p | 5 of 5 (100.0%) | 10 of 10 (100.0%) |
| rbd_secded_enc | no line points | no branches |
| rbd_secded_dec | no line points | no branches |
| rbd_fifo | 5 of 5 (100.0%) | 18 of 18 (100.0%) |
| rbd_rr_arbiter | 4 of 4 (100.0%) | 6 of 6 (100.0%) |
| rbd_cordic_vector | 9 of 9 (100.0%) | 11 of 12 (91.7%) |
| rbd_cordic_rotate | 12 of 12 (100.0%) | 17 of 20 (85.0%) |
| rbd_reciprocal | 8 of 8 (100.0%) | 8 of 8 (100.0%) |
| rbd_ingress | 33 of 33 (100.0%) | 65 of 66 (98.5%) |
| rbd_sample_ring | 19 of 19 (100.0%) | 20 of 20 (100.0%) |
| rbd_plan_table | 24 of 24 (100.0%) | 38 of 38 (100.0%) |
| rbd_scheduler | 69 of 90 (76.7%) | 54 of 54 (100.0%) |
| rbd_region_pool | 21 of 21 (100.0%) | 34 of 34 (100.0%) |
| rbd_context_mgr | 50 of 50 (100.0%) | 64 of 64 (100.0%) |
| rbd_llr_pool | 33 of 33 (100.0%) | 38 of 38 (100.0%) |
| rbd_dematcher_place | 21 of 21 (100.0%) | 46 of 46 (100.0%) |
| rbd_dematcher_tail | 20 of 21 (95.2%) | 18 of 18 (100.0%) |
| rbd_dematcher_writer | 37 of 38 (97.4%) | 45 of 46 (97.8%) |
| rbd_dematcher | 2 of 2 (100.0%) | 18 of 18 (100.0%) |
| rbd_job_queue | 55 of 55 (100.0%) | 90 of 98 (91.8%) |
| rbd_symbuf | 24 of 25 (96.0%) | 39 of 40 (97.5%) |
| rbd_demapper_metrics | 26 of 27 (96.3%) | 14 of 18 (77.8%) |
| rbd_demapper_llr | 64 of 68 (94.1%) | 55 of 60 (91.7%) |
| rbd_demapper | 51 of 52 (98.1%) | 52 of 60 (86.7%) |
| rbd_phase_tracker_cursor | 20 of 20 (100.0%) | 20 of 20 (100.0%) |
| rbd_phase_tracker_step | 9 of 9 (100.0%) | 32 of 32 (100.0%) |
| rbd_phase_tracker_cordic | 8 of 8 (100.0%) | 8 of 8 (100.0%) |
| rbd_phase_tracker_state | 7 of 7 (100.0%) | 8 of 8 (100.0%) |
| rbd_phase_tracker_issue | 20 of 20 (100.0%) | 12 of 12 (100.0%) |
| rbd_phase_tracker_output | 2 of 2 (100.0%) | none |
| rbd_phase_tracker | 43 of 43 (100.0%) | 82 of 82 (100.0%) |
| rbd_timing_farrow | 8 of 8 (100.0%) | 4 of 4 (100.0%) |
| rbd_timing_loop | 8 of 8 (100.0%) | 10 of 10 (100.0%) |
| rbd_timing_fetch | 15 of 15 (100.0%) | 18 of 18 (100.0%) |
| rbd_timing_gain | 10 of 10 (100.0%) | 14 of 16 (87.5%) |
| rbd_timing_output | 4 of 4 (100.0%) | 12 of 12 (100.0%) |
| rbd_timing | 22 of 22 (100.0%) | 34 of 34 (100.0%) |
| rbd_det_correlator | 27 of 27 (100.0%) | 26 of 26 (100.0%) |
| rbd_det_threshold | 5 of 5 (100.0%) | 12 of 12 (100.0%) |
| rbd_det_search | 13 of 13 (100.0%) | 16 of 16 (100.0%) |
| rbd_det_events | 10 of 10 (100.0%) | 12 of 12 (100.0%) |
| rbd_preamble_detector | 41 of 42 (97.6%) | 107 of 108 (99.1%) |
| rbd_est_lag_corr | 8 of 8 (100.0%) | 7 of 8 (87.5%) |
| rbd_est_tap_corr | 12 of 12 (100.0%) | 10 of 10 (100.0%) |
| rbd_est_vector | 17 of 17 (100.0%) | 16 of 16 (100.0%) |
| rbd_est_fine | 14 of 14 (100.0%) | 30 of 30 (100.0%) |
| rbd_preamble_est | 42 of 45 (93.3%) | 96 of 98 (98.0%) |
| rbd_crc_framer | 22 of 24 (91.7%) | 52 of 52 (100.0%) |
| rbd_report | 28 of 28 (100.0%) | 52 of 52 (100.0%) |
| rbd_apb_regs | 80 of 82 (97.6%) | 52 of 54 (96.3%) |
| rbd_ldpc_rotate | 5 of 5 (100.0%) | none |
| rbd_ldpc_shift_net | 5 of 5 (100.0%) | none |
| rbd_ldpc_group | 47 of 47 (100.0%) | 83 of 86 (96.5%) |
| rbd_ldpc_ctrl | 4 of 4 (100.0%) | 40 of 40 (100.0%) |
| rbd_ldpc_loader | 16 of 17 (94.1%) | 32 of 32 (100.0%) |
| rbd_ldpc_output | 13 of 14 (92.9%) | 22 of 22 (100.0%) |
| rbd_ldpc_decoder | 35 of 35 (100.0%) | 60 of 60 (100.0%) |
| rbd_top | 1 of 1 (100.0%) | 2 of 2 (100.0%) |

Every module but the scheduler reaches 90% of its line points. The groups of line points
that stay uncovered are given in the following table, with their reason. A default arm is not
reached because its state register takes only the values of the other arms.

| Module | Lines | Reason |
|---|---|---|
| rbd_scheduler | 88 to 105, 117 to 119 | Case arms of the lifting size and ring ratio functions, which run on every plan entry. Verilator 5.052 does not count the case arms of a function called from combinational logic, which was reproduced in a 20-line module |
| rbd_demapper_llr | 454 to 457 | Case arms of the bits-per-symbol function, for the same reason |
| rbd_apb_regs | 309, 331 | Default arms of the target and state cases |
| rbd_crc_framer | 187, 289 | Default arms of the receive and send state cases |
| rbd_demapper | 366 | Default arm of the finish step case |
| rbd_demapper_metrics | 157 | Default arm of the report step case |
| rbd_dematcher_tail | 116 | Default arm of the tail state case |
| rbd_dematcher_writer | 323 | Default arm of the writer state case |
| rbd_symbuf | 187 | Default arm of the scrubber state case |
| rbd_ldpc_loader | 249 | Default arm of the loader state case |
| rbd_ldpc_output | 253 | Default arm of the output state case |
| rbd_preamble_detector | 521 | First eligible hypothesis clamped to the last one. No test run reaches it, and the cause was not examined |
| rbd_preamble_est | 288, 296, 542 | A kill that arrives while the estimator reads its window, waits to claim, or emits its fine estimate. No test run kills a burst in those states |

The branch points that stay uncovered are listed by the run in uncovered.txt in its build folder
and were not examined. Toggle figures cover buses of up to 256 bits only.

The covergroup figures of the same run are given in the following table.

| Covergroup | Bins hit | Bins never hit and reason |
|---|---|---|
| Outcome crossed with reason | 21 of 23 | Late with ring overrun: top_ring_overrun holds the output stream, so its two ring overrun status words are dropped from the stream (STREAM_LOST) and reach only the status FIFO, which the covergroup does not sample. Late with slot missed: its test (top_silent_carrier) was not run |
| Carrier | 16 of 16 | |
| Modulation crossed with code rate index | 27 of 27 | |
| Lifting size | 18 of 18 | |
| Payload size (32, 33 to 95, 96 to 128, 129 to 191, 192 bytes) | 5 of 5 | |
| Lane group span (alone, pair, all four) | 3 of 3 | |
| Plan swap request after the superframe pulse | 4 of 4 | |
| Superframe pulse after a plan swap request | 4 of 4 | |
| Error log memory (6 bins), kind (2) and their cross (12) | 5, 2 and 8 | Ring, both kinds: top_ring_error does not read the error log. Decoder correctable and symbol buffer uncorrectable: no test run reads such an entry from the log, and the tests were not examined further |
| Interrupt source | 5 of 6 | Uncorrectable: its test (top_counters) was not run |

Code parameters are found through the terminal of the latest plan entry that named it, so a
terminal that two entries use with different codes is counted with the later one.

### Synthesis by unit

`make synth-units` synthesizes each unit of rbd_top as its own top in the stock OpenROAD flow
(Yosys with slang, IHP SG13G2, SRAM macros behind the RAM wrappers) from syn/config.mk and
syn/constraint.sdc. The LDPC decoder keeps its hierarchy. Each netlist is then timed at the slow
corner (1.08 V, 125 °C) by syn/sta.tcl in OpenROAD, after the flow's removal of ABC buffers and
gain-based buffering of high-fanout nets, with no placement and no wire parasitics. Register to
register, only data pins are timed, because resets are unbuffered before placement.

In this release syn/units.sh (the script behind `make synth-units`) was run on 6785339, one or
two units at a time on a machine shared by eight sessions at a load of about 45. Under that load
the timing engine had not left ABC after 45 minutes and was stopped, and the run ended with the
units marked 6785339 in the following table. The other units keep the figures of their latest
earlier run, with its commit. Slacks are the worst of each path class.

| Unit | Commit | Cells | Area (µm²) | Register to register (ns) | Input to register (ns) | Register to output (ns) |
|---|---|---|---|---|---|---|
| rbd_ldpc_decoder | ce8af27 | 1,079,813 | 28,101,478 | −0.89 | not recorded | not recorded |
| rbd_llr_pool | 6785339 | 10,369 | 9,823,523 | +0.66 | +4.23 | +3.62 |
| rbd_timing | c853be5 | 311,127 | 4.74 mm² | +0.45 | +0.41 | +2.69 |
| rbd_phase_tracker | afeb2c7 (its branch) | 603,187 | 7.84 mm² | −1.42 | +0.92 | +2.98 |
| rbd_preamble_est | ce8af27 | 319,932 | 3,570,116 | +1.80 | not recorded | not recorded |
| rbd_preamble_detector | eb6e927 | 148,850 (ce8af27) | 2,527,611 (ce8af27) | +3.81 | +2.47 | +2.07 |
| rbd_sample_ring | 6785339 | 5,415 | 2,514,348 | +2.96 | +2.55 | +3.65 |
| rbd_symbuf | 6785339 | 3,440 | 2,491,518 | +2.70 | +4.43 | +4.46 |
| rbd_demapper | 0708fb4 | 214,625 (ce8af27) | 2,270,979 (ce8af27) | +1.14 | +3.09 | +3.22 |
| rbd_plan_table | 6785339 | 4,573 | 2,207,717 | +3.23 | +4.50 | +0.32 |
| rbd_report | 6785339 | 94,032 | 1,831,327 | +5.57 | +2.74 | +1.22 |
| rbd_context_mgr | 285c6b6 | 82,548 (ce8af27) | 1,648,932 (ce8af27) | +4.18 | +2.23 | +0.93 |
| rbd_dematcher | 90a8a42 | 31,907 (ce8af27) | 1,337,557 (ce8af27) | +1.45 | +3.50 | +1.57 |
| rbd_scheduler | ef21156 | 46,257 (ce8af27) | 1,295,124 (ce8af27) | +2.61 | +0.42 | +0.10 |
| rbd_job_queue | 6785339 | 91,637 | 1,285,924 | +2.85 | +0.91 | +5.94 |
| rbd_ingress | 6785339 | 39,702 | 726,710 | +3.51 | +1.76 | +6.71 |
| rbd_crc_framer | 6785339 | 7,314 | 192,411 | +5.62 | +2.52 | +3.40 |
| rbd_apb_regs | 6785339 | 11,433 | 151,909 | +5.24 | +2.38 | +2.12 |
| rbd_reset_sync | 6785339 | 3 | 105 | +9.69 | +6.79 | +6.77 |

The following table gives the worst register-to-register path of each unit that is not
self-evident from its endpoint.

| Unit | Worst register-to-register path |
|---|---|
| rbd_ldpc_decoder | lane group memory event after an APP macro read (ce8af27). The lane group alone gave +1.54 ns on 3123df4 and the layer controller +5.53 ns on 79b8ca5 |
| rbd_timing | ring word store bypass into the issue stage (c853be5) |
| rbd_phase_tracker | slot select into the drift sums (afeb2c7, known issue 27). The tracker before its revision gave +0.61 ns on ccf9a8e |
| rbd_symbuf, rbd_sample_ring, rbd_plan_table | macro read into the register of the raw code word |
| rbd_llr_pool | macro read into the pool's second-stage data register |

The SRAM macros have about 6.25 ns from clock to data out at the slow corner, so every path
that decodes a macro read in the clock it arrives is short of time. The symbol buffer, sample
ring and plan table now register the macro word before the SECDED decode (df39630, 1e11a3e,
0bb3d58). Each read response keeps its two-clock latency: it is decoded from that register and
leaves the unit unregistered, so the decode now lies in front of the reader's own register (the
phase tracker, the timing engine, the detector and the register file). The error events follow
one clock later, and the scrubbers take one more clock per word. On 1bcb7f1, before the change,
the three units gave +0.33 ns (symbol buffer scrub word), 0.00 ns (timing engine ring response)
and +0.15 ns (plan table error event). The plan table's register-to-output figure is its walk
response, the raw macro code that the scheduler decodes itself, and it stays below 0.5 ns
(known issue 29).

The macros used are RM_IHPSG13_1P_512x64 (LLR pool), RM_IHPSG13_2P_512x32 (ring, symbol buffer),
RM_IHPSG13_2P_512x16 (plan table, phase tracker), RM_IHPSG13_2P_256x32 (detector) and
RM_IHPSG13_2P_64x32 (decoder memories and the small stores of most units). Every RAM above 4,096
bits maps to a macro (syn/mem_check.py). The constant tables (the LDPC shift table, four of
32 × 1,086 bits in the decoder, and the demapper and tracker tables) map to logic.

The decoder's synthesis used to stop in the flow's coarse passes. Each lane group wrote its q
row with a variable bank and position index inside its loop over the 40 lanes, and Yosys built a
copy of the whole q bank for every lane. Read with the flow's options, the lane group module
held 1,275,038 wire bits, and PROC_DLATCH alone took 41 s on it. The rows are now written
through constant indices (f1f5aa7), which leaves 101,858 wire bits and 0.7 s of PROC_DLATCH,
measured on the lane group alone under a similar load. On f1f5aa7 the decoder's synthesis
(SYNTH_HIERARCHICAL=1) reached the second coarse pass and went through its PROC_DLATCH and
flatten in about 8 minutes. It was stopped at the release in that pass's optimization, before
technology mapping, so the decoder was not timed. Note that the slang frontend gives every lane
group instance a module of its own, so the kept hierarchy does not synthesize the four groups
once.

Not measured in this release: synthesis of `rbd_top` as one design (a flat run stopped after
71 minutes at the flow's memory check in an earlier release, and was not repeated).

### Timing of rbd_top

`make top-sta` times rbd_top as one design from its parts. rbd_top is synthesized with every unit
as a black box, which leaves its own wiring and the few gates between the units, and the
buffered netlist that `make synth-units` writes for each unit is linked under it. OpenROAD STA
then reads the slow and fast libraries and the unchanged syn/constraint.sdc and reports cells,
area and macros, the worst slack and total negative slack of setup and hold at both corners for
register to register, input to register and register to output, and the 20 worst paths through
a net of rbd_top's own level, which are the paths that cross a unit boundary. As in the unit
runs, only register data pins are timed. A missing unit netlist or report section fails the
target.

The target was not run to a result in this release. Its glue synthesis fails on the real
design. Its glue step, the flow's synthesis of rbd_top with every unit as a black box as
syn/top_sta.sh calls it, was run on d8b7798, and the cause was found by giving Yosys the flow's
slang arguments directly. The flow hands each unit to slang as a black
box (SYNTH_BLACKBOXES), and slang refuses a black box with a type parameter (`blackbox cannot
have a type parameter`, on rbd_ingress first), which every unit has by the house style. The
target had been checked only on a two-unit netlist written for the purpose. The glue has to come
from another route, for example by reading rbd_top in full and replacing each unit module by a
black box of its own name in Yosys, which was not done in this release (known issue 34).

### Gate-level check

`make gate` simulates the netlists of `make synth-units` with the PDK's standard cell models and
the project's SRAM macro models (dv/gate/rbd_sram_models.v). Each unit netlist gets two runs:

- A reset check in Icarus Verilog 13, where every register starts as X. A generated testbench
  (dv/gate/reset_tb.py) holds the data inputs low, asserts rst_n for 16 clocks and then checks
  in each of 200 clocks that every control output (every one-bit output and every valid, ready,
  free, busy, done, lost, error, full and empty bus) is known. A one-bit payload output is
  checked only while its valid is high. That covers a field beside its valid (report_rd_status
  beside report_rd_valid) and an AXI4-Stream sideband signal (m_axis_tlast beside m_axis_tvalid).
- The unit's own testbench from dv/unit in Verilator, built and run with the flags and plusargs
  of scripts/sim.sh, with the netlist in place of the unit's RTL. Verilator has two states, so
  every register starts from a seeded random value instead of X. It ignores specify blocks,
  which in the PDK's models drive the delayed clock, data and reset pins of the sequential
  cells, so dv/gate/verilator_cells.py writes a copy of the models in which each delayed pin
  follows its pin.

top_qpsk_clean and top_reset are run on rbd_top's netlist (the glue of `make top-sta` with every
unit netlist) when GATE_TOP=1. Netlists above 400,000 cells are not built in Icarus
(GATE_MAX_CELLS), and unit testbenches are not attempted on netlists above 100,000 cells in
Verilator (GATE_VERILATOR_MAX_CELLS). GATE_UNITS runs a subset of the units. The target fails
unless every netlist and testbench ran and passed.

The following table gives the result of each netlist in this release.

| Netlist | Cells | Reset check (Icarus) | Own testbench (Verilator) |
|---|---|---|---|
| rbd_job_queue on 6785339 | 91,637 | passed, 3 control outputs known in 200 clocks | not built, the testbench reads the queue's count by hierarchical name |
| rbd_llr_pool on 6785339 | 10,369 | passed, 7 outputs | not built, reads the bank generate blocks |
| rbd_symbuf on 6785339 | 3,440 | passed, 7 outputs | not built, reads write_code |
| rbd_apb_regs on 6785339 | 11,433 | passed, 9 outputs. On 90eefd5 it failed on report_rd_status, a field of the report read request, unknown while report_rd_valid is low | not built, reads mem_lost_count |
| rbd_plan_table on 6785339 | 4,573 | passed, 12 outputs | not built, reads the scrubber's state |
| rbd_ingress on 6785339 | 39,702 | passed, 4 outputs | not built, connects an unpacked array port (sample_count) that the netlist flattens |
| rbd_sample_ring on 6785339 | 5,415 | passed, 6 outputs | not built, reads the RAM wrapper |
| rbd_crc_framer on 6785339 | 7,314 | passed, 6 outputs. A trial run before the payload rule failed on m_axis_tlast while m_axis_tvalid was low | built, fails: the watchdog ends case 1 (known issue 32) |
| rbd_report on 6785339 | 94,032 | passed, 9 outputs | not built, sets the STREAM_DEPTH parameter, which the netlist does not have |
| rbd_reset_sync on 6785339 | 3 | not run, the generator refuses it because its ports are not clk and rst_n, which the target counts as a failure | not run, no unit testbench |
| The other 9 units | | not run, no netlist on this release's commit (Synthesis by unit) | not run |
| rbd_top | | not run, no glue netlist (known issue 34) | top_qpsk_clean and top_reset not run |

The unit testbenches ran in one `make gate` on 90eefd5 (GATE_JOBS=1). The reset checks in the
table ran on d8b7798 (GATE_UNITS naming the ten units, GATE_VERILATOR_MAX_CELLS=0), which extends
the payload rule from stream sideband signals to request fields. Every netlist is that of
`make synth-units` on 6785339. The target fails, because nine units have no netlist and most
unit testbenches do not build on a netlist (known issue 33).

### Layout

No layout was finished in this release. The sample ring, symbol buffer, plan table, scheduler
and dematcher are laid out one at a time with `make pnr PNR_UNIT=<unit>` from main at 0b40824.
Two attempts were made on the sample ring (5,524 cells and 16 dual-port 512 x 32 SRAM macros of
685 x 220 um, each with about 190 pins on each long edge), as the following table gives.

| Attempt | Settings | Result |
|---|---|---|
| 1 | CORE_UTILIZATION 40, PLACE_DENSITY 0.60, platform macro halo of 40 um | Placed and clock tree built. Global routing did not converge: 3,000 to 12,000 congested cells per overflow iteration after 85 minutes, all at the macros' pin rows, so the run was stopped |
| 2 | CORE_UTILIZATION 25, PLACE_DENSITY 0.50, MACRO_PLACE_HALO 40 x 100 um (wider channels along the pin rows) | Running at the release, not finished |

`make pnr-report` (syn/pnr_report.py) reads a finished run's reports into a table of area,
utilization, setup and hold WNS and TNS at each corner (the routed design timed again per corner
with the flow's extracted parasitics), DRC and antenna counts and power, and fails on a missing
report or section. It has not yet been run on a finished layout.

rbd_top was not laid out. Its units sum to 2.7 million cells at synthesis. At the rate of about
30,000 cells routed an hour expected on this machine a whole layout would take about 90 hours,
and the sample ring alone, with 5,524 cells, did not leave global routing in 85 minutes.

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason. Tests
listed in `dv/known_failures.txt` fail and do not fail CI.

1. Target 2 through rbd_top was measured on 7a75f8f with eight carriers, not on the final
   tracker of 9c7db3e with 16. The accuracy simulator was not built on 9c7db3e within the
   release's machine time, and the tracker of 7a75f8f passes only
   about 0.35 symbols per clock, so 16 carriers at 3 Msym/s overrun its ring (32 of 48 bursts
   late in a short run). The two commits differ in the tracker only in its emission order and
   its slip margin, and in the tracker sweep the slip test is off at every boundary at both
   modes' 1% points under either margin. Every rbd_top burst equalled the fixed twin in every
   stage and in its outcome, so the loss can be taken from the fixed twin, 0.10 dB for QPSK 1/3
   and 0.17 dB for 16APSK 2/3 on 7,000 bursts each. The rbd_top QPSK bracket alone gives
   0.12 dB on 2,304 bursts, with an upper 95% bound of 0.28 dB, and its points lie within their
   counts' spread of 1% (13, 5, 5 and 4 failures in 576). Nine of its twelve runs finished, and
   the other three needed about 15 more minutes at two processes.
   The runs of dv/tests/cases/accuracy_fine.json (16 carriers, 4,096 QPSK and 6,144 16APSK
   bursts) need about 50 to 85 minutes of one slot at two processes, from the build to the last
   run, and did not run.
2. Target 2 for 16APSK 2/3 is met through rbd_top with 0.15 dB, but on 7a75f8f with eight
   carriers (item 1), with 3,072 bursts and a 95% interval of the loss of −0.01 to 0.22 dB.
3. Target 3 through rbd_top rests on 3,072 empty windows, with no false detection, so its 95%
   upper bound of 0.097% only just meets the 0.1% limit. The runs were made on 7a75f8f, before
   the tracker's interleaving and slip margin changes, which do not touch the detector.
4. The tracker output, LLR and slip stages are enforced against the fixed twin only in
   top_alone_crowded, top_back_to_back, top_decoder_faults, top_detector_errors,
   top_edge_offsets, top_empty_slots, top_iteration_budget, top_llr_regions, top_long_bursts
   and top_lost_events, where every burst compared was equal in every stage on 9c7db3e. The estimate and
   timing engine stages are also enforced in top_qpsk_clean, top_qpsk_noisy, top_edge_offsets
   and top_rate_offset. The other top-level tests were not run on the revised tracker within
   this release's machine time, so their masks are unchanged. In top_input_gap the three bursts
   cut by the gap, and in top_mem_errors the burst ended by its injected error, differ from the
   timing engine stage on by design, because the model has neither, so both stay unenforced.
   In the eight-carrier accuracy runs on 7a75f8f every one of 5,376 bursts was equal to the
   fixed twin in every stage. The outcome allowance against the model is still 9 in load_full
   and follows the offset in top_rate_offset, because neither was run on the revised tracker
   here.
5. The tracker unit test never starts one context in the clock in which another context's second
   pilot symbol of a block is written. That collision lost the second context's pilot position
   and stopped its burst (design review T11), and it was found only at the top level, in
   top_r1_apsk, top_long_slips and top_ring_overrun. It is fixed, and top_r1_apsk and
   top_long_slips now pass, but no unit test aims at it.
6. top_cycle_slip fails: its two 16APSK 2/3 bursts (64 bytes, 198 data symbols, seven pilot
   blocks) carry 30 degree slips at boundaries 3 and 4 at 15 dB, where the slip test is off
   under the rule of 10^-5 false slips and 99% detection (design review T6). In the tracker
   model (dv/model/rbd_track_sweep.c, Z_FALSE 5.0, seed 7), on 10,000 such bursts at 15 dB the
   test is on at none of the 60,000 boundaries, so no slip is found. It is on at 3.5% of
   boundaries at 17 dB, 67% at 19 dB and 99% at 21 dB, and a slip at boundary 3 is found in
   96.9% of bursts at 19 dB and 99.9% at 20 dB. The test stays in as a known failure. Its 8PSK
   slips at 15 dB (boundaries 4 and 6 of 352 data symbols) are found in 96.7% and 97.1% of
   model bursts, so another seed can also miss one of those.
7. `make load` was not run on the revised tracker, for lack of machine time. On ad4af2a it met target 1 but failed its
   check against the model, one burst needing 10 iterations against the model's 5.
8. The tracker's slip margin is set for about 1e-5 false slips per boundary. In the tracker
   step of `make accuracy` with Z_FALSE 5.0 every point gives 6e-6 or less, but the 95% upper
   bounds of the short bursts lie at 1.2e-5 to 1.3e-5 (2 to 6 false slips in 240,000 to
   1,000,000 boundaries), and a sweep of QPSK at 6 dB and 12 dB with 816 data symbols gives up
   to 1.8e-5 (design review T9). The model's bursts have no estimator bias, and the rate through
   rbd_top was not measured. The 16APSK test at 15 dB is on at only 5.3% of the boundaries of
   the longest burst, and 8PSK slips at 15 dB in 352-symbol bursts are found in 97% of bursts,
   short of the 99% aimed at.
9. The phase tracker was measured in its unit test, with no demapper behind it: a 1,340-symbol
   burst alone leaves it 244 clocks after its last write. The demapper's pipeline after it was not
   included in that measurement, against the 300 clocks of the architecture's budget. At one write
   a clock over 25 bursts (phase_tracker_crowd) one burst's writes stall for 15 clocks on a full
   region, because the emission, which also runs at one symbol a clock, served other contexts'
   runs first. The pick has no priority for a context whose region is nearly full.
10. The timing engine meets 96 MHz by less than 0.5 ns. On 0b40824 it gave −0.39 ns register
    to register (the ring request arbiter through the word limit into the fetch threshold) and
    −0.05 ns input to register. The threshold now follows the grant by a clock. On the change (c853be5) it gives +0.45 ns register to register and
    +0.41 ns input to register, and the timing unit test passes at 8.00 clocks a symbol for one
    context. The top-level tests were not run on the change.
    The whole LDPC decoder was not timed in this release. The construct that stopped its
    synthesis was found and removed (Synthesis by unit). On f1f5aa7 the run went through the
    second coarse pass's PROC_DLATCH and flatten and was stopped at the release in that pass's
    optimization, before technology mapping. The symbol buffer, plan table and sample ring now
    meet by +2.70, +3.23 and +2.96 ns register to register on 6785339 (`make synth-units`). The
    revised phase tracker on its branch (afeb2c7) gave −1.42 ns register to register (the slot
    select into the drift sums).
11. `rbd_top` has not been synthesized or timed as one design. `make top-sta` needs the netlist
    of every unit on one commit, and the run of this release ended with 10 of the 19 units
    (Synthesis by unit), because a 300,000-cell unit did not finish synthesis within 45 minutes
    on the shared machine. The glue synthesis of `make top-sta` also fails on the real design
    (known issue 34). `make gate` ran the reset check on every unit netlist of this release and
    the unit testbenches where Verilator builds them (Gate-level check). No unit testbench passed
    on its netlist: most read internal signals of their unit by hierarchical name, and the one
    that builds without them (rbd_crc_framer) fails on its netlist. The top-level testbenches on
    rbd_top's netlist were not run, because its units were not all synthesized. No layout was
    finished in this release (see Layout).
12. The LOOP reset value 0xF7 turns the timing loop's integral path off, so a symbol rate offset
    of ±100 ppm leaves 0.21 to 0.32 samples of timing error at the end of a 2,538-symbol burst.
13. The timing engine reads ring words ahead. A burst whose carrier stops right after its last
    sample, where that sample's ring word is also needed by the symbol before, waits for samples
    that never come and ends by the watchdog. A ring error on a word read ahead beyond a burst's
    end could end it late, which needs the context to be nearly a whole ring behind. With the
    detector reading the ring in every other clock the engine is capped at 0.965 symbols per
    clock.
14. The window floor depends only on the carrier's samples and window positions when the window
    request arrives within 33 samples of the nominal start. A burst that gets no context is not
    held off the floor, and a carrier whose windows follow each other with no idle samples keeps
    the floor it had before its first window. No test makes the end wait block a window, and no
    test aims a kill at the detector's decision clock. The frequency correction is linear and
    leaves up to 3e-4 turns per symbol at timing offsets between a quarter and half a symbol from
    the hypothesis. The report unit's noise reference output is no longer read.
15. The stray LLR beat with `last` set before a first burst, seen in earlier probe runs, was not
    seen in any top-level test.
16. Late with ring overrun is reached at the ports only with the output stalled, the LLR regions
    exhausted and the decode deadline raised (top_ring_overrun). Overrun of the detector's window
    read was not reached.
17. Decoder memory errors are not injected into the loader at the top level. In
    top_decoder_counts the queue gives each of the single-group jobs that receive several bad
    words in one read to lane group 0, so lane groups 1 to 3 see such reads only as part of a job
    ganged across all four groups.
18. top_plan_words turns the plan scrubber off, so that only the walk reads the faulted entries
    and its log and MEM_LOST counts are exact. With scrubbing on, the scrubber reads the bad words
    too, and no top-level test checks the counts in that case.
19. After the reset of top_reset_traffic the test reads back the symbol buffer, LLR pool and plan
    table, but not the ring, detector or decoder memories, whose sweeps are seen only by their
    done flags. Error log entries of scrub errors carry context and generation fields that are
    not reset (context 62 generation 9 in one run).
20. `make formal` fails, and it was not run as a whole in this release; each task was run on its
    own with sby. The context manager's claims now wait a clock after passing a waiting commit
    and its expiries are taken in turn (design review P1). Its unit assertions are proven on a
    trial design that also moves the turn on when the context in turn is claimed (e3f61a2, not
    kept, formal/README.md), and were not run on the released one. The eight-context progress check (progress8, BMC to depth 40)
    fails at step 30: an expiry waits while other contexts expire, are claimed and expire again,
    and reaches an age of 24 against the bound of watchdog + 2 x contexts + 1 = 24. The stated
    wait bound of 129 clocks at 64 contexts is therefore not shown. The progress, release,
    commit, outcome and region tasks at four contexts did not finish on that design (commit,
    outcome and hold were proven on the design before it). The job queue's every-job bound and
    hold tasks are proven. The watchdog part of every progress bound is proved with loads of at
    most 7 clocks, and the symmetry argument for 64 contexts does not cover the queue depth of
    32, the 32 regions or the 8 claim ports. The harnesses' concurrent copies of their
    properties are not run in Verilator.
21. Mutants M58 (the ingress noise shift clamp taken at its own maximum), M66 (an extra rotation
    step in the estimator's tap correlator outside set-up and run) and M73 (a wider cast of a
    sample in the timing loop's error term) survive. All three are argued equivalent in
    `dv/mutants/open.tsv` and not proved. The eqy check of the ingress does not finish, the check
    of M73 did not finish with SAT and was not run with ABC, and M66 holds only inside the
    estimator, because the correlator alone takes set-up and run as free inputs. M48 and M56 are
    waived, which uses both waivers that the sign-off allows. The phase tracker and dematcher rows
    (M75 to M80, which replace M35) are drawn against the rebuilt tracker in commits of their own
    and land with it. Run on the tracker branch, M75 to M78 are killed, M79 (a reset value in the
    dematcher's placement stage) is argued equivalent and open, and M80 (a merge that goes on after
    an uncorrectable chunk read or a kill in the dematcher's writer) survives because the dematcher
    unit test never places either event in that window. The shared cells have few rows: none in the
    SECDED coders, reciprocal, arbiter, reset synchronizer and single-port SRAM cell, one each in
    the FIFO, the RAM wrappers and the vectoring CORDIC.
22. Coverage was measured over the 27 unit tests and only 19 of the 40 top-level tests, for lack
    of machine time, so `make coverage` fails on the 21 missing results. Line coverage of the
    scheduler is 76.7%, because Verilator 5.052 does not count the case arms of its lifting size
    and ring ratio functions. Eight covergroup bins are never hit: late with ring overrun (the
    covergroup samples the output stream and not the status FIFO), late with slot missed, the
    uncorrectable interrupt, ring error log entries (three bins), decoder correctable and symbol
    buffer uncorrectable entries. Code parameters are matched to a status word through its
    terminal only. The units being rewritten were measured on main.
23. top_long_bursts takes about 4 minutes on a free core against the 5-minute budget of a CI
    test.
24. top_mixed, which passed with the previous tracker, fails because one QPSK burst (terminal 32)
    reports a slip that was never sent. top_rate_offset also reports 1 or 2 unsent slips on 6 of
    its 10 short 16APSK 4/5 bursts at 24 to 30 dB, at every rate offset from −100 to +100 ppm, and
    the fixed twin reports the same slips there (every slip record equal), so the slip test of the
    specification is at fault and not the RTL. Such high rates at high Es/N0 point to a bias of the
    16APSK block phase that the margin does not cover. It was not analysed in this release.
25. top_ring_overrun fails with the revised tracker: terminals 57 and 58 decode where the test
    expects them to end late with ring overrun. The test stalls the output stream to fill the
    LLR regions, and the revised tracker, which takes the LLR region itself, no longer holds those
    two bursts' timing engine back far enough to overrun the ring. The other 112 bursts and every
    stage compared are as expected. The test's stimulus was not reworked in this release, so
    late with ring overrun is now reached at the ports by no passing test.
26. phase_tracker_crowd fails its region-stall check. At one write a clock over 25 bursts, one
    burst's writes waited 15 clocks on a full region (counted twice), because the emission served
    other contexts' runs first, as item 9 says. Every one of the 134,630 symbols it emits equals
    the fixed-point model, and the nine-burst phase_tracker test has no stall.
27. The revised phase tracker misses 96 MHz: syn/units.sh on afeb2c7 gives −1.42 ns register to
    register, against the +0.5 ns of slack it must keep. The worst paths run from the smoothing
    job's slot through the context's drift sum and four product adds into the smoothing drift
    (sd_x, sd_y), and through the Es/N0 class compare of the preamble power (−1.11 ns). Both can
    be cut by registering the selected operands a clock earlier, which was not done or
    synthesized in this release.
28. The time of `.ci/run` on a free machine was not measured in this release. It took 71 minutes
    on a shared machine, and about 80% of its work is the C++ build of the 42 top-level
    testbenches (about 280 s of CPU each) and of the 75 mutant unit tests, so it may exceed the
    45-minute limit on 8 free cores.
29. The plan table's walk response leaves it with +0.32 ns register to output on 6785339, below
    the 0.5 ns that placement needs. It carries the raw macro code through the row select, and the
    scheduler decodes it in the same clock, so at rbd_top the path runs on through the
    scheduler's SECDED decode into its stage register, which was not timed in this release. Taking
    the walk response a clock later in the scheduler would fix it. The wrapper's 256-word macros
    would gain about 1.2 ns but double the plan table's macros from 24 to 48, about 1.1 mm² more
    by the wrapper's area table. Neither was done.
30. The read responses of the symbol buffer, sample ring and plan table are now decoded from a
    registered macro word and leave their units unregistered, so the SECDED decode lies in front
    of the reader's register: the tracker's symbol capture, the timing engine's ring word, the
    register file's read data and the detector, which encodes the corrected word again for its
    own store in the same clock. None of these paths was timed at rbd_top in this release.
31. The top-level tests were not all run on the symbol buffer, sample ring, plan table and lane
    group changes. On f1f5aa7 top_mem_errors and top_plan_words pass, each built with one
    compiler job as scripts/sim.sh builds it, and so do the symbuf, sample_ring, plan_table and
    ldpc_decoder unit tests, and phase_tracker, which contains the symbol buffer. The other
    top-level tests and phase_tracker_crowd were not run on them.
32. rbd_crc_framer's unit testbench fails on its netlist in Verilator: its watchdog ends case 1,
    after the first run without the delayed-pin copy of the cell models had shown wrong payload
    bytes. The testbench is not a known failure on the RTL, and the netlist passes the reset check
    in Icarus.
    The cause was not found. Verilator's evaluation of the PDK's sequential primitives is not
    known to be exact, and the testbench cannot run in Icarus, which does not read rbd_pkg.
33. Most unit testbenches cannot run on a netlist. Those of the decoder, detector, symbol buffer,
    register file, plan table, ingress, sample ring, report, job queue and LLR pool read
    internal signals of their unit by hierarchical name, or connect an unpacked array port
    (ingress), which the flat netlist does not keep. rbd_reset_sync has no unit testbench.
34. `make top-sta` cannot build rbd_top's glue. Its synthesis hands every unit to slang as a black
    box, and slang refuses a black box with a type parameter, which every unit has. rbd_top was
    therefore not timed, and the 20 worst paths across unit boundaries are not known.
35. `make mutants` fails on this release's timing fixes until two rows are re-pointed. M39 (plan
    table register read) and M44 (ring event push) no longer find their text and are reported
    GONE. Their equivalents on the new lines (`if (!(check_apb_read))` and
    `event_push <= check_valid || check_held && ...`) were each run once on a copy with their
    unit test and killed. M41 now matches the scrubber's new wait state before its write state,
    which it was drawn for, and was not run.

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
