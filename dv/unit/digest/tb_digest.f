-f rtl/digest/digest.f
dv/unit/digest/tb_digest.sv
