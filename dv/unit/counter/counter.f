-f rtl/stage/stage.f
dv/unit/counter/tb.sv
