# ============================================================================
# rbd_context_mgr_proof.sby : commit, kill, ownership and release proofs
# ============================================================================

[tasks]
unit prove
commit prove
outcome prove
region prove
progress prove
progress8 bounded
release prove
hold prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 50
bounded: mode bmc
bounded: depth 40
timeout 1500

[engines]
prove: abc pdr
bounded: abc bmc3
cover: smtbmc yices

[script]
unit: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL
commit: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_COMMIT
outcome: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_OUTCOME
region: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_REGION
progress: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_PROGRESS -DFORMAL_FREE
# The progress bound at eight contexts, checked to depth 40
progress8: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_PROGRESS -G CONTEXT_COUNT=8
release: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_RELEASE
hold: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_HOLD
cover: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_COVER
# The unit's release bound (g_bound) counts clocks with the commit port
# stalled, so it is proved only in the release task, which holds the port
# ready. Its other assertions are proved in the unit task and assumed in the
# rest. The bound is found as the unit's checks that read armed_age.
select -set bound w:u_dut.armed_age %co* t:$check %i a:src=rtl/control/rbd_context_mgr.sv* %i
select -set own t:$check a:src=rtl/* %i @bound %d
~release: chformal -remove @bound
~unit: chformal -assert2assume @own
# Commit and outcome do not depend on which regions are held. The pool's
# held masks become free values, so a dropping context can be freed in any
# clock, and the pool's own checks and ready outputs are left out.
commit: chformal -remove t:$check a:src=rtl/control/rbd_region_pool.sv* %i
outcome: chformal -remove t:$check a:src=rtl/control/rbd_region_pool.sv* %i
prep -top rbd_context_mgr_proof
flatten
# The arming comparison, the stall scan and the descriptor read become free
# values each clock (over-approximation)
cutpoint w:u_dut.reach_hit w:u_dut.silent w:u_dut.desc_read
# Ownership and commit do not depend on when a watchdog fires, so the
# counters are free there too
commit: cutpoint w:u_dut.watchdog_count
outcome: cutpoint w:u_dut.watchdog_count
commit: cutpoint w:u_dut.u_region_pool.sym_held w:u_dut.u_region_pool.llr_held w:u_dut.region_req_ready w:u_dut.region_release_ready
outcome: cutpoint w:u_dut.u_region_pool.sym_held w:u_dut.u_region_pool.llr_held w:u_dut.region_req_ready w:u_dut.region_release_ready
region: cutpoint w:u_dut.watchdog_count
memory_map
# Reads past the reduced tables return zero, as in simulation
setundef -zero
# Split wide registers so that bits no property reads are dropped (the
# descriptor fields of the queues), which leaves a quarter of the flops
splitcells
opt_clean
opt -fast

[files]
rtl rtl
formal/rbd_context_mgr_proof.sv formal/rbd_context_mgr_proof.sv
