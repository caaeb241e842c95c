# OpenROAD flow settings for one unit synthesized as its own top (make synth-unit UNIT=<module>):
# the core's settings of syn/config.mk (slang front end, -noabc, the flow's ABC mapping, the
# RAM macros, the corners), with the unit as DESIGN_NAME and the unit SDC syn/wk_unit.sdc.
#   make -C $FLOW_HOME DESIGN_CONFIG=<repository>/syn/wk_unit.mk WK_CFG=edge WK_UNIT=wk_ftq
# UNIT_PARAMS=<name> sets the top's parameters to one of the sets below, for a module that the
# core instantiates with other values than its defaults (make synth-unit passes it on from its
# command line). A set is the flow's list of names and values; it is named here rather than
# given on the command line because the flow passes its command line through a quoted shell
# string, which a sized literal would break.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

WK_UNIT ?= wk_ftq
export WK_UNIT
export DESIGN_NAME = $(WK_UNIT)
export DESIGN_NICKNAME = $(WK_UNIT)_$(WK_CFG)
export SDC_FILE = $(WK_ROOT)/syn/wk_unit.sdc
# Parameter sets, edge-application (wk_isu's instances): the integer, memory and FP issue queues
# (PORT_FU and HEAD_FU as wk_isu builds them from the wk_fu_e classes), the integer register file.
WK_PARAMS_iq_int_edge = ENTRIES 20 PORTS 3 PORT_FU 48'h0004001a0022 HEAD_FU 16'h0020
WK_PARAMS_iq_mem_edge = ENTRIES 12 PORTS 1 HAS_STD 1 PORT_FU 16'h0040
WK_PARAMS_iq_fp_edge = ENTRIES 12 PORTS 1 OPERANDS 3 PORT_FU 16'h0380
WK_PARAMS_rf_int_edge = NREGS 96 NR 9 NW 5 ZERO_REG 1
ifneq ($(UNIT_PARAMS),)
  ifeq ($(WK_PARAMS_$(UNIT_PARAMS)),)
    $(error wk_unit.mk: no parameter set $(UNIT_PARAMS))
  endif
endif
export VERILOG_TOP_PARAMS = $(WK_PARAMS_$(UNIT_PARAMS))
export WK_UNIT_BUDGET = $(WK_ROOT)/syn/wk_unit_budget.tcl
