# ============================================================================
# rbd_context_mgr_proof.sby : commit, kill, ownership and release proofs
# ============================================================================

[tasks]
unit
commit
outcome
region
commit2
outcome2
region2
progress
release
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 50
timeout 1200

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
unit: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL
commit: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_COMMIT
outcome: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_OUTCOME
region: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_REGION
# The same three at two contexts, which PDR decides within the time-out
commit2: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_COMMIT -G CONTEXT_COUNT=2
outcome2: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_OUTCOME -G CONTEXT_COUNT=2
region2: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_REGION -G CONTEXT_COUNT=2
progress: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_PROGRESS
release: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_RELEASE
cover: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -USYNTHESIS -DFORMAL -DFORMAL_COVER
# The unit's release bound (g_bound) counts clocks with the commit port
# stalled, so it is proved only in the release task, which holds the port
# ready. Its other assertions are proved in the unit task and assumed in the
# rest.
select -set bound t:$check a:src=rtl/control/rbd_context_mgr.sv:673* %i
select -set own t:$check a:src=rtl/* %i @bound %d
~release: chformal -remove @bound
~unit: chformal -assert2assume @own
prep -top rbd_context_mgr_proof
flatten
# The arming comparison and the stall scan become free choices each clock,
# and so does the descriptor read for a commit, which no property looks at
# (over-approximation)
cutpoint w:u_dut.reach_hit w:u_dut.silent w:u_dut.desc_read
# Ownership and commit do not depend on when a watchdog fires, so the
# counters are free there too
commit: cutpoint w:u_dut.watchdog_count
outcome: cutpoint w:u_dut.watchdog_count
region: cutpoint w:u_dut.watchdog_count
commit2: cutpoint w:u_dut.watchdog_count
outcome2: cutpoint w:u_dut.watchdog_count
region2: cutpoint w:u_dut.watchdog_count
memory_map
# The arming scan walks all 64 context numbers, so at reduced sizes it
# reads past the tables. Such reads return zero, as in simulation.
setundef -zero
opt -fast

[files]
rtl rtl
formal/rbd_context_mgr_proof.sv formal/rbd_context_mgr_proof.sv
