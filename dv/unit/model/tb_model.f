-f dv/model/pzl_model.f
dv/unit/model/tb_model.sv
