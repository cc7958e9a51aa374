rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
dv/model/pzl_model_stage_pkg.sv
dv/model/pzl_model_pkg.sv
dv/model/pzl_programs_pkg.sv
dv/model/pzl_hex_reader_pkg.sv
