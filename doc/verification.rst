============================
Roanne-BDM verification runs
============================

1. Runs
=======

This document gives the coverage, mutant and proof runs of the block, each with its make target
and the commit it ran on. The tests themselves are described in the architecture's verification
section, and the proofs in formal/README.md.

2. Coverage
===========

``make coverage`` builds every unit and top-level test with Verilator line, branch and toggle
coverage and the covergroups of dv/env/rbd_tb_cover.sv, runs it, merges the coverage files with
verilator_coverage and prints the line, branch and toggle figures of every module of rbd_top.
The covergroups are bound into the top-level environment and sampled from rbd_top's ports.
Outcomes are sampled both from the output stream and from reads of the status FIFO, because a
status word dropped from a held stream (STREAM_LOST) reaches only the FIFO. The figures are read
from the merged file, because Verilator's ``get_coverage()`` returns 0. ``COVERAGE_LAUNCH`` is put
in front of each top-level build (for example a script that holds a machine slot or a lock), and
``COVERAGE_REPORT_ONLY=1`` reports the results already in the build folder. A test that finished on
the same rtl and dv trees and the same scripts/coverage.sh is not run again, so a stopped run is
resumed by giving the same command. ``COVERAGE_FRESH=1`` runs every test again.

The target fails on a test without a build, coverage file or result, a wall-clock time-out, a
failing test that is not a listed known failure, a line of the coverage file that is not parsed,
a module of rbd_top with no coverage point, a module with always blocks but no line points, and a
run with top-level tests but no covergroup bin. A module that contains only assignments and
instances has no line points and is reported as such (the SECDED coders and the SRAM cell
wrappers). Functions that run only during elaboration are kept out of coverage by a `verilator
coverage_off` pragma that gives this reason. These are the table builders of the SECDED coders,
CORDICs, reciprocal and demapper, and the macro shape choice of the RAM wrappers.

