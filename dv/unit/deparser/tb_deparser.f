-f rtl/deparser/deparser.f
dv/unit/deparser/tb_deparser.sv
