# OpenROAD flow settings for one unit synthesized as its own top (make synth-unit UNIT=<module>):
# the core's settings of syn/config.mk (slang front end, -noabc, the flow's ABC mapping, the
# RAM macros, the corners), with the unit as DESIGN_NAME and the unit SDC syn/wk_unit.sdc.
#   make -C $FLOW_HOME DESIGN_CONFIG=<repository>/syn/wk_unit.mk WK_CFG=edge WK_UNIT=wk_ftq
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

WK_UNIT ?= wk_ftq
export WK_UNIT
export DESIGN_NAME = $(WK_UNIT)
export DESIGN_NICKNAME = $(WK_UNIT)_$(WK_CFG)
export SDC_FILE = $(WK_ROOT)/syn/wk_unit.sdc
export WK_UNIT_BUDGET = $(WK_ROOT)/syn/wk_unit_budget.tcl
