dv/cover/pzl_cover_ingress.sv
dv/cover/pzl_cover_parser.sv
dv/cover/pzl_cover_flip.sv
dv/cover/pzl_cover_ternary.sv
dv/cover/pzl_cover_exact.sv
dv/cover/pzl_cover_select.sv
dv/cover/pzl_cover_salu.sv
dv/cover/pzl_cover_counter.sv
dv/cover/pzl_cover_meter.sv
dv/cover/pzl_cover_digest.sv
dv/cover/pzl_cover_bind.sv
