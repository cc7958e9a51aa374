rtl/mem/pzl_ram_1rw.sv
dv/unit/mem/tb_pzl_ram_1rw.sv
