# ============================================================================
# m73_timing_loop_mid_cast.eqy : wider cast of the quadrature mid sample
# ============================================================================

# Both casts sign-extend the same signed sample, and prep's width reduction
# strips the extra sign bit, so both sides carry the same 13 by 12 bit
# multipliers. SAT alone does not close a multiplier cone in reasonable
# time, so the error partitions go to ABC, whose structural hashing merges
# the two identical multipliers.

[gold]
read_slang rtl/common/rbd_pkg.sv rtl/demod/rbd_timing_pkg.sv rtl/demod/rbd_timing_loop.sv --top rbd_timing_loop -DSYNTHESIS
prep -top rbd_timing_loop

[gate]
read_slang rtl/common/rbd_pkg.sv rtl/demod/rbd_timing_pkg.sv gate/rtl/demod/rbd_timing_loop.sv --top rbd_timing_loop -DSYNTHESIS
prep -top rbd_timing_loop

[strategy abc]
use sby
apply rbd_timing_loop.d_round_i
apply rbd_timing_loop.d_round_p
engine abc pdr
depth 2

[strategy sat]
use sat
depth 2
