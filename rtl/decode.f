rtl/decode/rbd_decode_pkg.sv
rtl/decode/rbd_llr_pool.sv
rtl/decode/rbd_dematcher_pkg.sv
rtl/decode/rbd_dematcher_place.sv
rtl/decode/rbd_dematcher_tail.sv
rtl/decode/rbd_dematcher_writer.sv
rtl/decode/rbd_dematcher.sv
rtl/decode/rbd_job_queue.sv
