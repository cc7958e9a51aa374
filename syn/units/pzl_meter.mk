export DESIGN_NAME = pzl_meter
