# TEST.name := FILE_LIST TOP SEED [extra simulator arguments]
TEST.mem_1rw_flop := dv/unit/mem/ram_1rw.f tb_pzl_ram_1rw 1 -GWIDTH=100 -GDEPTH=300
TEST.mem_1rw_macro_128x64 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 2 -GWIDTH=100 -GDEPTH=300
TEST.mem_1rw_macro_2048x39 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 3 -GWIDTH=39 -GDEPTH=4096
TEST.mem_1rw_macro_256x256 := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 4 -GWIDTH=256 -GDEPTH=512
TEST.mem_1rw_macro_small := dv/unit/mem/ram_1rw_macro.f tb_pzl_ram_1rw 5 -GWIDTH=32 -GDEPTH=128
TEST.mem_1r1w_flop := dv/unit/mem/ram_1r1w.f tb_pzl_ram_1r1w 1 -GWIDTH=100 -GDEPTH=300
TEST.mem_1r1w_macro := dv/unit/mem/ram_1r1w_macro.f tb_pzl_ram_1r1w 2 -GWIDTH=100 -GDEPTH=300
TEST.mem_1r1w_macro_one_tile := dv/unit/mem/ram_1r1w_macro.f tb_pzl_ram_1r1w 3 -GWIDTH=64 -GDEPTH=128
TEST.ingress := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 1
TEST.ingress_s2 := dv/unit/ingress/pzl_ingress_tb.f pzl_ingress_tb 2
TEST.csr := dv/unit/csr/pzl_csr_tb.f pzl_csr_tb 1
TEST.csr_s2 := dv/unit/csr/pzl_csr_tb.f pzl_csr_tb 2
TEST.deparser := dv/unit/deparser/tb_deparser.f tb 1
TEST.deparser_s2 := dv/unit/deparser/tb_deparser.f tb 2
TEST.digest := dv/unit/digest/tb_digest.f tb 1
TEST.digest_s2 := dv/unit/digest/tb_digest.f tb 2
TEST.model := dv/unit/model/tb_model.f tb_model 1
TEST.vliw := dv/unit/vliw/vliw.f tb 1 +seed=1
TEST.vliw_s2 := dv/unit/vliw/vliw.f tb 2 +seed=2
TEST.parser := dv/unit/parser/parser_tb.f tb 1 +seed=1
TEST.parser_s2 := dv/unit/parser/parser_tb.f tb 2 +seed=2
TEST.exact := dv/unit/exact/exact.f tb 1
TEST.exact_s2 := dv/unit/exact/exact.f tb 2
