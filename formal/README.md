# Formal proofs

## 1. Design

The job queue and the context manager are proved with SymbiYosys at four contexts, in
`rbd_job_queue_proof.sv` and `rbd_context_mgr_proof.sv`. Each harness drives the unit from free
inputs under the assumptions of section 4, keeps a reference model of what the unit must do (the
queue in arrival order, the instance of every context, the owner of every region) and compares
the unit with it.

Safety properties are proved for all depths, by PDR (`abc pdr`) or by k-induction
(`smtbmc yices`). The kill and dispatch tasks of the job queue close by k-induction at depth 4
with the invariants of the harness's `FORMAL_LEMMAS` block, which are proved in the same tasks.
A progress bound is written as a counter in the harness that must stay below the bound, so it is
a safety property and is proved for all depths as well. The eight-context progress check
(progress8) is the one bounded task, run with `abc bmc3` to depth 40. A helper invariant that a
task needs is asserted and proved in that task. The one exception is the job queue's progress
and leave tasks, which assume the `FORMAL_LEMMAS` invariants that the kill and dispatch tasks
prove of the same harness and unit without assuming any progress property.

Before a proof, wide registers are split into single bits (`splitcells`) so that the bits no
property reads are removed, such as the descriptor fields of the commit and window request
queues. This leaves about a quarter of the context manager's flops and changes no property.

`make formal` runs every task of both `.sby` files and every mutant equivalence check, at most
JOBS at a time. It prints each task with its result and depth, then every property of the task
with its own result (proven for all depths, holding to a depth, failing at a step, reached at a
step or undecided) and its source line, then the progress bound of the task beside the
specification's bound (from `bounds.tsv`), and last the assertions of the proved units that
Yosys cannot read. The job queue's helper invariants are written through a macro and carry no
source line, so they are printed by their cell name. A task or property that fails, times out
or is left undecided fails the target. A context manager task times out after 25 minutes and a
job queue task after 20.

## 2. Results

The following table gives the result of every task on the design before the expiry turn fix
(section 6), which is the design of 3121024. The times in brackets come from one whole `make
formal` run on 3121024 with JOBS=6, on a machine that ran about 45 processes on 8 cores. That run
was lowered to the lowest priority after eight minutes so that other work could go on, and every
context manager task that needed PDR for longer reached the time limit. The tasks marked alone were
then run with `sby` at normal priority from the same copy of `rtl/`, at most three at a time, and
their times are wall-clock times under the same load.

| Proof | Task | Properties | Engine | Result |
|---|---|---|---|---|
| Job queue | unit | the 12 readable assertions of the unit and its claim FIFO | abc pdr | proven (147 s) |
| Job queue | order | arrival order, exactly once, claim order | abc pdr | proven (589 s) |
| Job queue | kill | a killed job is never dispatched, only a killed job leaves silently | k-induction, depth 4 | proven (145 s) |
| Job queue | dispatch | one dispatch per start with its job, free and aligned lane groups, cap within the maximum | k-induction, depth 4 | proven (162 s) |
| Job queue | progress | a ready head leaves within 16 clocks | abc pdr | proven (397 s) |
| Job queue | leave | every queued job leaves within 64 ready clocks, with its helper invariants | abc pdr | proven (848 s) |
| Job queue | hold | claim held while stalled | abc pdr | proven (84 s) |
| Job queue | cover | six reachable cases | smtbmc, depth 40 | every case reached (101 s) |
| Context manager | unit | the unit's own readable assertions but its release bound | abc pdr | timed out at 25 minutes, proven in 226 s alone (31 assertions) |
| Context manager | commit | one commit per instance, reallocation only after the commit | abc pdr | timed out at 25 minutes, proven in 463 s alone |
| Context manager | outcome | first claim wins, kill rules, arm never after kill | abc pdr | timed out at 25 minutes, proven in 689 s alone |
| Context manager | region | one owner per region, grants only to the live instance | abc pdr | timed out at 25 minutes, alone stopped undecided after 20 minutes |
| Context manager | progress | an armed context commits within 16 ready clocks, a committed one is freed within 24 | abc pdr | timed out at 25 minutes, not decided |
| Context manager | progress8 | the commit bound at eight contexts, 24 ready clocks | abc bmc3, depth 40 | fails at step 30 (section 6) |
| Context manager | release | the unit's own release bound, with its helper invariants | abc pdr | timed out at 25 minutes, not decided |
| Context manager | hold | commit and window request held while stalled, claim hold of one clock | abc pdr | proven (417 s) |
| Context manager | cover | six reachable cases | smtbmc, depth 50 | every case reached (113 s) |

