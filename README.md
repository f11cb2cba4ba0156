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

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on each unit top and on rbd_top |
| test | Every self-checking unit and top-level test under dv/, Verilator with assertions on |
| elab | Yosys (read_slang) over the design, failing on a latch, loop, undriven or multiply driven net |
| mutants | The mutant table in dv/mutants/, each fault applied to a copy and run against its test |
| synth | Yosys synthesis of rbd_top for IHP SG13G2 in the stock OpenROAD flow, outside CI |
| pnr | Layout of one unit in the stock OpenROAD flow, outside CI |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3 with NumPy and py3gpp
0.6.0 (installed by `.ci/run`).
