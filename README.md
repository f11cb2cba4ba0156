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
| doc/interface.rst | Ports, time base, plan, burst format, code, outcomes, registers |
| doc/architecture.rst | Units, streams, contexts, memories and budgets as built |
| doc/design_review.rst | Faults found in the plan, their fixes and their coverage |
| sw/rbd_regs.h | Register header for software |

## Features

The following work in this release, each shown by the tests named in the results below:

- every unit of the receive chain, context-multiplexed for 16 carriers and 64 contexts, wired in
  `rbd_top` with nothing tied off
- one carrier of QPSK rate 1/3 at 3 Msym/s from samples to decoded payloads, clean and at 3 dB with
  timing and frequency offsets, empty slots ending with no burst, plan swaps and reset in traffic
- detection over ±8 symbols and ±5% frequency, data-aided frequency, timing and phase
- Farrow interpolation with Gardner tracking, pilot phase tracking with slip repair, max-log
  demapping for QPSK, 8PSK and 16APSK
- NR base graph 2 decoding for all 18 lifting sizes in four lane groups, bit-exact with the
  fixed-point reference model
- SECDED on every RAM, scrubbing, ownership checks, single outcome commit, watchdog and kill

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on each unit top and on rbd_top |
| test | Every self-checking unit and top-level test under dv/, Verilator with assertions on |
| elab | Yosys (read_slang) over the design, failing on a latch, loop, undriven or multiply driven net |
| formal | SymbiYosys proofs of the job queue and the context manager, and eqy proofs of equivalent mutants |
| mutants | The deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy and run against its test |
| synth | Yosys synthesis of rbd_top for IHP SG13G2 in the stock OpenROAD flow, outside CI |
| pnr | Layout of one unit in the stock OpenROAD flow, outside CI |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, the IHP SG13G2 PDK
(its SRAM models for the RAM test), and Python 3 with NumPy, SciPy and py3gpp 0.6.0 (installed by
`.ci/run`). On 8 cores shared with other jobs, `make lint test elab formal` took 29 minutes (the
sby proofs only) and `make mutants` 5 minutes.

## Measured results

The figures below were measured in this release by the make target named in each row. Targets
are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Top-level tests: one QPSK 1/3 carrier clean (3 bursts), at 3 dB with offsets (4 bursts), empty slots, plan swaps, reset in traffic | all pass | all pass | `make test` (top_*) |
| Unit and top-level tests | all pass | 32 passed, 0 failed | `make test` |
| Formal: context ownership and commit, job queue order (2 contexts) | proven | proven, kill and dispatch bounded at depth 17, progress bounded | `make formal` |
| Mutants: 31 rows (one dropped when its line changed) | every one killed or proved equivalent | 24 killed, 4 proved equivalent by eqy, 3 open | `make mutants`, `make formal` |
| False detection on empty windows, detector unit | under 0.1% | 2 of 3,585 (0.056%) | `make test TESTS=preamble_detector` |
| Missed detection at Es/N0 −0.5 dB, ±8 symbols, ±5%, detector unit | under 1% | 9 of 1,600 (0.56%) | `make test TESTS=preamble_detector` |
| Timing error variance at −0.5 dB | under 2 × MCRB | 1.28 × MCRB | `make test TESTS=preamble_est` |
| Phase error variance at −0.5 dB | under 2 × MCRB | 1.58 × MCRB | `make test TESTS=preamble_est` |
| Decoder clocks per iteration, 16APSK 2/3 256 bits (Zc 36) | 68 | 72.0 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, 16APSK 2/3 1,536 bits | 75 | 81.4 | `make test TESTS=ldpc_decoder` |
| Decoder clocks per iteration, QPSK 1/3 1,536 bits | 162 | 181.8 | `make test TESTS=ldpc_decoder` |
| Setup slack after synthesis, slow corner, 96 MHz: rbd_cordic_rotate, rbd_cordic_vector, rbd_reciprocal | ≥ 0 | +3.38 ns, +3.45 ns, +4.68 ns | `make synth SYN_TOP=<module>` |

Not measured in this release: targets 1, 2 and 4 of the requirements (no late burst at full load,
implementation loss, outcome latency at full load), target 3 at the top level and at the QPSK 1/3
1% packet-error point, synthesis of `rbd_top`, any completed layout, and the gate-level check.

## Known issues

Each line is an open defect, a missed target or a feature not yet built, with its reason.

