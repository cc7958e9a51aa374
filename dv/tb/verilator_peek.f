dv/tests/pzl_test_peek.sv
dv/tests/pzl_test_peek.c
