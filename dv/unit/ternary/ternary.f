-f rtl/stage/stage.f
dv/unit/ternary/tb.sv
