export DESIGN_NAME = pzl_counter
