# ============================================================================
# rbd_context_mgr_proof.sby : commit, kill, ownership and release proofs
# ============================================================================

[tasks]
commit
outcome
region
progress
cover

[options]
commit: mode prove
outcome: mode prove
region: mode prove
progress: mode bmc
progress: depth 110
cover: mode cover
cover: depth 80
timeout 480

[engines]
commit: abc pdr
outcome: abc pdr
region: abc pdr
progress: abc bmc3
cover: smtbmc yices

[script]
commit: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -DFORMAL -DFORMAL_COMMIT
outcome: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -DFORMAL -DFORMAL_OUTCOME
region: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -DFORMAL -DFORMAL_REGION
progress: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -DFORMAL -DFORMAL_PROGRESS
cover: read_slang -f rtl/rbd.f formal/rbd_context_mgr_proof.sv --top rbd_context_mgr_proof -DFORMAL -DFORMAL_COVER
prep -top rbd_context_mgr_proof
flatten
# The arming comparison becomes a free choice each clock (over-approximation)
cutpoint w:u_dut.scan_reached w:u_dut.scan_silent
memory_map
# The arming scan walks all 64 context numbers, so at reduced sizes it
# reads past the tables. Such reads return zero, as in simulation.
setundef -zero
opt -fast

[files]
rtl rtl
formal/rbd_context_mgr_proof.sv formal/rbd_context_mgr_proof.sv
