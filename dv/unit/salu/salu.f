-f rtl/stage/stage.f
dv/unit/salu/tb.sv
