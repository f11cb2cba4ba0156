=========================
Roanne-BDM sign-off runs
=========================

1. Runs
=======

This document gives the synthesis, timing, netlist simulation and layout runs of the block, each
with its make target and the commit it ran on. A run that did not finish is given with the point
it reached. The figures of sections 2 to 5 come from earlier releases, before the memory read
registers and the state RAMs of this release, and none of them was repeated on this release's RTL
except where a section says so.

2. Synthesis by unit
====================

``make synth-units`` synthesizes each unit of rbd_top as its own top in the stock OpenROAD flow
(Yosys with slang, IHP SG13G2, SRAM macros behind the RAM wrappers) from syn/config.mk and
syn/constraint.sdc. The LDPC decoder keeps its hierarchy. Each netlist is then timed at the slow
corner (1.08 V, 125 °C) by syn/sta.tcl in OpenROAD, after the flow's removal of ABC buffers and
gain-based buffering of high-fanout nets, with no placement and no wire parasitics. Register to
register, only data pins are timed, because resets are unbuffered before placement.

In this release syn/units.sh (the script behind ``make synth-units``) was run on 6785339, one or
two units at a time on a machine shared by eight sessions at a load of about 45. Under that load
the timing engine had not left ABC after 45 minutes and was stopped, and the run ended with the
units marked 6785339 in the following table. The other units keep the figures of their latest
earlier run, with its commit. Slacks are the worst of each path class.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (µm²)
     - Register to register (ns)
     - Input to register (ns)
     - Register to output (ns)
   * - rbd_ldpc_decoder
     - ce8af27
     - 1,079,813
     - 28,101,478
     - −0.89
     - not recorded
     - not recorded
   * - rbd_llr_pool
     - 6785339
     - 10,369
     - 9,823,523
     - +0.66
     - +4.23
     - +3.62
   * - rbd_timing
     - c853be5
     - 311,127
     - 4.74 mm²
     - +0.45
     - +0.41
     - +2.69
   * - rbd_phase_tracker
     - afeb2c7 (its branch)
     - 603,187
     - 7.84 mm²
     - −1.42
     - +0.92
     - +2.98
   * - rbd_preamble_est
     - ce8af27
     - 319,932
     - 3,570,116
     - +1.80
     - not recorded
     - not recorded
   * - rbd_preamble_detector
     - eb6e927
     - 148,850 (ce8af27)
     - 2,527,611 (ce8af27)
     - +3.81
     - +2.47
     - +2.07
   * - rbd_sample_ring
     - 6785339
     - 5,415
     - 2,514,348
     - +2.96
     - +2.55
     - +3.65
   * - rbd_symbuf
     - 6785339
     - 3,440
     - 2,491,518
     - +2.70
     - +4.43
     - +4.46
   * - rbd_demapper
     - 0708fb4
     - 214,625 (ce8af27)
     - 2,270,979 (ce8af27)
     - +1.14
     - +3.09
     - +3.22
   * - rbd_plan_table
     - 6785339
     - 4,573
     - 2,207,717
     - +3.23
     - +4.50
     - +0.32
   * - rbd_report
     - 6785339
     - 94,032
     - 1,831,327
     - +5.57
     - +2.74
     - +1.22
   * - rbd_context_mgr
     - 285c6b6
     - 82,548 (ce8af27)
     - 1,648,932 (ce8af27)
     - +4.18
     - +2.23
     - +0.93
   * - rbd_dematcher
     - 90a8a42
     - 31,907 (ce8af27)
     - 1,337,557 (ce8af27)
     - +1.45
     - +3.50
     - +1.57
   * - rbd_scheduler
     - ef21156
     - 46,257 (ce8af27)
     - 1,295,124 (ce8af27)
     - +2.61
     - +0.42
     - +0.10
   * - rbd_job_queue
     - 6785339
     - 91,637
     - 1,285,924
     - +2.85
     - +0.91
     - +5.94
   * - rbd_ingress
     - 6785339
     - 39,702
     - 726,710
     - +3.51
     - +1.76
     - +6.71
   * - rbd_crc_framer
     - 6785339
     - 7,314
     - 192,411
     - +5.62
     - +2.52
     - +3.40
   * - rbd_apb_regs
     - 6785339
     - 11,433
     - 151,909
     - +5.24
     - +2.38
     - +2.12
   * - rbd_reset_sync
     - 6785339
     - 3
     - 105
     - +9.69
     - +6.79
     - +6.77

