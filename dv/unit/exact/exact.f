-f rtl/stage/stage.f
dv/unit/exact/tb.sv
