# ============================================================================
# m47_crc_framer_extra_lane.eqy : keep mask loop run one lane past the end
# ============================================================================

# The extra pass reads and writes one byte lane past the beat, which has no
# bit there, so slang's index-oob error is turned off for the gate only and
# the beat is the same on both sides.

[gold]
read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_ram_1p.sv rtl/common/rbd_ram_2p.sv rtl/common/rbd_sram_1p_cell.sv rtl/common/rbd_sram_2p_cell.sv rtl/output/rbd_crc_framer.sv --top rbd_crc_framer -DSYNTHESIS
prep -top rbd_crc_framer
memory_map

[gate]
read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/common/rbd_ram_1p.sv rtl/common/rbd_ram_2p.sv rtl/common/rbd_sram_1p_cell.sv rtl/common/rbd_sram_2p_cell.sv gate/rtl/output/rbd_crc_framer.sv --top rbd_crc_framer -DSYNTHESIS -Wno-index-oob
prep -top rbd_crc_framer
memory_map

[strategy sat]
use sat
depth 1