The following table gives the worst register-to-register path of each unit that is not
self-evident from its endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst register-to-register path
   * - rbd_ldpc_decoder
     - lane group memory event after an APP macro read (ce8af27). The lane group alone gave
       +1.54 ns on 3123df4 and the layer controller +5.53 ns on 79b8ca5
   * - rbd_timing
     - ring word store bypass into the issue stage (c853be5)
   * - rbd_phase_tracker
     - slot select into the drift sums (afeb2c7). The tracker before its
       revision gave +0.61 ns on ccf9a8e
   * - rbd_symbuf, rbd_sample_ring, rbd_plan_table
     - macro read into the register of the raw code word
   * - rbd_llr_pool
     - macro read into the pool's second-stage data register

The SRAM macros have about 6.25 ns from clock to data out at the slow corner, so every path
that decodes a macro read in the clock it arrives is short of time. The symbol buffer, sample
ring and plan table now register the macro word before the SECDED decode (df39630, 1e11a3e,
0bb3d58). Each read response keeps its two-clock latency: it is decoded from that register and
leaves the unit unregistered, so the decode now lies in front of the reader's own register (the
phase tracker, the timing engine, the detector and the register file). The error events follow
one clock later, and the scrubbers take one more clock per word. On 1bcb7f1, before the change,
the three units gave +0.33 ns (symbol buffer scrub word), 0.00 ns (timing engine ring response)
and +0.15 ns (plan table error event). The plan table's register-to-output figure is its walk
response, the raw macro code that the scheduler decodes itself, and it stayed below 0.5 ns. In
this release every read response, the plan walk's included, leaves its unit from a register after
its SECDED decode, and every macro's read data is registered beside the macro, which was not
synthesized.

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

``make synth`` of rbd_top whole, with every unit kept as a module of its own, ran on bdca3cb and
finished in 1 hour 34 minutes of Yosys (peak 7.9 GB), with 2,662,017 cells and 385 SRAM macros
in 67.6 mm². The cells of each unit are given in the README against the architecture's budgets.
The flow's own post-synthesis timing report, taken before any buffering, is not a sign-off figure.

3. Timing of rbd_top
====================

``make top-sta`` (syn/top_sta.sh and syn/top_sta.tcl) times the hierarchical netlist of
``make synth`` in OpenROAD STA at the slow and fast corners with the unchanged
syn/constraint.sdc. As in the unit runs, the ABC buffers are removed and high-fanout nets are
buffered by gain, with no placement and no wire parasitics, and only register data pins are
timed. It reports cells and area by unit, the worst slack and total negative slack of each path
class at both corners, and the 20 worst paths that cross a unit boundary. A negative slack in
any class fails the target.

The target ran once on the netlist of bdca3cb. The script's file was edited while the run read
it, so the run stopped with a Tcl error after its last figure, and the summary step did not run.
The figures it had printed are given in the following table, in ns.

.. list-table::
   :header-rows: 1

   * - Path class
     - Slow, setup
     - Slow, hold
     - Fast, setup
     - Fast, hold
   * - Register to register
     - 71 endpoints fail, TNS −75.67
     - 14,710 endpoints fail, TNS −9,242.9
     - met
     - 15,325 endpoints fail, TNS −4,271.5
   * - Input to register
     - met, +2.42
     - met, +0.05
     - met, +5.08
     - met, +0.02
   * - Register to output
     - met, +6.49
     - met, +0.04
     - met, +6.78
     - 111 endpoints fail, WNS −0.10, TNS −10.74

The worst slack of a failing class is not given, because that run read it from a path that was
not the worst, and the script now takes the worst failing path. Every path that crosses a unit
boundary meets setup at the slow corner, the worst with +2.29 ns (detector to sample ring). The
hold failures are expected before the clock tree and the flow's hold repair, which this run does
not have, and the worst crossing hold path (estimator fetch address into the detector's window
store macro) has −0.23 ns at the fast corner. The 71 setup failures lie inside units and were not
analysed further in this release.

4. Gate-level check
===================

``make gate`` (scripts/gate_check.sh) simulates the netlist of ``make synth`` (SYN_NETLIST), in
which every unit of rbd_top is a module of its own, with the PDK's standard cell models and the
project's SRAM macro models (dv/gate/rbd_sram_models.v). Builds and runs of rbd_top take a machine
slot first. The target runs the following checks and fails unless every one of them ran and
passed:

- The cell models. Every cell kind that the Icarus build of rbd_top writes inline must equal its
  PDK model for 0, 1 and X inputs, and a shift register of flip-flop cells must match its
  behavioural twin in Icarus, inline in Icarus and in Verilator.
