-f rtl/stage/stage.f
dv/unit/ternary/tb.sv
dv/sva/pzl_ternary_sva.sv
dv/sva/pzl_tcam_encoder_sva.sv
