+define+FORMAL_LEMMAS
-f rtl/decode.f
formal/rbd_job_queue_proof.sv
