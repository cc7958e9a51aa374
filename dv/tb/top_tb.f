-f rtl/pzl_top.f
-f dv/tb/tb.f
-f dv/cover/cover.f
