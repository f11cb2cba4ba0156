# ============================================================================
# rbd_job_queue_proof.sby : job queue order, kill, loss and progress
# ============================================================================

[tasks]
unit
order
kill
dispatch
progress
leave
hold
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40
kill: depth 4
dispatch: depth 4
timeout 1200

# The kill and dispatch tasks close by k-induction with the harness's
# invariants, which PDR does not find within the time-out at four contexts
[engines]
unit: abc pdr
order: abc pdr
kill: smtbmc yices
dispatch: smtbmc yices
progress: abc pdr
leave: abc pdr
hold: abc pdr
cover: smtbmc yices

[script]
unit: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL
order: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_ORDER
kill: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_KILL -DFORMAL_LEMMAS
dispatch: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_DISPATCH -DFORMAL_LEMMAS
progress: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_PROGRESS -DFORMAL_LEMMAS -DFORMAL_LEMMAS_ASSUMED
leave: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_LEAVE -DFORMAL_LEMMAS -DFORMAL_LEMMAS_ASSUMED
hold: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_HOLD
cover: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -USYNTHESIS -DFORMAL -DFORMAL_COVER
# The unit's own assertions are proved in the unit task and assumed in the
# others
~unit: chformal -assert2assume t:$check a:src=rtl/* %i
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
