# ============================================================================
# m79_dematcher_fresh_reset.ys : fresh flag of placement stage 2 reset high
# ============================================================================

# eqy pairs the two fresh flags and fails on their reset values, so Yosys's
# own equivalence commands are run with the flag left unmatched. Every other
# register is assumed to start in the same state on both sides, as in eqy.
# The two RAM wrappers are empty black boxes, which are equal on both sides
# when their inputs are. Reset is asserted at the start, which holds
# stage2_valid low in the first clock, when only the flags can differ.

# Yosys gives both RAM cells the black box of the description RAM (185 bits),
# so the top 91 bits of the state RAM's data ports are cut off. The write data
# comes straight from stage2_state, which is matched and proved on its own,
# and the cut read bits are undriven on both sides.

# ============================================================================
# Original and mutated copies
# ============================================================================

read_slang rtl/common/rbd_pkg.sv dv/mutants/equiv/rbd_equiv_ram_2p_box.sv rtl/decode/rbd_decode_pkg.sv rtl/decode/rbd_dematcher_pkg.sv rtl/decode/rbd_dematcher_place.sv --blackboxed-module rbd_ram_2p --top rbd_dematcher_place -DSYNTHESIS
prep -top rbd_dematcher_place
rename rbd_dematcher_place gold
design -stash gold

read_slang rtl/common/rbd_pkg.sv dv/mutants/equiv/rbd_equiv_ram_2p_box.sv rtl/decode/rbd_decode_pkg.sv rtl/decode/rbd_dematcher_pkg.sv gate/rtl/decode/rbd_dematcher_place.sv --blackboxed-module rbd_ram_2p --top rbd_dematcher_place -DSYNTHESIS
prep -top rbd_dematcher_place
rename rbd_dematcher_place gate
design -stash gate

# ============================================================================
# Equivalence
# ============================================================================

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist dv/mutants/equiv/m79_unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct -seq 2
equiv_status -assert
