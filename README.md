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
- Every outcome and reason at the ports, a per-job watchdog, plan swaps at the superframe pulse,
  and SECDED with error logging in every memory, the per-context state RAMs included.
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
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on each unit top and on rbd_top |
| test | Every unit test (dv/unit) and every top-level test (dv/top), the latter from one shared build of rbd_top chosen by +TEST |
| elab | Yosys (read_slang) over the design, failing on a latch, loop, undriven or multiply driven net |
| mutants | Every deliberate test bug of dv/mutants/mutants.tsv, each applied to a copy and run against its unit test, and the equivalence check of every row that survives |
| formal | SymbiYosys proofs of the job queue and the context manager, outside CI |
| coverage | Line, branch and toggle coverage and the covergroups over every test, outside CI |
| load, accuracy | Requirement target 1, and targets 2 and 3 with the model twins, outside CI |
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
| Unit and top-level tests | all pass but the listed known failures | UNITTESTS | `make test`, TESTCOMMIT |
| Target 1, late bursts, 16 carriers of 256-bit 16APSK 2/3 at 3 Msym/s and 12.8 dB, 448 bursts | none late | 0 late, 447 decoded and 1 not converged, every stage of every burst equal to the fixed twin, largest outcome latency 4,299 clocks | `make load`, 9ed2281 |
| Target 2, implementation loss at 1% PER, QPSK 1/3, 1,536 bits, random offsets | under 0.5 dB | 0.13 dB (95% interval −0.00 to 0.27 dB), 4,096 bursts through rbd_top | `make accuracy`, 51f6499 |
| Target 2, implementation loss at 1% PER, 16APSK 2/3, 1,536 bits, random offsets | under 0.5 dB | 0.14 dB (95% interval 0.01 to 0.21 dB), 6,144 bursts through rbd_top | `make accuracy`, 51f6499 |
| Target 3, missed detection at the QPSK 1/3 1% point | under 1% | 7 of 3,072 (0.23%, 95% upper bound 0.43%) | `make accuracy`, 51f6499 |
| Target 3, false detection on empty slots at the same point | under 0.1% | 0 of 3,072 (95% upper bound 0.097%) | `make accuracy`, 51f6499 |
| Target 4, largest outcome latency after the burst end, over every top-level test | under 20,000 clocks | 15,005 clocks (top_slow_edges, output held) | `make test`, 9ed2281 |
| Mutants, every row of the table | every one killed or proved equivalent, at most two waived | MUTANTS | `make mutants`, MUTCOMMIT |
| Formal proofs of the job queue and context manager | proven | FORMAL | `make formal`, FORMALCOMMIT |
| Line and branch coverage of every module | at least 90% | COVERAGE | `make coverage`, COVCOMMIT |
| Cells of each unit at synthesis | the architecture's budgets | SYNTH | `make synth-units`, `make synth` |
| `.ci/run` on a clean clone, 8 cores and 2 cores | under 30 and 120 minutes | CITIME | `.ci/run` |

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason. Tests
listed in `dv/known_failures.txt` fail and do not fail CI.

KNOWNISSUES

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
