-f rtl/stage/stage.f
dv/unit/counter/tb.sv
dv/sva/pzl_counter_sva.sv