Verilator 5.052 does not count a case arm that ends in ``return``, which was reproduced in a
20-line module. The case functions that the design calls at run time (the scheduler's lifting
size and ring ratio, the demapper's bits per symbol) therefore assign in each arm and return
once. Written with a return in each arm, they held the scheduler at 76.7% line coverage in the
previous release. A function called only with constant arguments is folded by Verilator and has
no line points at all.

The coverage build splits every generated function at 500 statements. In one piece, the coverage
set-up function of an rbd_top build holds about 13,000 calls and gcc was still compiling it after
20 minutes. With the split, a top-level build takes about 4 minutes at two jobs.

The figures below come from one run of scripts/coverage.sh (the script of ``make coverage``) on
4cdb861, from a clone of that commit, while the machine ran at a load of 30 to 48 on 8 cores.
The top-level tests and the unit tests ran as two streams of one test each, with top-level
builds held to one at a time by a lock. A top-level build took 16 to 20 minutes and a unit
build 1 to 9 minutes. All 28 unit tests and 4 of the 42 top-level tests (top_counters,
top_silent_carrier, top_log_order and top_ring_overrun) ran. The top-level stream was stopped
at 13:28 UTC, because its next build could not finish before the deadline of the run. The other
38 top-level tests were not run, so ``make coverage`` fails on this run with a missing result for
each of them. On the previous release's quieter machine a top-level test
took about 4.5 minutes of build and run time at two jobs, so the 38 need about 3 hours in one
build stream, and at this run's load about 12 hours.

top_ring_overrun and phase_tracker_crowd are listed known failures, and both ended in ``$fatal``,
which aborts the simulation before Verilator writes its coverage file. Neither counts in the
figures, and ``make coverage`` fails on each with a missing coverage file. Raising Verilator's
error limit does not help, because ``$fatal`` stops at any limit.

The merged figures of every module are given in the following table. A point is a Verilator line
or branch point summed over every instance and test.

.. list-table::
   :header-rows: 1

   * - Module
     - Line points
     - Branch points
   * - rbd_reset_sync
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - rbd_sram_1p_cell
     - no line points
     - no branches
   * - rbd_sram_2p_cell
     - no line points
     - no branches
   * - rbd_ram_1p
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - rbd_ram_2p
     - 5 of 5 (100.0%)
     - 10 of 10 (100.0%)
   * - rbd_secded_enc
     - no line points
     - no branches
   * - rbd_secded_dec
     - no line points
     - no branches
   * - rbd_fifo
     - 5 of 5 (100.0%)
     - 18 of 18 (100.0%)
   * - rbd_rr_arbiter
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - rbd_cordic_vector
     - 9 of 9 (100.0%)
     - 11 of 12 (91.7%)
   * - rbd_cordic_rotate
     - 12 of 12 (100.0%)
     - 17 of 20 (85.0%)
   * - rbd_reciprocal
     - 8 of 8 (100.0%)
     - 8 of 8 (100.0%)
   * - rbd_ingress
     - 33 of 33 (100.0%)
     - 65 of 66 (98.5%)
   * - rbd_sample_ring
     - 19 of 19 (100.0%)
     - 20 of 20 (100.0%)
   * - rbd_plan_table
     - 24 of 24 (100.0%)
     - 38 of 38 (100.0%)
   * - rbd_scheduler
     - 91 of 91 (100.0%)
     - 56 of 56 (100.0%)
   * - rbd_region_pool
     - 21 of 21 (100.0%)
     - 34 of 34 (100.0%)
   * - rbd_context_mgr
     - 50 of 50 (100.0%)
     - 66 of 66 (100.0%)
   * - rbd_llr_pool
     - 33 of 33 (100.0%)
     - 38 of 38 (100.0%)
   * - rbd_dematcher_place
     - 21 of 21 (100.0%)
     - 46 of 46 (100.0%)
   * - rbd_dematcher_tail
     - 20 of 21 (95.2%)
     - 18 of 18 (100.0%)
   * - rbd_dematcher_writer
     - 26 of 27 (96.3%)
     - 23 of 24 (95.8%)
   * - rbd_dematcher
     - 2 of 2 (100.0%)
     - 16 of 16 (100.0%)
   * - rbd_job_queue
     - 54 of 55 (98.2%)
     - 90 of 98 (91.8%)
   * - rbd_symbuf
     - 24 of 25 (96.0%)
     - 39 of 40 (97.5%)
   * - rbd_demapper_metrics
     - 26 of 27 (96.3%)
     - 14 of 18 (77.8%)
   * - rbd_demapper_llr
     - 68 of 68 (100.0%)
     - 46 of 60 (76.7%)
   * - rbd_demapper
     - 51 of 52 (98.1%)
     - 49 of 60 (81.7%)
   * - rbd_phase_tracker_measure
     - 17 of 17 (100.0%)
     - 26 of 26 (100.0%)
   * - rbd_phase_tracker_drift
     - 8 of 8 (100.0%)
     - 22 of 22 (100.0%)
   * - rbd_phase_tracker_setup
     - 50 of 52 (96.2%)
     - 75 of 76 (98.7%)
   * - rbd_phase_tracker_smooth
     - 31 of 31 (100.0%)
     - 38 of 38 (100.0%)
   * - rbd_phase_tracker_emit
     - 71 of 71 (100.0%)
     - 76 of 76 (100.0%)
   * - rbd_phase_tracker_output
     - 2 of 2 (100.0%)
     - no branches
   * - rbd_phase_tracker
     - 4 of 4 (100.0%)
     - 18 of 18 (100.0%)
   * - rbd_timing_farrow
     - 8 of 8 (100.0%)
     - 4 of 4 (100.0%)
   * - rbd_timing_loop
     - 8 of 8 (100.0%)
     - 10 of 10 (100.0%)
   * - rbd_timing_fetch
     - 18 of 18 (100.0%)
     - 24 of 24 (100.0%)
   * - rbd_timing_gain
     - 10 of 10 (100.0%)
     - 14 of 16 (87.5%)
   * - rbd_timing_output
     - 4 of 4 (100.0%)
     - 12 of 12 (100.0%)
   * - rbd_timing
     - 22 of 22 (100.0%)
     - 34 of 34 (100.0%)
   * - rbd_det_correlator
     - 27 of 27 (100.0%)
     - 26 of 26 (100.0%)
   * - rbd_det_threshold
     - 5 of 5 (100.0%)
     - 12 of 12 (100.0%)
   * - rbd_det_search
     - 13 of 13 (100.0%)
     - 16 of 16 (100.0%)
   * - rbd_det_events
     - 10 of 10 (100.0%)
     - 12 of 12 (100.0%)
   * - rbd_preamble_detector
     - 41 of 42 (97.6%)
     - 106 of 108 (98.1%)
   * - rbd_est_lag_corr
     - 8 of 8 (100.0%)
     - 7 of 8 (87.5%)
   * - rbd_est_tap_corr
     - 12 of 12 (100.0%)
     - 10 of 10 (100.0%)
   * - rbd_est_vector
     - 17 of 17 (100.0%)
     - 16 of 16 (100.0%)
   * - rbd_est_fine
     - 13 of 14 (92.9%)
     - 30 of 30 (100.0%)
   * - rbd_preamble_est
     - 42 of 45 (93.3%)
     - 91 of 98 (92.9%)
   * - rbd_crc_framer
     - 22 of 24 (91.7%)
     - 52 of 52 (100.0%)
   * - rbd_report
     - 28 of 28 (100.0%)
     - 56 of 56 (100.0%)
   * - rbd_apb_regs
     - 80 of 82 (97.6%)
     - 53 of 54 (98.1%)
   * - rbd_ldpc_rotate
     - 5 of 5 (100.0%)
     - no branches
   * - rbd_ldpc_shift_net
     - 5 of 5 (100.0%)
     - no branches
   * - rbd_ldpc_group
     - 50 of 50 (100.0%)
     - 85 of 88 (96.6%)
   * - rbd_ldpc_ctrl
     - 4 of 4 (100.0%)
     - 40 of 40 (100.0%)
   * - rbd_ldpc_loader
     - 16 of 17 (94.1%)
     - 32 of 32 (100.0%)
   * - rbd_ldpc_output
     - 13 of 14 (92.9%)
     - 22 of 22 (100.0%)
   * - rbd_ldpc_decoder
     - 35 of 35 (100.0%)
     - 60 of 60 (100.0%)
   * - rbd_top
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)

