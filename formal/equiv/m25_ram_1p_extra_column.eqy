# ============================================================================
# m25_ram_1p_extra_column.eqy : single-port tiling with one column too many
# ============================================================================

# The macro cells are empty black boxes that keep their shape parameters,
# so a change of shape or tiling shows up as a different cell or connection.

# The mutated tiling selects past the padded word, which slang rejects
# by default, so that error is lowered to a warning on both sides.

[gold]
read_slang rtl/common/rbd_pkg.sv formal/equiv/rbd_equiv_sram_cells.sv rtl/common/rbd_ram_1p.sv formal/equiv/rbd_equiv_ram_1p_tilings.sv --blackboxed-module rbd_sram_1p_cell --blackboxed-module rbd_sram_2p_cell -Wno-error=range-oob --top rbd_equiv_ram_1p_tilings -DSYNTHESIS
prep -top rbd_equiv_ram_1p_tilings

[gate]
read_slang rtl/common/rbd_pkg.sv formal/equiv/rbd_equiv_sram_cells.sv gate/rtl/common/rbd_ram_1p.sv formal/equiv/rbd_equiv_ram_1p_tilings.sv --blackboxed-module rbd_sram_1p_cell --blackboxed-module rbd_sram_2p_cell -Wno-error=range-oob --top rbd_equiv_ram_1p_tilings -DSYNTHESIS
prep -top rbd_equiv_ram_1p_tilings

[strategy sat]
use sat
depth 5
