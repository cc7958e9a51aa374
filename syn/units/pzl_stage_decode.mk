export DESIGN_NAME = pzl_stage_decode

# about 24,000 pins on 730 um2 of logic, so the pins set the die
export CORE_UTILIZATION = 2
