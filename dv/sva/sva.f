dv/sva/pzl_csr_axil_sva.sv
dv/sva/pzl_fifo_sva.sv
dv/sva/pzl_digest_stream_sva.sv
dv/sva/pzl_ingress_sva.sv
dv/sva/pzl_ternary_sva.sv
dv/sva/pzl_salu_sva.sv
dv/sva/pzl_counter_sva.sv
dv/sva/pzl_tcam_encoder_sva.sv
dv/sva/pzl_meter_sva.sv
dv/sva/pzl_exact_sva.sv
dv/sva/pzl_parser_sva.sv
dv/sva/pzl_select_sva.sv
