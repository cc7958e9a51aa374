-f rtl/stage/stage.f
dv/unit/salu/tb.sv
dv/sva/pzl_salu_sva.sv
