# Self-test of the JTAG agent against a behavioural TAP and DTM (doc/testplan_dbg.rst):
# jtag_agent, any configuration.
UNIT_TESTS += jtag_agent

test-jtag_agent:
	@$(call verilator_test,jtag_agent,tb_jtag_agent,dv/agents/wk_jtag_agent.sv \
	  dv/unit/dbg/tb_jtag_agent.sv,+verilator+seed+71 +seed=71)

# Unit test of the JTAG debug transport and the Debug Module with the JTAG agent, the hart
# model, the system-bus slave and the reference model (doc/testplan_dbg.rst): dbg on
# edge-application, dbg_sensor on sensor-gateway (the DM is the same in both; the IDCODE and
# the package come from each configuration). Covergroups are built in (--coverage-user).
DBG_TB_DIR := dv/unit/dbg
DBG_TB_SOURCES := rtl/pkg/wk_pkg.sv rtl/pkg/wk_dbg_pkg.sv $(COMMON_TB_SOURCES) \
                  -f rtl/dbg/wk_dbg.f $(addprefix -f ,$(wildcard dv/assertions/dbg/wk_dbg_sva.f)) \
                  --coverage-user +incdir+$(DBG_TB_DIR) dv/agents/wk_jtag_agent.sv \
                  $(DBG_TB_DIR)/dbg_tb_pkg.sv $(DBG_TB_DIR)/dbg_tb_model_pkg.sv \
                  $(DBG_TB_DIR)/dbg_tb_hart.sv $(DBG_TB_DIR)/dbg_tb_sba.sv \
                  $(DBG_TB_DIR)/dbg_tb_cov.sv $(DBG_TB_DIR)/tb_dbg.sv

UNIT_TESTS += dbg dbg_sensor

# $(call dbg_tb_run,name,configuration,seed)
# Verilator's default error limit of 1: the first failed assertion or reference check stops
# the run with a non-zero exit (a run that reached $finish with fewer errors than a higher
# limit would pass).
dbg_tb_run = $(call verilator_test,$(1),tb_dbg,rtl/pkg/wk_cfg_pkg_$(2).sv $(DBG_TB_SOURCES),\
             +verilator+seed+$(3) +seed=$(3) \
             && $(WK_PYTHON) dv/coverage/wk_cov_report.py $(BUILD_DIR)/$(1)/coverage.dat)

test-dbg:
	@$(call dbg_tb_run,dbg,edge,81)

test-dbg_sensor:
	@$(call dbg_tb_run,dbg_sensor,sensor,82)
