export DESIGN_NAME = pzl_select
