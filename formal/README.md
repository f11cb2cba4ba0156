# Formal proofs

## 1. Design

The job queue and the context manager are proved with SymbiYosys in `rbd_job_queue_proof.sv` and
`rbd_context_mgr_proof.sv`. Each harness drives its unit from free inputs under the assumptions of
section 4 and keeps a reference model of what the unit must do: the queue in arrival order and the
claims in the order they were made, the instance of every context with the outcome of its first
accepted claim, and the owner of every region. Its properties compare the unit's ports with the
model.

Safety properties are proved for all depths by k-induction (`smtbmc bitwuzla`). Induction closes
because the harness also states, as assertions named `lemma_*`, how the unit's state matches the
model: which queue slot holds which job, which commits are in flight in the commit FIFO and the
pending register, and which context holds which region (section 5). A bound on progress is written
as a counter that must stay below the bound, so it is a safety property too. The context manager's
commit bound closes by k-induction with the turn invariants `turn_*` of section 7, and the job
queue's head bound by PDR (`abc pdr`). The deadline and free properties are checked by bounded
model checking to just past the step of the fault each of them found, which is fixed (section 8).
Each harness has a cover task that reaches the cases named in it.

A task proves some properties and assumes others that another task proves, in the following
order, so that no proof rests on itself:

1. The safety tasks prove the units' own readable assertions and every `lemma_*` invariant.
2. The progress tasks assume those and prove the bounds and their invariants.
3. The context manager's release task also assumes the `turn_*` invariants, and the job queue's
   leave task the head bound.

Every task reads the same unit and harness under the same environment. The context manager's
safety tasks leave the watchdog counters free (section 4), so their model holds every trace of the
tasks that assume their invariants. Identical checks are kept apart (`setattr -set keep`), so that
each property is listed on its own.

`make formal` runs every task of both `.sby` files and every mutant equivalence check of section
10 in one pool of JOBS, the longest first by the times of the last run in its folder. It then runs
the two harness simulations of section 9, one at a time, and the mutant table's own equivalence
checks, and prints the results. For each task it prints the result, depth, engine and time, then
every property with its own result (proven for all depths, holding to a depth or a step, failing at
a step, reached at a step, or undecided) and its source line, once for all the instances of a
generate loop, then the task's bound beside the specification's (from `bounds.tsv`). It lists the
assertions of the proved units that Yosys cannot read and ends with the time of each stage. A task,
simulation or check that fails, times out or is left undecided fails the target. A task listed in
`dv/known_failures.txt` that ends with a counterexample is printed as KNOWN and does not. Each task
times out after 15 minutes.

## 2. Results

The following table gives every task of one `make formal` run with JOBS=2 on 59b7992. The machine
was shared with other work at a load average of 15 to 29 on 8 cores. The processor time is that of
the task's own processes.

| Proof | Task | Properties | Engine, depth | Result | Wall, processor time |
|---|---|---|---|---|---|
| Job queue | safety | 12 readable assertions of the unit and its claim FIFO, arrival order, exactly once, claim order, kill, dispatch, claim held while stalled, 30 invariants | k-induction, depth 4 | proven, all depths | 6 s, 5 s |
| Job queue | progress | a ready head leaves within 16 clocks | PDR | proven, all depths | 40 s, 27 s |
| Job queue | leave | every queued job leaves within 64 ready clocks, with its 8 helper invariants | k-induction, depth 4 | proven, all depths | 8 s, 6 s |
| Job queue | deadline | a job takes its own instance's deadline | BMC, depth 36 | holds to depth 36 (section 8) | 81 s, 66 s |
| Job queue | cover | eight reachable cases | BMC, depth 40 | every case reached by step 18 | 11 s, 9 s |
| Context manager | safety | 33 readable assertions of the unit and its FIFOs, RAM wrapper, arbiter and region pool, 19 commit, outcome, region and hold properties, 50 invariants | k-induction, depth 2 | proven, all depths | 13 s, 11 s |
| Context manager | progress | an armed context commits within its load + 2 × 4 + 1 ready clocks, with 13 turn invariants | k-induction, depth 2 | proven, all depths | 16 s, 17 s |
| Context manager | release | the unit's own release bound (`g_bound`) | k-induction, depth 2 | proven, all depths | 7 s, 9 s |
| Context manager | free | a committed context is freed within 24 ready clocks | BMC, depth 34 | holds to depth 34 (section 8) | 205 s, 77 s |
| Context manager | safety8 | as safety, at eight contexts | k-induction, depth 2 | proven, all depths | 36 s, 22 s |
| Context manager | progress8 | as progress, at eight contexts, bound load + 2 × 8 + 1 | k-induction, depth 2 | proven, all depths | 85 s, 52 s |
| Context manager | cover | six reachable cases | BMC, depth 40 | every case reached by step 14 | 35 s, 23 s |

