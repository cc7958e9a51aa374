-f rtl/digest/digest.f
dv/unit/digest/tb_digest.sv
dv/sva/pzl_fifo_sva.sv
dv/sva/pzl_digest_stream_sva.sv
