-f rtl/pzl_egress_top.f
rtl/top/pzl_top.sv
dv/model/pzl_model_stage_pkg.sv
dv/model/pzl_model_pkg.sv
dv/model/pzl_programs_pkg.sv
dv/tb/pzl_tb_pkg.sv
dv/tb/pzl_tb_hdr_src.sv
dv/tb/pzl_tb_axil.sv
dv/tb/pzl_tb_digest_sink.sv
dv/tb/system/pzl_sys_pkg.sv
dv/tb/system/pzl_sys_sb.sv
dv/tb/system/pzl_sys_tm.sv
dv/tb/system/pzl_sys_test.sv
dv/tb/system/tb_system.sv
-f dv/cover/cover.f
