export DESIGN_NAME = pzl_exact
