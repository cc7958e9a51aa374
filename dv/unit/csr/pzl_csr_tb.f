rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
rtl/pkg/pzl_cfg_pkg.sv
-f rtl/csr/pzl_csr.f
dv/unit/csr/pzl_csr_tb.sv
dv/sva/pzl_csr_axil_sva.sv
