export DESIGN_NAME = pzl_salu
