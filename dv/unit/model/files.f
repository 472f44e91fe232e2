-f dv/tb/model.f