- A reset check of rbd_top in Icarus Verilog 13, where every register and macro word starts as X.
  A generated testbench (dv/gate/reset_tb.py) holds the data inputs low, asserts rst_n for 16
  clocks and releases it. From the second clock after the release it checks in every clock that
  every control output (every one-bit output and every valid, ready, free, busy, done, lost,
  error, irq, full and empty bus) is known, until ``s_axis_tready`` is high and for 2,000 clocks
  after that. The check fails when ``s_axis_tready`` is still low 20,000 clocks after the
  release. The memory sweep holds ``s_axis_tready`` low for 8,192 clocks and a few more, so the
  check covers the clocks in which the block leaves reset and the first outputs that follow
  swept state. A one-bit payload output is checked only while its valid is high, which covers a
  field beside its valid (report_rd_status beside report_rd_valid) and an AXI4-Stream sideband
  signal (m_axis_tlast beside m_axis_tvalid).
- The CRC framer's own testbench from dv/unit on the framer's module of the netlist
  (dv/gate/netlist_part.py), in Verilator.
- top_qpsk_clean on rbd_top's netlist in Verilator. The shared testbench is built from
  dv/top/tb_top.f and run with +TEST=top_qpsk_clean. The netlist's top is renamed and held in a
  wrapper of rbd_top's name (dv/gate/top_wrapper.py), which declares the internal streams that
  the environment reads by name and the job queue's ports. The build's copy of tb_top.sv
  instantiates this test alone, because other tests read memory arrays and unit internals that
  a netlist does not keep.

Verilator builds and runs a testbench with the flags and plusargs of scripts/sim.sh. It has two
states, so every register starts from a seeded random value instead of X. It ignores specify
blocks, which in the PDK's models drive the delayed clock, data and reset pins of the sequential
cells, so dv/gate/verilator_cells.py writes a copy of the models in which each delayed pin follows
its pin. Verilator 5.052 evaluates the sequential primitives with zero delay in no fixed order, so
the copy also delays the output of every flip-flop and latch primitive by 10 ps.

``make gate`` ran on the netlist of ``make synth`` of rbd_top on bdca3cb (2,661,632 cells), which
is the RTL before the framer change of 3c575c6, with the check scripts of 26459f5. The following
table gives its results. The target fails.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Cell models (four checks)
     - passed
   * - Reset check of rbd_top (Icarus)
     - passed, 7 control outputs known over 10,194 clocks, ``s_axis_tready`` high at clock 8,195
       after the release of rst_n
   * - CRC framer testbench on its module (Verilator)
     - failed as its RTL of that commit fails: 79 clocks for the run of 40 status words, which
       the framer change of 3c575c6 brings to 40
   * - top_qpsk_clean on rbd_top (Verilator)
     - not built. The wrapper was written, and Verilator was killed by the machine's
       out-of-memory handler at 10.9 GB about a minute into the build

Before that run, the reset check was tried on three small Yosys netlists with a sweep counter in
front of ``s_axis_tready``. It passed with a 300-clock sweep, failed when an output followed a
register without reset once the sweep had ended, and failed on a 30,000-clock sweep. The build
of top_qpsk_clean from the shared testbench passed with the RTL of rbd_top in place of the wrapper
and netlist.

An earlier form of the target simulated the netlist of each unit from ``make synth-units``, with a
reset check that ended 202 clocks after the release of rst_n. The following table gives its
results.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Reset check (Icarus)
     - Own testbench (Verilator)
   * - rbd_job_queue on 6785339
     - 91,637
     - passed, 3 control outputs known in 200 clocks
     - not built, the testbench reads the queue's count by hierarchical name
   * - rbd_llr_pool on 6785339
     - 10,369
     - passed, 7 outputs
     - not built, reads the bank generate blocks
   * - rbd_symbuf on 6785339
     - 3,440
     - passed, 7 outputs
     - not built, reads write_code
   * - rbd_apb_regs on 6785339
     - 11,433
     - passed, 9 outputs. On 90eefd5 it failed on report_rd_status, a field of the report read
       request, unknown while report_rd_valid is low
     - not built, reads mem_lost_count
   * - rbd_plan_table on 6785339
     - 4,573
     - passed, 12 outputs
     - not built, reads the scrubber's state
   * - rbd_ingress on 6785339
     - 39,702
     - passed, 4 outputs
     - not built, connects an unpacked array port (sample_count) that the netlist flattens
   * - rbd_sample_ring on 6785339
     - 5,415
     - passed, 6 outputs
     - not built, reads the RAM wrapper
   * - rbd_crc_framer on 6785339
     - 7,314
     - passed, 6 outputs. A trial run before the payload rule failed on m_axis_tlast while
       m_axis_tvalid was low
     - built, fails: the watchdog ends case 1
   * - rbd_report on 6785339
     - 94,032
     - passed, 9 outputs
     - not built, sets the STREAM_DEPTH parameter, which the netlist does not have
   * - rbd_reset_sync on 6785339
     - 3
     - not run, the generator refuses it because its ports are not clk and rst_n, which the
       target counts as a failure
     - not run, no unit testbench
   * - The other 9 units
     - 
     - not run, no netlist on this release's commit (Synthesis by unit)
     - not run
   * - rbd_top
     - 
     - not run, no glue netlist 
     - top_qpsk_clean and top_reset not run

