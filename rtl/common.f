rtl/common/rbd_pkg.sv
rtl/common/rbd_reset_sync.sv
rtl/common/rbd_sram_1p_cell.sv
rtl/common/rbd_sram_2p_cell.sv
rtl/common/rbd_ram_1p.sv
rtl/common/rbd_ram_2p.sv
rtl/common/rbd_state_ram.sv
rtl/common/rbd_secded_enc.sv
rtl/common/rbd_secded_dec.sv
rtl/common/rbd_fifo.sv
rtl/common/rbd_rr_arbiter.sv
rtl/common/rbd_cordic_vector.sv
rtl/common/rbd_cordic_rotate.sv
rtl/common/rbd_reciprocal.sv
