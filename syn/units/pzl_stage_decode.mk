export DESIGN_NAME = pzl_stage_decode

# about 24,000 pins on 730 um2 of logic, so the pins set the die
export DIE_AREA = 0 0 160 160
export CORE_AREA = 2 2 158 158
