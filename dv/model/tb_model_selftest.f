-f dv/model/aw_model.f
dv/model/tb_model_selftest.sv
