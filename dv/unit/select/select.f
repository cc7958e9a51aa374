-f rtl/stage/stage.f
dv/unit/select/tb.sv