The whole run took 995 s (16.6 minutes) and 1,264 s of processor time, and passed with the two
listed known failures. The deadline and free rows are from a later run on the RTL of ae32a1d, after
the fixes of section 8, in which every proof task passed, with the other tasks proven or covered as
in the table and both harness simulations passing. That run failed at three mutant equivalence
checks (m01, m25 and m79), whose reads of the RAM wrappers no longer elaborate. The pool of proofs
and equivalence checks took 860 s, the harness simulations 10 s with their builds in the compiler
cache, and the mutant table's own checks 116 s. Of the pool's job time, the proof tasks took 496 s
and the equivalence checks of section 10 took 1,112 s. Two idle cores would take about 10.5 minutes
for the same processor time, which was not measured.

## 3. Sizes and symmetry

The proofs use the reduced configuration in the following table.

| Parameter | Proof | Product |
|---|---|---|
| Contexts | 4, and 8 in safety8 and progress8 | 64 |
| Carriers | 2 | 16 |
| Job queue depth (LLR regions) | 4 | 32 |
| Symbol and LLR regions (context manager) | 2 each | 32 each |
| Claim ports, region ports | 2, 2 | 8, 2 |
| Watchdog load | 0 to 19,500 clocks, 1 to 19,500 in the progress and release tasks | 0 to 19,500 clocks |

The job queue is symmetric in contexts. Its per-context state (arm, kill and queued marks, deadline,
charged iterations and epoch) is held in arrays that are written and read only at the context named
by the tag of a job, arm, kill or done report. No logic scans the contexts or compares two context
numbers, and the queue is ordered by arrival alone. Renaming the contexts of a trace therefore gives
another trace of the unit, so a property about one job holds for every context once it holds for
one. A job meets other contexts only through the queue slots, at most one per slot, so four
contexts give every slot of the four-slot queue its own owner.

The context manager keeps one identical set of registers per context as well (busy, live, dropping,
armed, reached, generation, carrier, end and watchdog, and the held regions in the region pool),
each written through the tag or index of its own context. Contexts are told apart only in five
picks. The free context on allocation, the context to arm and the stalled context are taken lowest
first. The dropping context in the region pool is taken in turn after the last one freed, and the
expired watchdog in turn by a round-robin arbiter. A pick decides which context is served in a clock
and not what is done to it. The commit, outcome and region properties are about one context instance
and hold whatever the order of service, and other contexts reach that instance only through the
shared commit queue, claim ports and region pools. Four contexts fill each of these in the proof
(four queue entries, two claim ports, two regions per pool) and place a context below, above and on
either side of another in every pick order, and eight contexts are proved as well. This is an
argument and not a proof for 64 contexts. It does not cover the product's queue depth of 32, its 32
regions per pool or its 8 claim ports, which are proved at the sizes in the table only.

The commit bound grows with the number of contexts, so it is not carried by symmetry. Its turn
invariants are written for any power of two contexts and use only the round-robin order and the
one-clock claim hold, and they are proved at four and at eight contexts. The safety8 and
progress8 tasks were also run once outside `make formal` with `CONTEXT_COUNT=16` on 59b7992, and
both were proven for all depths (34 s and 177 s), which puts the bound at load + 33 there. The
free bound grows with the number of contexts too, and is checked at four contexts only.

## 4. Assumptions and abstractions

The job queue harness assumes the following of its environment:

- a job can arrive before or after the arm of its instance, and each instance queues at most one
  job;
- an arm names the current instance and never follows its kill, and a kill names the current
  instance;
- a context is allocated again only once its instance was killed or its job has left the queue;
- a job offer is held until it is taken.

