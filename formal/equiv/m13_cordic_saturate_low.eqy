# ============================================================================
# m13_cordic_saturate_low.eqy : rotation output clamp at the bottom code
# ============================================================================

[gold]
read_slang rtl/common/rbd_cordic_rotate.sv --top rbd_cordic_rotate -DSYNTHESIS
prep -top rbd_cordic_rotate

[gate]
read_slang gate/rtl/common/rbd_cordic_rotate.sv --top rbd_cordic_rotate -DSYNTHESIS
prep -top rbd_cordic_rotate

[strategy sat]
use sat
depth 5
