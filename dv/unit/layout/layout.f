rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
dv/unit/layout/tb.sv
dv/unit/layout/layout.c
