+define+PZL_RAM_MACROS
-f rtl/mem/macro_models.f
rtl/mem/pzl_ram_1r1w.sv
dv/unit/mem/tb_pzl_ram_1r1w.sv
