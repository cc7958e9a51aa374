-f rtl/stage/stage.f
dv/unit/meter/tb.sv
dv/sva/pzl_meter_sva.sv
