# ============================================================================
# m28_preamble_est_fetch_bound.ys : fetch group loop run one place too far
# ============================================================================

# The extra pass of the loop writes past the ends of the fetch windows. The
# estimator is compared with its five correlator, CORDIC and fine timing
# submodules as black boxes, which are the same file on both sides. Each
# black box pair is merged into one cell once its inputs are matched, and
# the merged cell is then removed, so its outputs are one free signal that
# both sides read. Both copies are assumed to start in the same state
# register by register, as in eqy.

# ============================================================================
# Original and mutated copies
# ============================================================================

read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_cordic_vector.sv rtl/common/rbd_cordic_rotate.sv rtl/common/rbd_reciprocal.sv rtl/detect/rbd_detect_pkg.sv rtl/detect/rbd_est_lag_corr.sv rtl/detect/rbd_est_tap_corr.sv rtl/detect/rbd_est_cordic.sv rtl/detect/rbd_est_vector.sv rtl/detect/rbd_est_fine.sv rtl/detect/rbd_preamble_est.sv --top rbd_preamble_est --keep-hierarchy -DSYNTHESIS
blackbox rbd_est_*
prep -top rbd_preamble_est
flatten
memory_map
opt -fast
rename rbd_preamble_est gold
design -stash gold

read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_cordic_vector.sv rtl/common/rbd_cordic_rotate.sv rtl/common/rbd_reciprocal.sv rtl/detect/rbd_detect_pkg.sv rtl/detect/rbd_est_lag_corr.sv rtl/detect/rbd_est_tap_corr.sv rtl/detect/rbd_est_cordic.sv rtl/detect/rbd_est_vector.sv rtl/detect/rbd_est_fine.sv gate/rtl/detect/rbd_preamble_est.sv --top rbd_preamble_est --keep-hierarchy -DSYNTHESIS
blackbox rbd_est_*
prep -top rbd_preamble_est
flatten
memory_map
opt -fast
rename rbd_preamble_est gate
design -stash gate

# ============================================================================
# Equivalence
# ============================================================================

# The black box modules come along with the original, so that the merge
# knows their port directions
design -copy-from gold -as gold gold
design -copy-from gold =rbd_est_*
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
select -assert-count 5 equiv/t:rbd_est_*
delete equiv/t:rbd_est_*
equiv_simple
equiv_induct -seq 2
equiv_status -assert
