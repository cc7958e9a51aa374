export DESIGN_NAME = pzl_ingress
