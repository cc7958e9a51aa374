-f dv/tb/top_tb.f
-f dv/sva/sva.f
