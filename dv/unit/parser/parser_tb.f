rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
rtl/parser/pzl_parser_pkg.sv
rtl/parser/pzl_parser_select.sv
rtl/parser/pzl_parser_extract.sv
rtl/parser/pzl_parser_engine.sv
rtl/parser/pzl_parser_config.sv
rtl/parser/pzl_parser.sv
dv/sva/pzl_parser_sva.sv
dv/unit/parser/pzl_parser_ref_pkg.sv
dv/unit/parser/tb.sv
