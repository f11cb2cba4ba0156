rtl/output/rbd_crc_framer.sv
rtl/output/rbd_report.sv
rtl/output/rbd_apb_regs.sv
