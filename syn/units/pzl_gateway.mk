export DESIGN_NAME = pzl_gateway
