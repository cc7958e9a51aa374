-f rtl/stage/stage.f
dv/unit/meter/tb.sv