The unit task alone was run before wide registers were split (section 1), which removes no
property. The commit and outcome tasks alone were run with the region pool left out as in
section 4, as `make formal` runs them. The whole run took 4,334 s and failed, because progress8 fails, several tasks reached their
limit and the job queue's kill and dispatch tasks were listed as failing by the script (section
1), although sby proved them.

## 3. Sizes and symmetry

The proofs use the reduced configuration in the following table.

| Parameter | Proof | Product |
|---|---|---|
| Contexts | 4, and 8 in progress8 | 64 |
| Carriers | 2 | 16 |
| Job queue depth (LLR regions) | 4 | 32 |
| Symbol and LLR regions (context manager) | 2 each | 32 each |
| Claim ports, region ports | 2, 2 | 8, 2 |
| Watchdog load | at most 7 clocks | at most 19,500 clocks |

The job queue is symmetric in contexts. Its per-context state (arm, kill and queued marks,
deadline, charged iterations and epoch) is held in arrays that are written and read only at the
context named by the tag of a job, arm, kill or done report. No logic scans the contexts or
compares two context numbers, and the queue is ordered by arrival alone. Renaming the contexts
of a trace therefore gives another trace of the unit. A property of one job involves only the
contexts whose jobs share the queue with it, at most one per slot, so four contexts give every
slot of the four-slot queue its own owner.

The context manager keeps one identical set of registers per context as well (busy, live,
dropping, armed, reached, generation, carrier, end and watchdog, and the held regions in the
region pool), each written through the tag or index of its own context. Contexts are told apart
only in five picks. The free context on allocation, the context to arm, the stalled context and,
in the region pool, the dropping context are taken lowest first, and the expired watchdog is
taken in turn by a round-robin arbiter. A pick decides which context is served in a clock and
not what is done to it. The commit, outcome and region properties are about one context
instance and hold whatever the order of service, and other contexts reach that instance only
through the shared commit queue, claim ports and region pools. Four contexts are enough to fill
each of these in the proof (four queue entries, two claim ports, two regions per pool), and to
place a context below, above and on either side of another in every pick order. This is an
argument and not a proof for 64 contexts. It does not cover the product's queue depth of 32,
its 32 regions per pool or its 8 claim ports, which are proved at the sizes in the table only.
The descriptor store is a flop array at four contexts and an SRAM macro wrapper at 64, and its
read is a free value in every task.

The progress bound of the context manager grows with the number of contexts, so it is carried to
64 by its derivation (section 6) and not by symmetry. The derivation uses only the round-robin
order and the one-clock claim hold, which do not depend on the count. The progress task checks
the bound at four contexts for all depths and progress8 at eight contexts to depth 40.

## 4. Assumptions and abstractions

The job queue harness assumes the following of its environment:

- a job can arrive before or after the arm of its instance, and each instance queues at most one
  job;
- an arm names the current instance and never follows its kill, and a kill names the current
  instance;
- a context is allocated again only once its instance was killed or its job has left the queue;
- a job offer is held until it is taken.

The rule that an arm never follows its kill is proved of the context manager in its outcome task,
so the two proofs meet at that port.

The context manager harness assumes that offers are held until taken, that a detected end names
the carrier of its instance, and that the watchdog load is at most 7 clocks.

