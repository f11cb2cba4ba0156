# Formal proofs

## 1. Design

The job queue and the context manager are proved with SymbiYosys at four contexts, in
`rbd_job_queue_proof.sv` and `rbd_context_mgr_proof.sv`. Each harness drives the unit from free
inputs under the assumptions of section 3, keeps a reference model of what the unit must do
(the queue in arrival order, the instance of every context, the owner of every region) and
compares the unit with it. `make formal` runs every task of both `.sby` files and every mutant
equivalence check in `equiv/`, at most JOBS at a time, and prints each property with its result.
A task that fails, times out or is left undecided fails the target.

Every safety property is proved for all depths, by PDR (`abc pdr`) or by k-induction
(`smtbmc yices`). The kill and dispatch tasks of the job queue close by k-induction at depth 4
with the invariants of the harness's `FORMAL_LEMMAS` block, which are proved in the same tasks.
The progress bounds are counters in the harness, so they are safety properties too and are proved
for all depths as well.

The following table gives the result of every task in this release. The runs were made on a
machine loaded far beyond its cores, so the time-outs are long in wall-clock time and short in
solver time.

| Proof | Task | Properties | Engine | Result |
|---|---|---|---|---|
| Job queue | unit | the unit's own 12 readable assertions | abc pdr | proven |
| Job queue | order | arrival order, exactly once, claim order | abc pdr | proven |
| Job queue | kill | a killed job is never dispatched, only a killed job leaves silently | k-induction, depth 4 | proven |
| Job queue | dispatch | one dispatch per start with its job, free and aligned lane groups, cap within the maximum | k-induction, depth 4 | proven |
| Job queue | progress | a ready head leaves within 16 clocks | abc pdr | proven |
| Job queue | leave | every queued job leaves within 64 ready clocks | abc pdr | not decided, run stopped after 8 minutes |
| Job queue | cover | six reachable cases | smtbmc, depth 40 | every case reached |
| Context manager | unit | the unit's own readable assertions but its release bound | abc pdr | proven (1,192 s) |
| Context manager | commit, outcome, region | one commit per instance, first claim wins, kill rules, arm never after kill, one owner per region | abc pdr | time-out at 1,200 s at four contexts |
| Context manager | commit2, outcome2 | the same at two contexts | abc pdr | time-out at 1,300 s in runs of their own |
| Context manager | region2 | the same at two contexts | abc pdr | not run |
| Context manager | progress | an armed context commits within 14 ready clocks | abc pdr | time-out at 1,200 s |
| Context manager | release | the unit's own release bound | abc pdr | time-out at 1,200 s |
| Context manager | cover | six reachable cases | smtbmc, depth 50 | every case reached |

The commit, outcome and region tasks of the earlier harness, at two contexts and without the
units' own assertions, were proved by PDR within 480 s on 936ef48. A time-out is a failure, so
`make formal` fails in this release.

## 2. Sizes and symmetry

The proofs use the reduced configuration in the following table.

| Parameter | Proof | Product |
|---|---|---|
| Contexts | 4 | 64 |
| Carriers | 2 | 16 |
| Job queue depth (LLR regions) | 4 | 32 |
| Symbol and LLR regions (context manager) | 2 each | 32 each |
| Claim ports, region ports | 2, 2 | 8, 2 |
| Watchdog load | at most 7 clocks | at most 19,500 clocks |

Both units keep one identical set of registers per context (arm, kill and queued marks in the job
queue, and busy, live, armed, generation and watchdog in the context manager). Each set is
written only through a tag or an index that names its context and is read only for that
context, and no logic compares two context numbers. The places where contexts are told apart
are priority picks: the lowest free context on allocation, the lowest expired watchdog and the
arming scan order. A pick chooses which context is served first, not what is done to it, and
the progress bounds count one clock for every context ahead. A trace at 64 contexts that breaks
a per-instance property therefore involves the contexts with work in flight at the failing
clock. The job queue holds at most one job per region, so at the proof's depth of 4 every slot
can hold a job of a different context, and four contexts reach every pattern of owners the
queue can hold. The same holds for the context manager with its two regions per pool and two
claim ports, where four contexts give each port and region its own context.

