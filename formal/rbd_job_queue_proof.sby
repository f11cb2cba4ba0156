# ============================================================================
# rbd_job_queue_proof.sby : job queue order, kill, loss and progress
# ============================================================================

[tasks]
safety induction
progress pdr assumes
leave induction assumes
deadline bounded
cover assumes

[options]
induction: mode prove
induction: depth 4
pdr: mode prove
bounded: mode bmc
bounded: depth 36
cover: mode cover
cover: depth 40
timeout 900

[engines]
induction: smtbmc bitwuzla
pdr: abc pdr
bounded: smtbmc bitwuzla
cover: smtbmc yices

[script]
safety: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_ORDER -DFORMAL_KILL -DFORMAL_DISPATCH -DFORMAL_HOLD
progress: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_PROGRESS
leave: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_PROGRESS -DFORMAL_LEAVE
deadline: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_DEADLINE
cover: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_COVER
# Identical checks are kept apart, so that each is listed with its result
setattr -set keep 1 t:$check
# The safety task proves the unit's own assertions and the harness's
# invariants (lemma_*), which the other tasks assume, and the leave task
# assumes the head bound that the progress task proves. Every task reads the
# same unit and harness under the same environment.
~safety: chformal -assert2assume t:$check a:src=rtl/* %i
assumes: chformal -assert2assume t:$check n:*lemma_* %i
leave: chformal -assert2assume t:$check n:*head_bound* %i
prep -top rbd_job_queue_proof
flatten
# Deadline and budget arithmetic become free values each clock. This
# over-approximates the queue, so its control stays exact.
cutpoint w:u_dut.head_late w:u_dut.deadline_cap w:u_dut.budget_cap
memory_map
opt -fast

[files]
rtl rtl
formal/rbd_job_queue_proof.sv formal/rbd_job_queue_proof.sv
