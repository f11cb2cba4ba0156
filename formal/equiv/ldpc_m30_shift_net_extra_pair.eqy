# ============================================================================
# ldpc_m30_shift_net_extra_pair.eqy : pair rotator copied past the array end
# ============================================================================

# The gate's extra copy indexes past its arrays, so slang's index-oob error is
# turned off for the gate only. Each rotator instance is kept as its own
# module and boxed in both designs, because the rotator source is the same on
# both sides. The unused box of the extra copy is then purged.

[gold]
read_slang rtl/common/rbd_pkg.sv rtl/ldpc/rbd_ldpc_pkg.sv rtl/ldpc/rbd_ldpc_rotate.sv rtl/ldpc/rbd_ldpc_shift_net.sv --top rbd_ldpc_shift_net -DSYNTHESIS --keep-hierarchy
blackbox rbd_ldpc_rotate*
prep -top rbd_ldpc_shift_net
hierarchy -top rbd_ldpc_shift_net -purge_lib

[gate]
read_slang rtl/common/rbd_pkg.sv rtl/ldpc/rbd_ldpc_pkg.sv rtl/ldpc/rbd_ldpc_rotate.sv gate/rtl/ldpc/rbd_ldpc_shift_net.sv --top rbd_ldpc_shift_net -DSYNTHESIS -Wno-index-oob --keep-hierarchy
blackbox rbd_ldpc_rotate*
prep -top rbd_ldpc_shift_net
hierarchy -top rbd_ldpc_shift_net -purge_lib

[partition rbd_ldpc_shift_net]
merge out_data pair*
merge out_data whole*
merge out_data single

[strategy sat]
use sat
depth 1