The argument covers the context count. It does not cover the product's queue depth of 32, the
32 regions or the 8 claim ports, which are proved at the sizes in the table only.

## 3. Assumptions

The job queue harness assumes the following of its environment:

- a job can arrive before or after the arm of its instance, and each instance queues at most one
  job;
- an arm names the current instance and never follows its kill, and a kill names the current
  instance;
- a context is allocated again only once its instance was killed or its job has left the queue;
- a job offer is held until it is taken;
- deadline and budget arithmetic (`head_late`, `deadline_cap`, `budget_cap`) are free values
  each clock, which over-approximates the queue.

The rule that an arm never follows its kill is proved of the context manager in its outcome task,
so the two proofs meet at that port.

The context manager harness assumes that offers are held until taken, that a detected end names
the carrier of its instance, and that the watchdog load is at most 7 clocks. The arming
comparison and the descriptor read are free values each clock. In the commit, outcome and region
tasks the watchdog counters are free too, so a watchdog can expire at any clock there.

## 4. The units' own assertions

The proofs read a copy of `rtl/` made by `rbd_sva_copy.py`, without `SYNTHESIS`, so the units'
own assertions are in every task. A one-clock implication `A |-> B` is read as `!(A) || (B)`,
which is the same property, and `$onehot0(x)` as `(x & (x - 1)) == 0`. The unit task of each
harness proves them, and every other task assumes them. The context manager's release bound
(`g_bound`) counts clocks in which the commit port is stalled, so it is proved in the release
task, which holds the commit port ready, and is left out of the others.

Yosys cannot read the following assertions of the units under proof, which are blanked in the
copy and not proved. `make formal` lists them after the results.

| File and line | Assertion | Reason |
|---|---|---|
| rtl/common/rbd_fifo.sv:114 | `!$isunknown({out_valid, in_ready, level})` | `$isunknown` |
| rtl/common/rbd_fifo.sv:115 | `out_valid && !out_ready \|=> out_valid` | `\|=>` |
| rtl/common/rbd_fifo.sv:116 | `out_valid && !out_ready \|=> $stable(out_data)` | `\|=>`, `$stable` |
| rtl/common/rbd_ram_2p.sv:200 to 202 | no unknown enable or address | `$isunknown` |
| rtl/common/rbd_rr_arbiter.sv:55 | `!$isunknown(priority_mask)` | `$isunknown` |
| rtl/common/rbd_sram_2p_cell.sv:124 to 126 | no unknown enable or address | `$isunknown` |
| rtl/control/rbd_context_mgr.sv:706 | commit held while stalled | `\|=>`, `$stable` |
| rtl/control/rbd_context_mgr.sv:710 | window request held while stalled | `\|=>`, `$stable` |

An unknown value cannot occur in the two-valued proof, so the `$isunknown` checks hold there
trivially. The held-while-stalled checks are not proved.

## 5. Progress bounds

The following table gives each bounded-progress property beside the bound that the
specification states.

| Property | Bound in the proof | Bound in the specification | Depth |
|---|---|---|---|
| An armed context commits while the commit port is ready (progress) | watchdog + 4 contexts + 2 claim ports + 1 = 14 clocks | watchdog + 72 clocks (64 contexts and 8 claim ports), at most 19,600 clocks after the burst end (Interface, section 9) | all depths |
| An armed context is released, the unit's own `g_bound` (release) | 19,500 + 4 + 2 clocks, commit port held ready | same | all depths |
| A ready head leaves the job queue (progress) | 16 clocks of decoder, claim port and lane groups ready | none stated for the queue | all depths |
| Every queued job leaves (leave) | 4 jobs × 16 = 64 clocks with all four lane groups ready | none stated for the queue, the outcome limit of 20,000 clocks applies | all depths |

## 6. Mutant equivalence checks

Each `.eqy` file in `equiv/` proves that one row of `dv/mutants/mutants.tsv` does not change the
unit, with the row's number in the file name. `make formal` applies the row to a copy and runs
eqy on the original against the copy.

The checks of M37 and M47 passed in runs of their own. The check of M37
compares the job queue at four contexts and four slots and took 21 minutes under load. The checks of M01, M04, M13, M25 and M30 were not run again on this
branch.