The rule that an arm never follows its kill is proved of the context manager in its safety task,
so the two proofs meet at that port. The cover task reaches a job that arrives after its arm and an
arm that arrives while its job is queued.

The context manager harness assumes that offers are held until taken and that a detected end names
the carrier of its instance. The progress and release tasks also assume a watchdog load of at least
one clock, because a load of zero arms and fires in the same clock, which the turn invariants do
not cover. The release task holds the commit port ready, because the unit's own bound counts
stalled clocks.

Every abstraction replaces a signal of the unit with a value chosen freely in every clock (Yosys
`cutpoint`). Every trace of the unit is then a trace of the abstracted model, so a safety property
proved of the model holds of the unit. A failure on the model can be spurious and is checked
against the unit. The abstractions are listed in the following table.

| Unit | Signal | Tasks | Effect |
|---|---|---|---|
| Job queue | `head_late`, `deadline_cap`, `budget_cap` (deadline and budget arithmetic) | all | any head can be late and any cap can be chosen in any clock, while the queue's control stays exact |
| Context manager | `reach_hit` (arming comparison) | all | any live context with an unarmed watchdog can be armed in any clock, including never |
| Context manager | `silent` (stall scan and context bound) | all | an input-stall or context-bound commit can be offered for any live unarmed context in any clock |
| Context manager | `desc_read` (descriptor read) | all | the committed descriptor is any value, which the hold property still checks is held while stalled |
| Context manager | `watchdog_count` | safety, safety8 | a watchdog can expire in any clock once armed |

The commit bound counts from the broadcast arm, so the free arming time does not enter it. An
input-stall commit is served after every expired watchdog.

## 5. Internal signals

The properties and reference models read the units' ports and a few named signals of the units.
The invariants of the k-induction proofs read more, because they tie the unit's state to the model.
If the per-context state moves into state RAMs, the properties and models can stay as they are,
and the invariants must be restated over the RAMs' contents and forwarding registers. The
following table lists every internal signal the harnesses read.

