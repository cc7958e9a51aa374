export DESIGN_NAME = pzl_stage_out

# a larger die for about 13,800 pins
export CORE_UTILIZATION = 20

# override, because syn/config.mk names the common hook after this file is read
override export POST_CTS_TCL = $(PZL_ROOT)/syn/units/pzl_stage_out_hold.tcl
