# ============================================================================
# rbd_context_mgr_proof.sby : commit, kill, ownership and release proofs
# ============================================================================

[tasks]
safety prove own
progress prove assumes
release prove assumes
free bounded assumes
safety8 prove own
progress8 prove assumes
cover assumes

[options]
prove: mode prove
prove: depth 2
bounded: mode bmc
bounded: depth 34
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
bounded: smtbmc yices
cover: smtbmc yices

[script]
safety: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_COMMIT -DFORMAL_OUTCOME -DFORMAL_REGION -DFORMAL_HOLD
progress: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_PROGRESS
release: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_PROGRESS -DFORMAL_RELEASE
free: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_FREE
safety8: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_COMMIT -DFORMAL_OUTCOME -DFORMAL_REGION -DFORMAL_HOLD -G CONTEXT_COUNT=8
progress8: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_PROGRESS -G CONTEXT_COUNT=8
cover: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_LEMMAS -DFORMAL_COVER
# Identical checks are kept apart, so that each is listed with its result
setattr -set keep 1 t:$check
# The unit's context bound (g_context_bound) rests on the stall scan, which
# is a free value below, so it is checked in simulation only
select -set context_bound w:u_dut.unarmed_age %co* t:$check %i a:src=rtl/control/rbd_context_mgr.sv* %i
chformal -remove @context_bound
# The unit's release bound (g_bound) counts clocks with the commit port
# stalled, so it is proved only in the release task, which holds the port
# ready. The bound is found as the unit's checks that read armed_age. The
# safety tasks prove the unit's other assertions, which the rest assume.
select -set bound w:u_dut.armed_age %co* t:$check %i a:src=rtl/control/rbd_context_mgr.sv* %i
select -set own t:$check a:src=rtl/* %i @bound %d
~release: chformal -remove @bound
~own: chformal -assert2assume @own
# The invariants (lemma_*) are proved in the safety tasks and assumed in the
# rest, and the turn invariants (turn_*) of the progress task in the release
# task. Every task reads the same unit and harness under the same
# environment, and the safety tasks' model holds every trace of the others.
assumes: chformal -assert2assume t:$check n:*lemma_* %i
release: chformal -assert2assume t:$check n:*turn_* %i
prep -top rbd_context_mgr_proof
flatten
# The arming comparison, the stall scan and the descriptor read become free
# values each clock (over-approximation)
cutpoint w:u_dut.reach_hit w:u_dut.silent w:u_dut.desc_read
# Ownership and commit do not depend on when a watchdog fires, so the
# counters are free in the safety tasks, whose model then holds every trace
# of the others
safety: cutpoint w:u_dut.watchdog_count
safety8: cutpoint w:u_dut.watchdog_count
memory_map
# Reads past the reduced tables return zero, as in simulation
setundef -zero
# Split wide registers so that bits no property reads are dropped (the
# descriptor fields of the queues)
splitcells
opt_clean
opt -fast

[files]
rtl rtl
formal/rbd_context_mgr_proof.sv formal/rbd_context_mgr_proof.sv