The unit testbenches ran in one ``make gate`` on 90eefd5 with one build job. The reset checks in
the table ran on d8b7798, which extends the payload rule from stream sideband signals to request
fields. Every netlist is that of ``make synth-units`` on 6785339.

The framer's failure on 90eefd5 came from the cell models of that run, in which the flip-flop
primitives switched with zero delay, so that in Verilator a flip-flop could take the value that
the flip-flop before it loaded at the same edge. The framer's module of the netlist of
``make synth`` of rbd_top on bdca3cb was run with the testbench of that commit. With the models of
90eefd5 the watchdog ends case 1, as in the table, and with the models of this release, which delay
every flip-flop output by 10 ps, the testbench passes. With the testbench of this release the same
netlist passes the traffic part and takes 79 clocks for the run of 40 status words, as its RTL did
before the framer took a status word in the clock its status beat leaves. The framer's netlist of
``make synth SYN_TOP=rbd_crc_framer`` on 3c575c6 (7,233 cells, 191,690 µm²) passes the testbench of
this release, with the 40 status words in 40 clocks.

5. Layout
=========

No layout was finished in this release. The sample ring, symbol buffer, plan table, scheduler
and dematcher were laid out one at a time from main at 0b40824. ``make pnr`` now lays out every
unit of syn/units.txt, or those named in ``PNR_UNITS``, one after another in the synthesis slot,
and fails for a name that is not a unit.
Two attempts were made on the sample ring (5,524 cells and 16 dual-port 512 x 32 SRAM macros of
685 x 220 um, each with about 190 pins on each long edge), as the following table gives.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Settings
     - Result
   * - 1
     - CORE_UTILIZATION 40, PLACE_DENSITY 0.60, platform macro halo of 40 um
     - Placed and clock tree built. Global routing did not converge: 3,000 to 12,000 congested
       cells per overflow iteration after 85 minutes, all at the macros' pin rows, so the run
       was stopped
   * - 2
     - CORE_UTILIZATION 25, PLACE_DENSITY 0.50, MACRO_PLACE_HALO 40 x 100 um (wider channels
       along the pin rows)
     - Global routing converged with no overflow (10.3% of the routing resource used, 6.77 m of
       wire). After global routing the slow-corner setup WNS is −5.37 ns and the TNS −604.9 ns,
       on the path from a macro read (6.75 ns from its clock) through about 2 ns of wire buffers
       across the macro array, the row multiplexer and the SECDED decode into the timing
       engine's ring response register. Detailed routing reached its third iteration with 4,962
       violations and was stopped at the release, not finished

``make pnr-report`` (syn/pnr_report.py) reads a finished run's reports into a table of area,
utilization, setup and hold WNS and TNS at each corner (the routed design timed again per corner
with the flow's extracted parasitics), DRC and antenna counts and power. It fails on a missing report or section, on a negative setup
or hold WNS at either corner, on a DRC or antenna count above zero and on an unrouted net. It has
not yet been run on a finished layout.

Both attempts ran on 0b40824, before the sample ring registered its macro word ahead of the
SECDED decode (1e11a3e). That change takes the decode out of the failing path, but the macro read
and the wire across the array alone take about 9 ns of the 10.42 ns clock, so the laid-out ring
is not expected to meet setup without a further register at the macro outputs of each row. A
layout of the current RTL was not started, because it could not finish within the session.

rbd_top was not laid out. Its units sum to 2.7 million cells at synthesis. At the rate of about
30,000 cells routed an hour expected on this machine a whole layout would take about 90 hours,
and the sample ring alone, with 5,524 cells, did not leave global routing in 85 minutes.