| Unit | Read by | Signals |
|---|---|---|
| Job queue | model and properties | `pop`, `start`, `claim_push`, `head_job`, `head_valid`, `push_deadline` |
| Job queue | invariants | `head`, `tail`, `count`, `slot_valid`, `slot_job`, `slot_killed`, `ctx_slot`, `ctx_queued`, `ctx_killed`, `ctx_killed_gen`, `claim_level`, `u_claim_fifo.store` |
| Job queue | abstractions | `head_late`, `deadline_cap`, `budget_cap` |
| Context manager | model and properties | `live`, `busy`, `armed_flag`, `claim_yield`, `expired` |
| Context manager | invariants | `dropping`, `ctx_gen`, `ctx_carrier`, `pending_valid`, `pending_has_context`, `pending_tag`, `pending_outcome`, `pending_reason`, `commit_count`, `u_commit_fifo` (`level`, `read_index`, `write_index`, `store`), `u_region_pool` (`sym_held`, `llr_held`, `sym_free`, `llr_free`, `sym_region`, `llr_region`) |
| Context manager | turn invariants | `watchdog_count`, `running`, `yield_ctx`, `yield_expiry`, `u_expiry_arbiter.priority_mask` |
| Context manager | release task | `armed_age` (the counter of the unit's own release bound) |
| Context manager | every task | `unarmed_age` (the counter of the unit's own context bound, which is removed) |
| Context manager | abstractions | `reach_hit`, `silent`, `desc_read`, `watchdog_count` |

## 6. The units' own assertions

The proofs read a copy of `rtl/` made by `rbd_sva_copy.py`, without `SYNTHESIS`, so the units' own
assertions are in every task. A one-clock implication `A |-> B` is read as `!(A) || (B)`, which is
the same property, and `$onehot0(x)` as `(x & (x - 1)) == 0`. The safety tasks prove them and every
other task assumes them. The context manager's release bound (`g_bound`) counts clocks in which
the commit port is stalled, so it is proved in the release task and left out of the others. Its
context bound (`g_context_bound`) holds only because the stall scan ends a context that passed its
bound, and the scan is a free value in every task, so the bound is removed from every task and
checked in simulation only, by the context manager unit test.

Yosys cannot read the following assertions of the units under proof, which are blanked in the copy.
`make formal` lists them after the results.

| File and line | Assertion | Reason | Covered by |
|---|---|---|---|
| rtl/common/rbd_fifo.sv:114 | `!$isunknown({out_valid, in_ready, level})` | `$isunknown` | holds in a two-valued proof |
| rtl/common/rbd_fifo.sv:115 | `out_valid && !out_ready \|=> out_valid` | `\|=>` | hold properties, for the commit, window request and claim FIFOs |
| rtl/common/rbd_fifo.sv:116 | `out_valid && !out_ready \|=> $stable(out_data)` | `\|=>`, `$stable` | hold properties, for the same FIFOs |
| rtl/common/rbd_ram_2p.sv:202 to 204 | no unknown enable or address | `$isunknown` | holds in a two-valued proof |
| rtl/common/rbd_rr_arbiter.sv:55 | `!$isunknown(priority_mask)` | `$isunknown` | holds in a two-valued proof |
| rtl/control/rbd_context_mgr.sv:823 | `claim_yield \|=> !claim_yield` | `\|=>` | context manager hold property |
| rtl/control/rbd_context_mgr.sv:854 | commit held while stalled | `\|=>`, `$stable` | context manager hold property |
| rtl/control/rbd_context_mgr.sv:858 | window request held while stalled | `\|=>`, `$stable` | context manager hold property |

The hold properties restate each `|=>` check as one expression over a registered copy of the
previous clock's values, which is the same property, and the harness simulations run the `|=>`
assertions themselves.

## 7. Progress bounds

The following table gives each bounded-progress property beside the bound that the specification
states. Each count restarts when the port it names is not ready. A bound proved for all depths
covers every depth, so also the specification's 19,650 clocks.

| Property | Bound in the proof | Bound in the specification | Depth |
|---|---|---|---|
| An armed context commits (progress) | load + 2 × 4 contexts + 1 ready clocks of the commit port, loads 1 to 19,500 | watchdog + 2 × 64 contexts + 1, that is 129 clocks after the watchdog fires and 19,650 clocks after the burst end (Interface, section 9) | all depths |
| The same at eight contexts (progress8) | load + 2 × 8 + 1 ready clocks | same | all depths |
| The unit's own release bound, `g_bound` (release) | 19,500 + 2 × 4 + 1 clocks, commit port held ready | same | all depths |
| A committed context is freed (free) | 8 + 4 × 4 contexts = 24 ready clocks of the commit port | none stated beyond every context freed within its bound (requirements) | holds to depth 34 |
| A ready head leaves the job queue (progress) | 16 clocks of decoder, claim port and lane groups ready | none stated for the queue | all depths |
| Every queued job leaves (leave) | 4 jobs × 16 = 64 clocks with all four lane groups ready | none stated for the queue, every outcome within 20,000 clocks of the burst end (requirements) | all depths |

The commit bound follows from the expiry turn. From the clock in which a context X expires until it
is committed, every clock without a held claim either commits the expiry in turn, by its watchdog
or by its own claim, or lets a claim for another context win. Such a claim holds the claims back in
the next clock, in which the expiry that was in turn is committed, and every commit of the expiry
in turn moves the turn past it. At most contexts − 1 other expiries are then committed ahead of X,
each of them and X's own commit taking at most two clocks, so X is committed at most
2 × contexts − 1 clocks after it expires.

The turn invariants state this as a weight. For an expired live context, its age plus twice the
number of contexts ahead of it in turn stays within its load plus 2 × (contexts − 1). A held clock
whose claim passed the expiry in turn borrows one clock, and a held clock whose claim took that
expiry, which leaves the held clock idle, lends one. A context that expired after the claim that
is held is at most its load old. The first ready clock after a stall can find the commit FIFO full,
and all ages are zero then. The cover task reaches an expired context that has waited its load
plus 6 clocks at four contexts, so the bound of load plus 9 is within two clocks of tight.

## 8. Faults found by the proofs

Two properties failed with a counterexample on 1757511, and both faults are fixed in the RTL. Each
case gives the stimulus of the counterexample, what was expected and what was seen, then the fix.
The deadline and free tasks are bounded model checks to just past the step of the old
counterexample, so their passing result holds to that depth only and is not a proof for all
depths.

**Job queue deadline (deadline task, step 35).** In step 3 the first instance of context 3
(generation 1) is armed in the clock in which its job arrives, and is killed in that clock too.
Context 3 is then allocated 15 more times, each instance killed before an arm or a job, and in step
34 it is allocated with generation 1 again. In step 35 the job of that instance arrives, again in
the clock of its arm. Expected: the arrival time plus the decode deadline (12,484), which is also
what its arm sets. Seen: 45,252, the deadline of the instance armed in step 3. The arm mark of a
context (`ctx_armed`, `ctx_armed_gen`) was cleared only by a job of that context, and an arm in the
same clock as the job was written after the clearing, so the mark stayed. An instance armed and
killed without a job left the same mark. Sixteen allocations later the generation matched again
and the job took the old deadline, which is mostly long past, so it would end late with reason
queue deadline without being decoded.

The mark now ends with the job of its instance or with a kill of another generation of the context,
and an arm in the clock of its own job sets no mark, because that job has already taken the arrival
time plus the decode deadline. A kill of the marked instance itself leaves the mark, so a job that
arrives after its instance was armed and killed still takes the arm's deadline. Every instance ends
with a job or a kill, so a mark is gone before its generation comes back. The deadline task now
holds to depth 36. The job queue unit test has a phase for both ways in, and it fails on the old
RTL.

**Context freeing (free task, step 32).** Context 3 is granted a symbol region and committed in
step 8, and is dropping from step 10. Contexts 0, 1 and 2 are allocated, granted one region,
claimed at once, committed and dropped in turn, each of them again about every six clocks.
Expected: context 3 is freed within the harness's bound of 24 ready clocks. Seen: context 3 was
freed in step 32, when its count had reached 24. The region pool's drop engine served the lowest
dropping context in every clock, so the wait had no bound while three lower contexts kept taking
turns, at any context count.

The drop engine now serves the first dropping context after the last one it freed, in context
order with wraparound. A context being dropped can be passed only by a context between the last
freed one and itself, and every context freed moves the turn towards it, so at most every other
context is freed ahead of it, each in at most three clocks. The free task now holds to depth 34.

## 9. Harness simulations

Each harness is also run in Verilator for 200,000 clocks on random traffic that meets its
assumptions, from `sim/*/tb_*.sv` through `scripts/sim.sh`. The harness's `ifndef FORMAL` block
holds a concurrent SVA copy of every property, written with `|->`, `|=>`, `$past` and `$stable`,
and the simulation also runs the `lemma_*` invariants, the units' own assertions (including the
ones Yosys cannot read) and the harness's assumptions, which check the traffic. The following
table gives the run of section 2.

| Simulation | Traffic | Result |
|---|---|---|
| job_queue_proof | 16,457 jobs, 9,931 dispatched, 2,324 claims, 15,752 kills | passed |
| context_mgr_proof | 18,771 allocations, 36,774 commits of which 1,380 by the watchdog, 42,123 region grants | passed |

Random traffic did not reach either counterexample of section 8 before the fixes.

## 10. Mutant equivalence checks

Each `.eqy` file in `equiv/` proves that one row of `dv/mutants/mutants.tsv` does not change the
unit, with the row's number in the file name. `make formal` applies the row to a copy and runs eqy
on the original against the copy. The mutant table's own checks in `dv/mutants/equiv/` are run by
`scripts/mutants_equiv.sh`, which `make formal` calls whenever that folder exists. The following
table gives the checks of the run of section 2.

| Check | Result | Wall time |
|---|---|---|
| ldpc_m30_shift_net_extra_pair | equivalent | 151 s |
| m01_ram_2p_shape_choice | equivalent | 197 s |
| m04_cordic_saturate_high | equivalent | 56 s |
| m13_cordic_saturate_low | equivalent | 46 s |
| m25_ram_1p_extra_column | equivalent | 225 s |
| m37_job_queue_budget_width | equivalent | 381 s |
| m47_crc_framer_extra_lane | equivalent | 56 s |
| dv/mutants/equiv (M58, M73, M79) | equivalent | 116 s |
