-f rtl/stage/stage.f
dv/unit/gateway/tb.sv
