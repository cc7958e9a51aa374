dv/sva/pzl_csr_axil_sva.sv
dv/sva/pzl_fifo_sva.sv
dv/sva/pzl_digest_stream_sva.sv
dv/sva/pzl_ingress_sva.sv
