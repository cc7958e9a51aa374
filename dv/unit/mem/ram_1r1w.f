rtl/mem/pzl_ram_1r1w.sv
dv/unit/mem/tb_pzl_ram_1r1w.sv