Every abstraction replaces a signal of the unit with a value chosen freely in every clock (Yosys
`cutpoint`). Every trace of the unit is then a trace of the abstracted model, so a safety
property proved of the model holds of the unit. A failure on the model can be spurious and is
checked against the unit. Leaving an assumption out of a task widens the model in the same way.
The abstractions are listed in the following table.

| Unit | Signal | Tasks | Effect |
|---|---|---|---|
| Job queue | `head_late`, `deadline_cap`, `budget_cap` (deadline and budget arithmetic) | all | any head can be late and any cap can be chosen in any clock, while the queue's control stays exact |
| Context manager | `reach_hit` (arming comparison) | all | any live context with an unarmed watchdog can be armed in any clock, including never |
| Context manager | `silent` (stall scan) | all | an input-stall commit can be offered for any live unarmed context in any clock |
| Context manager | `desc_read` (descriptor read) | all | the committed descriptor is any value, which the hold task still checks is held while stalled |
| Context manager | `watchdog_count` | commit, outcome, region | a watchdog can expire in any clock once armed |
| Context manager | region pool `sym_held`, `llr_held` and both ready outputs, with the pool's own assertions left out | commit, outcome | a dropping context can be freed in any clock, and region requests and releases are taken or not in any clock |

The progress and release bounds count from the arm, so the free arming time does not enter them,
and an input-stall commit is served after every expired watchdog.

## 5. The units' own assertions

The proofs read a copy of `rtl/` made by `rbd_sva_copy.py`, without `SYNTHESIS`, so the units'
own assertions are in every task. A one-clock implication `A |-> B` is read as `!(A) || (B)`,
which is the same property, and `$onehot0(x)` as `(x & (x - 1)) == 0`. The unit task of each
harness proves them, and every other task assumes them. The context manager's release bound
(`g_bound`) counts clocks in which the commit port is stalled, so it is proved in the release
task, which holds the commit port ready, and is left out of the others.

Yosys cannot read the following assertions of the units under proof, which are blanked in the
copy. `make formal` lists them after the results.

| File and line | Assertion | Reason | Covered by |
|---|---|---|---|
| rtl/common/rbd_fifo.sv:114 | `!$isunknown({out_valid, in_ready, level})` | `$isunknown` | holds in a two-valued proof |
| rtl/common/rbd_fifo.sv:115 | `out_valid && !out_ready \|=> out_valid` | `\|=>` | hold tasks, for the commit, window request and claim FIFOs |
| rtl/common/rbd_fifo.sv:116 | `out_valid && !out_ready \|=> $stable(out_data)` | `\|=>`, `$stable` | hold tasks, for the same FIFOs |
| rtl/common/rbd_ram_2p.sv:202 to 204 | no unknown enable or address | `$isunknown` | holds in a two-valued proof |
| rtl/common/rbd_rr_arbiter.sv:55 | `!$isunknown(priority_mask)` | `$isunknown` | holds in a two-valued proof |
| rtl/control/rbd_context_mgr.sv:718 | `claim_yield \|=> !claim_yield` | `\|=>` | context manager hold task |
| rtl/control/rbd_context_mgr.sv:749 | commit held while stalled | `\|=>`, `$stable` | context manager hold task |
| rtl/control/rbd_context_mgr.sv:753 | window request held while stalled | `\|=>`, `$stable` | context manager hold task |

The hold tasks restate each `|=>` check as one expression over a registered copy of the previous
clock's values, which is the same property. The harnesses' own concurrent copies of their
properties (the `ifndef FORMAL` blocks) are not run in any simulation.

## 6. Progress bounds

The following table gives each bounded-progress property beside the bound that the
specification states. Each count restarts when the port it names is not ready.

