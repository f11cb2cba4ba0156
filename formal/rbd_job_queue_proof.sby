# ============================================================================
# rbd_job_queue_proof.sby : job queue order, kill, loss and progress
# ============================================================================

[tasks]
order
kill
dispatch
progress
cover

[options]
order: mode prove
kill: mode bmc
kill: depth 17
dispatch: mode bmc
dispatch: depth 17
progress: mode bmc
progress: depth 60
cover: mode cover
cover: depth 30
timeout 480

[engines]
order: abc pdr
kill: abc bmc3
dispatch: abc bmc3
progress: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -DFORMAL -DFORMAL_ORDER
kill: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -DFORMAL -DFORMAL_KILL
dispatch: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -DFORMAL -DFORMAL_DISPATCH
progress: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -DFORMAL -DFORMAL_PROGRESS
cover: read_slang -f rtl/rbd.f formal/rbd_job_queue_proof.sv --top rbd_job_queue_proof -DFORMAL -DFORMAL_COVER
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
