export DESIGN_NAME = pzl_ingress_egress

# the admission unit of the egress block, built from the ingress unit's module
PZL_MODULE = pzl_ingress
PZL_PARAMS = DIRECTION=1
