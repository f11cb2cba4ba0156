# ============================================================================
# m58_ingress_noise_clamp.ys : noise shift clamp taken at its maximum
# ============================================================================

# eqy splits the ingress into about 3,400 partitions and does not finish, so
# Yosys's own equivalence commands are run on the whole unit instead. Both
# copies are assumed to start in the same state register by register, as in
# eqy. The clamp does not depend on the configuration, so the ingress is
# compared at two carriers, which keeps the memories small.

# ============================================================================
# Original and mutated copies
# ============================================================================

read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_ram_1p.sv rtl/common/rbd_ram_2p.sv rtl/common/rbd_sram_1p_cell.sv rtl/common/rbd_sram_2p_cell.sv rtl/control/rbd_ingress.sv dv/mutants/equiv/rbd_equiv_ingress_small.sv --top rbd_equiv_ingress_small -DSYNTHESIS
prep -flatten -top rbd_equiv_ingress_small
memory_map
opt -fast
rename rbd_equiv_ingress_small gold
design -stash gold

read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_ram_1p.sv rtl/common/rbd_ram_2p.sv rtl/common/rbd_sram_1p_cell.sv rtl/common/rbd_sram_2p_cell.sv gate/rtl/control/rbd_ingress.sv dv/mutants/equiv/rbd_equiv_ingress_small.sv --top rbd_equiv_ingress_small -DSYNTHESIS
prep -flatten -top rbd_equiv_ingress_small
memory_map
opt -fast
rename rbd_equiv_ingress_small gate
design -stash gate

# ============================================================================
# Equivalence
# ============================================================================

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct -seq 2
equiv_status -assert
