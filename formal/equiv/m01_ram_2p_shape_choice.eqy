# ============================================================================
# m01_ram_2p_shape_choice.eqy : two-port macro shape choice
# ============================================================================

# The macro cells are empty black boxes that keep their shape parameters,
# so a change of shape or tiling shows up as a different cell or connection.

[gold]
read_slang rtl/common/rbd_pkg.sv formal/equiv/rbd_equiv_sram_cells.sv rtl/common/rbd_ram_2p.sv formal/equiv/rbd_equiv_ram_2p_tilings.sv --blackboxed-module rbd_sram_1p_cell --blackboxed-module rbd_sram_2p_cell --top rbd_equiv_ram_2p_tilings -DSYNTHESIS
prep -top rbd_equiv_ram_2p_tilings

[gate]
read_slang rtl/common/rbd_pkg.sv formal/equiv/rbd_equiv_sram_cells.sv gate/rtl/common/rbd_ram_2p.sv formal/equiv/rbd_equiv_ram_2p_tilings.sv --blackboxed-module rbd_sram_1p_cell --blackboxed-module rbd_sram_2p_cell --top rbd_equiv_ram_2p_tilings -DSYNTHESIS
prep -top rbd_equiv_ram_2p_tilings

[strategy sat]
use sat
depth 5
