-f rtl/stage/stage.f
dv/unit/exact/tb.sv
dv/sva/pzl_exact_sva.sv
