rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
rtl/stage/pzl_stage_pkg.sv
rtl/stage/pzl_vliw_alu.sv
rtl/stage/pzl_vliw_slot.sv
rtl/stage/pzl_vliw.sv
dv/unit/vliw/tb.sv