Every module reaches 90% of its line points. The uncovered line and branch points are listed by
the run in uncovered.txt in its build folder. Its line points are apb_regs 309 and 331,
crc_framer 187 and 289, demapper 366, demapper_metrics 157, dematcher_tail 99, dematcher_writer
222, est_fine 195, job_queue 545, ldpc_loader 249, ldpc_output 253, phase_tracker_setup 476 and
477, preamble_detector 521, preamble_est 288, 296 and 542, and symbuf 187. They were not
examined on this run. In the previous release the same lines of the apb_regs, crc_framer,
demapper, demapper_metrics, ldpc_loader, ldpc_output and symbuf were default arms of state cases,
line 521 of the detector clamped the first eligible hypothesis, and the three estimator lines
took a kill while the estimator read its window, waited to claim or emitted its fine estimate.
Toggle figures cover buses of up to 256 bits only.

The covergroup figures of the same run are given in the following table. Most bins are empty
because only four top-level tests ran, so they are not listed one by one.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Note
   * - Outcome crossed with reason
     - 6 of 23
     - Slot missed is hit (top_silent_carrier). Late with ring overrun is now also sampled from
       status FIFO reads, but its test lost its coverage file
   * - Carrier
     - 4 of 16
     - 
   * - Modulation, code rate index and their cross
     - 1 of 3, 1 of 9 and 1 of 27
     - 
   * - Lifting size
     - 1 of 18
     - 
   * - Payload size (32, 33 to 95, 96 to 128, 129 to 191, 192 bytes)
     - 1 of 5
     - 
   * - Lane group span (alone, pair, all four)
     - 1 of 3
     - 
   * - Plan swap request after the superframe pulse
     - 1 of 4
     - 
   * - Superframe pulse after a plan swap request
     - 2 of 4
     - 
   * - Error log memory (6 bins), kind (2) and their cross (12)
     - 3, 2 and 5
     - Symbol buffer uncorrectable is hit (top_log_order). Ring, both kinds, and decoder
       correctable have no stimulus: top_ring_error does not read the error log, and every
       decoder fault of the top-level tests is a double-bit error
   * - Interrupt source
     - 4 of 6
     - The uncorrectable interrupt is hit (top_counters). Error log and overflow come from tests
       that were not run

