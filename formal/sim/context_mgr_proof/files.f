+define+FORMAL_LEMMAS
-f rtl/control.f
formal/rbd_context_mgr_proof.sv
