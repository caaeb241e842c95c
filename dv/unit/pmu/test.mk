# Unit test of the power controller wk_pmu (see doc/pmu.rst, doc/testplan.rst): the Q-Channel
# agent with its protocol checker, a model of the core's units and a reference model of the
# sequencer. wk_pmu has no configuration-dependent parameter: the run with the
# sensor-application package differs only in its seed.
UNIT_TESTS += pmu pmu_sensor

# $(call pmu_tb_sources,cfg)
pmu_tb_sources = rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv rtl/common/wk_clock_gate.sv \
                 rtl/common/wk_sync.sv rtl/pmu/wk_pmu_seq.sv rtl/pmu/wk_pmu.sv \
                 dv/assertions/pmu/wk_pmu_sva.sv dv/assertions/pmu/wk_pmu_bind.sv \
                 dv/agents/wk_tb_pkg.sv -Idv/agents dv/agents/wk_qchannel_agent.sv \
                 dv/agents/wk_qchannel_sva.sv dv/agents/wk_qchannel_bind.sv \
                 -Idv/unit/pmu dv/unit/pmu/tb_pmu.sv

test-pmu:
	@$(call verilator_test,pmu,tb_pmu,$(call pmu_tb_sources,edge),+seed=11 +cycles=2000000)

test-pmu_sensor:
	@$(call verilator_test,pmu_sensor,tb_pmu,$(call pmu_tb_sources,sensor),+seed=29 \
	  +cycles=2000000)
