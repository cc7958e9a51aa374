rtl/pkg/pzl_phv_pkg.sv
rtl/pkg/pzl_pkg.sv
-f rtl/ingress/pzl_ingress.f
dv/unit/ingress/pzl_ingress_tb.sv
dv/sva/pzl_ingress_sva.sv
