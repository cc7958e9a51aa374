export DESIGN_NAME = pzl_stage_out

# a larger die for about 13,800 pins
export CORE_UTILIZATION = 30