1. The decoder iteration takes 6% to 12% more clocks than the bound of 1.25 times the active
   circulants plus 10, because a layer waits for the previous layer's write-back of shared
   columns. Forwarding the updated APP values into the next layer is not built.
2. Targets 1, 2 and 4 are not measured and target 3 is measured at unit level only. The long
   top-level runs (16 carriers at full load, PER sweeps) are designed in `dv/gen/rbd_targets.py`
   but not run.
3. Top-level tests not yet written: 16 carriers of short 16APSK bursts (R1), 16 long QPSK bursts
   ending together (R2), 0.25 Msym/s bursts at the window edges with a stalled output (R3), a
   silent carrier and a skipped slot (R6), kills against CRC passes on a stalled output (R7), and
   the corner cases of the requirements (cycle slip, back-to-back bursts, plan swap with 16 bursts
   in flight, iteration budget exhausted) at the top level.
4. `make coverage` is not built, and the gate-level check from X in Icarus is not run.
5. `make synth` has not been run on `rbd_top`. The layout of `rbd_reciprocal` was stopped in
   detailed routing, and that of `rbd_ram_2p` stopped at clock-tree hold repair (maximum buffer
   count reached).
6. CI runs past its ten-minute and half-hour aims: `make elab` of `rbd_top` took about 12 minutes
   and the decoder unit test about 3 minutes, on a loaded machine.
7. Memory error events are dropped without a count when a unit's small event queue is full (plan
   table, ring, LLR pool, and the decoder's single holding register).
8. The detector's descriptor table has no SECDED, and window-store errors are claimed but not
   logged as memory events.
9. The preamble estimator needs about 212 clocks per burst against the 90 of the budget, so with
   16 windows completing together the last burst starts about 178 symbols behind the ring's
   write pointer, within the 256-symbol ring.
10. The timing engine serves one context every 10 clocks, not 8, and the phase tracker measures
    one pilot block per context at a time in about 25 clocks, so catching up after a late start
    is slow.
11. `rbd_phase_tracker.sv` and `rbd_timing.sv` hold about 650 lines of logic each, past the
    600-line split guideline.
12. A context waiting for an LLR region holds up the dematcher's chunk writes for every context.
13. The scheduler does not log single-bit plan errors that it corrects during the walk.
14. Watchdog arming and the stall check of started contexts scan one context per clock, so an
    action can come up to 64 clocks late. The scan covers all 64 context numbers whatever
    NUM_CONTEXTS is.
15. The job queue clears a context's kill mark only when its next instance is armed. A job that
    arrived before its instance was armed could be dropped by a stale mark (no trace shows it).
16. The ring holds whole four-sample words only. The flush of a partial word at a burst end is not
    built, so a carrier that stops mid-word leaves up to 3 samples unreadable.
17. The error log is cleared only by reset.
18. Untested paths: the timing engine's ring ECC claim, errors in the decoder's check message
    memory and output reads, and a kill during a decoder load or output.
19. Formal proofs run at 2 contexts. The job queue's kill and dispatch properties are bounded at
    depth 17, and both progress properties are bounded. Yosys reads the units with SYNTHESIS
    defined, so the units' own assertions are not in the proofs.
20. The detection threshold meets both detection targets only for a detection factor of about
    4.4 to 5.0 (UQ4.4 70 to 80).
21. Mutants M14 and M30 (LDPC lane group and shift network) survive their test. Both look
    equivalent (extra reads whose data is never used, and a generate copy whose writes fall
    outside the arrays), but their eqy proofs did not finish. Mutant M32 (the demapper's first
    stage valid out of reset) survives the demapper test, and no check yet shows whether it can
    reach the outputs. All three are listed in `dv/mutants/open.tsv` and do not fail CI.
22. RAM wrapper assertions are not gated by reset, so a random state before the first clock can
    fire them when the testbench gives reset no falling edge.
23. slang reports sign-compare and useless-cast warnings in `rbd_ram_2p` when it is built with the
    SG13G2 macros, a build that `make lint` does not read.
24. The top-level tests program a detection factor of 12.0, not the reset value of 4.5625 that the
    detector's calibration gives, so they do not exercise the calibrated threshold.

## Tool notes

py3gpp 0.6.0's `nrLDPCEncode` selects the wrong shift set for base graph 2 with Zc of 64 and below.
The test generators call its encoder core with the set index of 3GPP TS 38.212, Table 5.3.2-1,
and check every codeword against the base graph.
