-f rtl/pzl_egress_top.f
-f dv/tb/egress_bench.f
-f dv/cover/cover.f