| Property | Bound in the proof | Bound in the specification | Depth |
|---|---|---|---|
| An armed context commits (progress) | 7 + 2 × 4 contexts + 1 = 16 ready clocks of the commit port | watchdog + 2 × 64 contexts + 1 = 129 clocks, at most 19,650 clocks after the burst end (Interface, section 9) | not decided (PDR) |
| The same at eight contexts (progress8) | 7 + 2 × 8 + 1 = 24 ready clocks | same | fails at step 30 of 40 |
| An armed context is released, the unit's own `g_bound` (release) | 19,500 + 2 × 4 + 1 clocks, commit port held ready, with the load at most 7 | same | not decided (PDR) |
| A committed context is freed (progress) | 8 + 4 × 4 contexts = 24 ready clocks of the commit port | none stated | not decided (PDR) |
| A ready head leaves the job queue (progress) | 16 clocks of decoder, claim port and lane groups ready | none stated for the queue | all depths |
| Every queued job leaves (leave) | 4 jobs × 16 = 64 clocks with all four lane groups ready | none stated for the queue, the outcome limit of 20,000 clocks applies | all depths |

A bound proved for all depths covers a depth of 19,650 clocks and more. The bounds themselves
are those of the reduced configuration. The watchdog part is proved with loads of at most
7 clocks, so a load of 19,500 clocks is covered only by the argument that the counter counts down
one step per clock once armed. The every-job bound is proved with the helper invariant that a job
has waited at most the head's wait plus 16 clocks for every job that has left since it arrived.

The commit bound follows from the expiry turn. Let context X expire in clock e. From then until
X is committed, every clock without a held claim either commits the expiry in turn, by its
watchdog or by its own claim, or lets a claim for another context win. Such a claim holds the
claims back in the next clock, in which the expiry that was in turn is committed. If every commit
of the expiry in turn moves the turn past it, at most contexts - 1 other expiries are committed
ahead of X, and each of them and X's own commit take at most two clocks. X is then committed at
most 2 × contexts - 1 clocks after e, and its age from the arm stays at or below
watchdog + 2 × contexts, one below the bound.

Before the fix, the context manager moved the turn only on a watchdog commit, so the bound was
not met.
In progress8 on 3121024 context 0 expires at step 12 with the turn at context 2. From then on a claim wins
in every clock. A claim for another context holds the claims back, and in the held clock the
claim for the context that was in turn goes ahead. Contexts 5, 7, 3, 6 and 5 again are committed
that way at steps 12 to 20 without moving the turn, expire again and come round ahead of
context 0 once more. Context 0 is committed by its watchdog at step 28 with an age of 24. The wait
has no bound while such claims continue. The trial change that moves the turn when the claimed
context is the one in turn (e3f61a2) fails at the same step, because an expiry that arrives in
the held clock takes the turn and the held claim then passes it without moving it.

The context manager now offers the arbiter, in the held clock, only the expiry that was in turn
when the claim won, and moves the turn whenever the expiry in turn is committed, by its watchdog or
by its own claim (89fa2df). This fix was checked mostly on a copy of 3121024 with the same two
changes. There the unit task is proven in 216 s, and progress8 on a model without the region pool
found no failure to step 32 of 40 before its time limit. The four-context commit bound on the same
model was not decided in 25 minutes, nor in 47 minutes of a second run. On the same copy the commit
and outcome tasks are proven in 450 s and 678 s and the hold task in 74 s, and the region task in
1,371 s. The progress, release and cover tasks were not run on it. On c3fcef5 itself progress8
found no failure to step 32 of 40 when it was stopped at the deadline.

## 7. Mutant equivalence checks

Each `.eqy` file in `equiv/` proves that one row of `dv/mutants/mutants.tsv` does not change
the unit, with the row's number in the file name.
`make formal` applies the row to a copy and runs eqy on the original against the copy. The
mutant table's own checks in `dv/mutants/equiv/` are run by `scripts/mutants_equiv.sh`, which
`make formal` calls whenever that folder exists.

In the whole run of section 2 the checks of M01, M04, M13, M25, M30 and M47 passed. The check of
M37 compares the job queue at four contexts and four slots. It passed in 21 minutes in a run of
its own on an earlier commit, and in the whole run, at the lowest priority, it reached its
30-minute limit.
