-f dv/model/rbd_model.f
