dv/tests/pzl_test_peek.sv
dv/tests/pzl_test_peek.c
-f dv/tb/egress_tb.f