In the previous release, with 19 top-level tests, 130 of 138 bins were hit.
Code parameters are found through the terminal of the latest plan entry that named it, so a
terminal that two entries use with different codes is counted with the later one.

3. Mutants
==========

The mutant table (dv/mutants/mutants.tsv) holds 87 deliberate test bugs, each a one-line fault
that ``make mutants`` applies to a copy of the design and runs against the unit test its row
names. A row that survives its test counts as equivalent only when its equivalence check (eqy,
Yosys's equivalence commands or SymbiYosys, in dv/mutants/equiv and formal/equiv) runs in the
same ``make mutants`` and passes. Every other survivor fails the target, unless it is one of at
most two waived rows (dv/mutants/waivers.tsv), each with its reason. The table's header says how
each group of rows was drawn, restored or re-pointed.

M28 and M66 change no output of the estimator, and each is proved so in ``make mutants``. M28 runs
the fetch's group loop once more, which writes one place past the ends of the fetch windows.
Its check (dv/mutants/equiv/m28_preamble_est_fetch_bound.ys) compares the two estimators with
Yosys's equivalence commands, with the correlators, the CORDIC and the fine timing as black boxes
that both sides share once their inputs are proved equal. M66 lets the tap correlator's phasor
count and angle run on after the last of the 64 phasors and outside a run, where no phasor is
issued, and the next set-up clears them. Its SymbiYosys check proves by k-induction that the
original and mutated correlators, started from reset in the same state register by register,
give the same outputs under a model of the estimator's taps state. A further task proves that
the estimator keeps to that model.

Rows M86 to M90 restore the survivors M03, M05, M10, M19 and M35, which had left the table when
their lines were rewritten. M03 and M19 keep their own lines, and M05, M10 and M35 sit on the
lines that now do their jobs in the phase tracker (the LLR region request and the drift sum).
When the timing engine, phase tracker, demapper, estimator and memories were rewritten for their
state RAMs and macro read registers, eleven rows lost their lines and were re-pointed with the
same faults to the lines that now do their jobs, and seven rows whose text also sits on a nearer
line with another job were given the lines of their own statements. The runs made on the
rewritten RTL are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Rows
     - Result
     - Run
   * - The eleven re-pointed rows
     - Ten killed by their unit tests. M28 survives its test, and the whole-table run below
       proves it equivalent
     - ``make mutants`` with ``MUTANT_IDS``, on the integration of this release
   * - The other 30 rows in the rewritten files
     - 25 killed, M73 proved equivalent by its eqy check, M56 waived. M01 and M25 proved
       equivalent after their checks were given the package that the RAM wrappers now read. M66
       survives its test, and the whole-table run below proves it equivalent
     - same
   * - M01, M25 and M79 equivalence checks
     - equivalent (336 s, 365 s and 249 s)
     - ``scripts/mutants_equiv.sh`` on the same tree
   * - The whole table before the rewrite
     - 72 killed, 11 proved equivalent, M48 and M56 waived, no other survivor
     - ``make mutants`` on e4f11c2, 40 minutes with two jobs on a shared machine

M91 and M92 were written for the decoder's stop rule. M91 fails a check on any one zero APP and is
killed by the zero-app job of the ldpc_decoder test, and M92 drops the zero term and is killed by
its erased jobs. The whole table ran with ``make mutants BUILD=build/m MUTANT_JOBS=3`` on 75c96db in
19 minutes on a shared machine: 73 rows killed, 12 proved equivalent by checks run in the same
target, M48 and M56 waived and none surviving, which the target prints as 85 passed and 0 failed.

4. Formal proofs
================

The proofs of the job queue and the context manager, their properties, depths and times are given
in formal/README.md. On this release the proofs found two faults, both fixed. A job that arrived
with or before its arm could take the deadline of an earlier, killed instance of its context,
because the arm mark was cleared only by a job. The mark is now cleared by the job of its own
instance or by a kill of another generation, and an arm in its own job's clock sets none. The
region pool served the lowest dropping context first, so a context could wait without bound for
its regions to be freed. Its drop pick is now round robin. The job queue unit test has a phase
for the first fault that fails on the earlier RTL. ``make formal`` passed on 6cbad1b in 374 s with three
jobs and is part of ``.ci/run``.
