export DESIGN_NAME = pzl_ternary

# 16 entries instead of 256, a twelfth of the block
PZL_PARAMS = ENTRIES=16
