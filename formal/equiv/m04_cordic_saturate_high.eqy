# ============================================================================
# m04_cordic_saturate_high.eqy : rotation output clamp at the top code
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
