+incdir+dv/tests
dv/model/pzl_model_stage_pkg.sv
dv/model/pzl_model_pkg.sv
dv/model/pzl_programs_pkg.sv
dv/model/pzl_hex_reader_pkg.sv
dv/tb/pzl_tb_pkg.sv
dv/tb/pzl_tb_hdr_src.sv
dv/tb/pzl_tb_tm.sv
dv/tb/pzl_tb_axil.sv
dv/tb/pzl_tb_digest_sink.sv
dv/tb/pzl_tb_sb.sv
dv/tb/pzl_tb_drv.sv
dv/tb/pzl_tb_flow_mon.sv
dv/tests/pzl_test_prog.sv
dv/tests/pzl_test_prog_match.sv
dv/tests/pzl_test_prog_stateful.sv
dv/tests/pzl_test_prog_select.sv
dv/tests/pzl_egress_test.sv
dv/tb/tb_egress.sv
