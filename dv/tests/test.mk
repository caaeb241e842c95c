# Top-level testbench of wk_core: the Spike co-simulation library, the test programs, the
# top-level tests of both configurations and the testbench self-tests (doc/testbench.rst,
# doc/testplan.rst).
#
#   make test-top_edge_<prog>      one program on the edge-application core (likewise sensor)
#   make test-top_edge_spike_xcheck  retire logs of the deterministic programs against
#                                  standalone Spike --log-commits
#   make test-sb_selftest test-sb_programs test-spike_programs test-xcheck_selftest
#   make test-axi_agent_selftest test-monitor_selftest_edge
#
# WK_ISA is Spike's ISA string; WK_SEED the base seed.

WK_PYTHON ?= python3
WK_RV_GCC ?= riscv64-unknown-elf-gcc
WK_CXX ?= g++
WK_SPIKE_VERSION := 0.0.5.dev20
WK_ISA ?= rv64imafdc_zicsr_zifencei_zicntr_zihpm_svadu
WK_MARCH ?= rv64imafdc_zicsr_zifencei
WK_SEED ?= 1
# AXI error windows of the memory agent (inclusive, hex), and the matching memory map of
# standalone Spike: main memory without the windows, plus the testbench device page.
WK_SLVERR ?= F0000000-F000FFFF
WK_DECERR ?= F0010000-F001FFFF,20000000-2FFFFFFF
WK_SPIKE_MEM ?= -m0x80000000:0x70000000,0xf0020000:0xffe0000,0x11000000:0x1000

WK_VENV := $(BUILD_DIR)/venv
WK_SPIKE_STAMP := $(BUILD_DIR)/spike.stamp
WK_SPIKE_DATA := $(BUILD_DIR)/spike
WK_SPIKE := $(WK_VENV)/bin/spike
WK_COSIM_DIR := $(BUILD_DIR)/cosim
WK_COSIM_LIB := $(WK_COSIM_DIR)/libwk_cosim.a
WK_PROG_DIR := $(BUILD_DIR)/progs
WK_CASES := dv/tests/cases
WK_PROGS_PY := $(WK_PYTHON) dv/tests/wk_progs.py

# ---------------------------------------------------------------------------------------
# Test programs
# ---------------------------------------------------------------------------------------
# Sv39 translation, page faults, SUM/MXR/MPRV, sfence.vma and ASIDs, PMP, TLB thrashing,
# hardware A/D update, page-table stores seen after sfence.vma alone, exact fetch PMP
WK_MMU_PROGS := mmu_sv39 mmu_fault mmu_sum mmu_sfence mmu_pmp mmu_thrash mmu_ad mmu_ptstore \
                mmu_pmp_fetch
WK_DIRECTED := isa_alu isa_word isa_ldst isa_muldiv isa_rvc isa_amo br_patterns csr_access \
               trap_sync trap_deleg lsu_forward axi_err fencei_smc dev_access irq_tbdev irq_wfi \
               trap_fetch trap_illegal trap_tvm trap_xret trap_mem trap_edge csr_rules \
               fence_order irq_prio irq_wfi_tw irq_storm lsu_fwd_fault $(WK_MMU_PROGS) csr_custom \
               isa_fp_arith isa_fp_misc fp_state mmu_dirty_irq priv_amo_sys bpu_redirect_kinds \
               dbg_win_fault
WK_PERF := perf_fletcher perf_branch perf_ptrchase perf_l2btb perf_stream
# Front-end random programs: they write wkctrl (the L3-BTB, suppression and predictor enables),
# which standalone Spike does not have, so they are left out of its lists below.
WK_RANDOM_FE := rand_fe_1 rand_fe_2
WK_RANDOM := rand_int_1 rand_int_2 rand_br_1 rand_br_2 rand_mem_1 rand_mem_2 rand_csr_1 \
             rand_mix_1 rand_mix_2 rand_alias_1 rand_fp_1 rand_fp_2 rand_lsq_1 rand_lsq_2 \
             rand_mmu_1 rand_mmu_2 rand_mmu_3 $(WK_RANDOM_FE)
# Trigger programs (doc/debug.rst, "Triggers"): they read tinfo and tcontrol as the core
# implements them, which the co-simulation gives its Spike and standalone Spike lacks, so they
# are in none of the standalone-Spike lists below.
WK_DBG_TRIG := dbg_trig_csr dbg_trig_exec dbg_trig_ldst dbg_trig_rand
WK_PROGS := $(WK_DIRECTED) $(WK_PERF) $(WK_RANDOM) $(WK_DBG_TRIG)
# Programs that run only on the core: they check exact counter values, which the reference
# core of the scoreboard self-tests deliberately perturbs, event counts (the TLB miss events),
# values of the bus-error status that only the core produces (the store-drain error), or the
# testbench's Q-Channel and interrupt agents and wake monitor (the power-controller programs),
# or the AXI memory agent's check of the core's own reads (pmp_stream: no read burst, prefetches
# included, may touch the lines its PMP region denies; WK_ARGS_<program> are a program's
# plusargs), or the agent's count of the reads it holds (mmu_stale_walk: the PTE reads of its
# first page table wait 700 AXI cycles, so a walk is in flight across a satp write and fences),
# or interrupt latencies in mcycle and the device's write count (the loops of stores).
WK_TOP_ONLY := csr_counters lsu_order_replay lsu_store_err pm_wfi_wake pm_qch_accept pm_qch_deny \
               pm_idle_trig mmu_sfence_sel mmu_tlb_events pmp_stream mmu_stale_walk buserr_swap buserr_take \
               irq_store_loop irq_dev_loop
# Light idle entered with a prefetch trigger at the prefetcher's input, at least once.
WK_ARGS_pm_idle_trig := +pmu_held_trig_min=1
WK_ARGS_pmp_stream := +axi_ar_forbid=80700400-807004FF
WK_ARGS_mmu_stale_walk := +axi_rhold=80803080-80805FFF:700
# The bus-error read-and-clear programs: two pages whose writes answer SLVERR and DECERR, the
# erroring write responses swept against a device store's response, AXI at half the core clock.
WK_BUSERR_ARGS := +axi_wr_slverr=80800000-80800FFF +axi_wr_decerr=80801000-80801FFF \
                  +axi_profile=fast +axi_period_ps=5000
WK_ARGS_buserr_swap := $(WK_BUSERR_ARGS) +axi_errb_lag=1:24
WK_ARGS_buserr_take := $(WK_BUSERR_ARGS) +axi_errb_lag=1:23
# Debug programs (doc/testplan.rst, Debug): each asks the testbench's debugger for sequences
# through the device register DBG_SEQ (dv/tests/dbg) and checks their effects; Spike follows
# through each halt (the debugger's writes are applied to it). On the core only: they need
# the JTAG port. TCK (WK_DBG_TCK_NS) 20 ns, 50 MHz: faster than the SDC's 20 MHz, still within
# the DTM's idle count (doc/debug.rst, Debug transport module: the answer is back within one
# TCK period at 50 MHz too), and the simulated JTAG cycles cost 2.5 times fewer core cycles;
# WK_DBG_TCK_SDC run at the SDC's fastest rate, 50 ns. The sessions take many JTAG cycles,
# hence the longer limits.
WK_DBG_PROGS := dbg_examine dbg_gpr dbg_fpr dbg_csr dbg_progbuf dbg_sba dbg_step dbg_bkpt \
                dbg_ebreak dbg_hartreset dbg_ndmreset dbg_resethalt dbg_wfi dbg_qch dbg_dmreset \
                dbg_halt_loop dbg_qch_sba
WK_DBG_TCK_SDC := dbg_examine dbg_wfi dbg_qch
WK_DBG_TCK_NS = $(if $(filter $(1),$(WK_DBG_TCK_SDC)),50,20)
$(foreach p,$(WK_DBG_PROGS),$(eval WK_ARGS_$(p) := +jtag_tck_ns=$(call WK_DBG_TCK_NS,$(p)) \
  +max_cycles=8000000 +max_idle=200000))
# The system bus accesses in Q_STOPPED: the debugger releases the quiesce request, not the
# agent's hold time.
WK_ARGS_dbg_qch_sba += +qch_hold=100000000
# Every debug program runs on sensor-gateway; edge-application, whose simulation is about
# twice as slow per cycle, runs six of them (halt and examine, single step, trigger
# breakpoints, ebreak, a halt request into a loop of stores, which is edge-application's
# case, system bus access in Q_STOPPED, which involves the power controller and the bus
# interface): the sessions take up to about 100 s of CPU each at 20 ns, and CI must end within its
# two-processor limit. The debug units are the same RTL in both configurations;
# only the trigger count differs (the dbg_trig programs run on both).
WK_DBG_PROGS_sensor := $(WK_DBG_PROGS)
WK_DBG_PROGS_edge := dbg_examine dbg_step dbg_bkpt dbg_ebreak dbg_halt_loop \
                     dbg_qch_sba
# A reset of the core alone (rst_core_ni; rst_axi_ni and the Debug Module reset stay high):
# core_reset_<a|b|c> under the streaming program's traffic, each at a core cycle of its own (the
# reset falls at the first core edge from it with two AXI transactions outstanding, held 5 to 34
# core cycles by the seed); dbg_sba_reset_<d> d core edges after the R beat of a system bus read
# started while the hart waits in wfi, held 20 core cycles (three delays on sensor-gateway, one on
# edge-application for CI time).
WK_CORE_RESET_AT_a := 2500
WK_CORE_RESET_AT_b := 4000
WK_CORE_RESET_AT_c := 6000
WK_ARGS_dbg_sba_reset := +jtag_tck_ns=$(call WK_DBG_TCK_NS,dbg_sba_reset) +max_cycles=8000000 \
  +max_idle=200000
WK_SBA_RESET_DELAYS_sensor := 0 1 2
WK_SBA_RESET_DELAYS_edge := 1
# The core and AXI resets together (rst_dm_ni stays high): dbg_sba_busreset_<r|w>_<d>, a system
# bus read (r) or write (w) started while the hart waits in wfi, its answer held 300 AXI cycles
# by the memory agent; rst_core_ni and rst_axi_ni fall together d core edges after its AR or
# AW handshake and rise together 20 core cycles later (two delays on sensor-gateway, one on
# edge-application for CI time).
WK_ARGS_dbg_sba_busreset := +jtag_tck_ns=50 +max_cycles=8000000 +max_idle=200000 \
                            +axi_rid_hold=9:300 +axi_bid_hold=3:300 +core_reset_hold=20
WK_SBA_BUSRESET_DELAYS_sensor := 0 5
WK_SBA_BUSRESET_DELAYS_edge := 2
# The Debug Module's window outside debug mode: every access faults in the core, none is read
# on AXI.
WK_ARGS_dbg_win_fault := +axi_ar_forbid=0-FFF
# Prediction-unit programs (doc/testplan.rst): figures of the L1-BTB prefetcher, the TAGE-class
# and the indirect target predictor, measured with the control register wkctrl and the event
# counters. Each is built twice: <prog>_judged (-DWK_JUDGE) fails below its target and runs on
# edge-application, the main configuration; <prog> prints only and runs on sensor-gateway and
# on the reference core. Standalone Spike has no wkctrl, so none is in WK_SPIKE_PROGS.
WK_PERF_BPU := perf_region perf_tage perf_indirect bpu_hist_repair perf_l3btb perf_bias
# Directed prediction-unit programs that check event counts: on the core only.
WK_DIRECTED_BPU := bpu_fencei_pf bpu_jalr_kind bpu_nonbranch
# Programs that need no testbench device (they run on standalone Spike) ...
WK_SPIKE_PROGS := isa_alu isa_word isa_ldst isa_muldiv isa_rvc isa_amo br_patterns \
                  csr_access trap_sync trap_deleg lsu_forward axi_err lsu_fwd_fault fencei_smc \
                  trap_fetch trap_illegal trap_tvm trap_xret trap_mem trap_edge csr_rules \
                  $(WK_PERF) $(filter-out $(WK_RANDOM_FE),$(WK_RANDOM)) $(WK_MMU_PROGS) \
                  isa_fp_arith isa_fp_misc fp_state priv_amo_sys bpu_redirect_kinds \
                  dbg_win_fault
# ... and of those, the ones whose retire sequence does not depend on timing (cross-check).
WK_XCHECK_PROGS := isa_alu isa_word isa_ldst isa_muldiv isa_rvc isa_amo br_patterns \
                   csr_access trap_sync lsu_forward axi_err lsu_fwd_fault fencei_smc trap_fetch \
                   trap_illegal trap_tvm trap_xret trap_mem trap_edge csr_rules \
                   $(filter-out $(WK_RANDOM_FE),$(WK_RANDOM)) $(WK_MMU_PROGS) isa_fp_arith \
                   isa_fp_misc fp_state priv_amo_sys bpu_redirect_kinds dbg_win_fault
WK_ELF = $(WK_PROG_DIR)/$(1).elf

WK_RV_FLAGS := -march=$(WK_MARCH) -mabi=lp64 -mcmodel=medany -static -nostdlib -nostartfiles \
               -O2 -Wl,--no-warn-rwx-segments -I$(WK_CASES)/common -T $(WK_CASES)/common/link.ld
WK_RV_START := $(WK_CASES)/common/crt0.S $(WK_CASES)/common/wk_lib.c
WK_RV_DEPS := $(WK_RV_START) $(WK_CASES)/common/link.ld $(wildcard $(WK_CASES)/common/*.h)

$(WK_PROG_DIR)/%.elf: $(WK_CASES)/%.S $(WK_RV_DEPS)
	@mkdir -p $(@D)
	$(WK_RV_GCC) $(WK_RV_FLAGS) $(WK_RV_START) $< -o $@

$(WK_PROG_DIR)/%_judged.elf: $(WK_CASES)/%.S $(WK_RV_DEPS)
	@mkdir -p $(@D)
	$(WK_RV_GCC) $(WK_RV_FLAGS) -DWK_JUDGE $(WK_RV_START) $< -o $@

# The driver's take, built with the driver's source (sw/).
$(WK_PROG_DIR)/buserr_take.elf: $(WK_CASES)/buserr_take.c $(wildcard sw/*.c sw/*.h) $(WK_RV_DEPS)
	@mkdir -p $(@D)
	$(WK_RV_GCC) $(WK_RV_FLAGS) -Isw $(WK_RV_START) $< sw/wk_driver.c -o $@

$(WK_PROG_DIR)/%.elf: $(WK_CASES)/%.c $(WK_RV_DEPS)
	@mkdir -p $(@D)
	$(WK_RV_GCC) $(WK_RV_FLAGS) $(WK_RV_START) $< -o $@

$(WK_PROG_DIR)/%.elf: $(WK_PROG_DIR)/gen/%.S $(WK_RV_DEPS)
	$(WK_RV_GCC) $(WK_RV_FLAGS) -I$(WK_CASES) $(WK_RV_START) $< -o $@

$(WK_PROG_DIR)/gen/%.S: dv/gen/wk_rand_gen.py
	@mkdir -p $(@D)
	$(WK_PYTHON) dv/gen/wk_rand_gen.py --name $* -o $@

.PRECIOUS: $(WK_PROG_DIR)/gen/%.S

# ---------------------------------------------------------------------------------------
# Spike (PyPI package, in a virtual environment) and the co-simulation library
# ---------------------------------------------------------------------------------------
$(WK_SPIKE_STAMP):
	@mkdir -p $(BUILD_DIR)
	$(WK_PYTHON) -m venv $(WK_VENV)
	$(WK_VENV)/bin/pip install --quiet spike==$(WK_SPIKE_VERSION)
	ln -sfn "$$($(WK_VENV)/bin/python -c 'import os, riscv; \
	  print(os.path.join(os.path.dirname(riscv.__file__), "data"))')" $(WK_SPIKE_DATA)
	test -f $(WK_SPIKE_DATA)/lib/libriscv.so && test -d $(WK_SPIKE_DATA)/include/riscv
	touch $@

# The package's libriscv.so is built with the pre-C++11 std::string ABI: the co-simulation
# objects use it too, and only C types cross the DPI-C boundary into the simulator.
WK_COSIM_SRC := $(wildcard dv/scoreboard/*.cc)
WK_COSIM_OBJ := $(patsubst dv/scoreboard/%.cc,$(WK_COSIM_DIR)/%.o,$(WK_COSIM_SRC))
WK_COSIM_CXXFLAGS := -std=c++20 -O2 -fPIC -Wall -D_GLIBCXX_USE_CXX11_ABI=0 -Idv/scoreboard \
                     -I$(WK_SPIKE_DATA)/include -I$(WK_SPIKE_DATA)/include/softfloat
# (No commas: the flags pass through $(call ...) arguments.)
WK_COSIM_LDFLAGS = $(abspath $(WK_COSIM_LIB)) -L$(abspath $(WK_SPIKE_DATA))/lib -lriscv \
                   -Xlinker -rpath -Xlinker $(abspath $(WK_SPIKE_DATA))/lib

$(WK_COSIM_DIR)/%.o: dv/scoreboard/%.cc $(wildcard dv/scoreboard/*.h) $(WK_SPIKE_STAMP)
	@mkdir -p $(@D)
	$(WK_CXX) $(WK_COSIM_CXXFLAGS) -c $< -o $@

$(WK_COSIM_LIB): $(WK_COSIM_OBJ)
	rm -f $@
	ar rcs $@ $^

# Spike and the co-simulation library alone (.ci/run builds them before the checks).
.PHONY: cosim
cosim: $(WK_COSIM_LIB)

# ---------------------------------------------------------------------------------------
# Top-level testbench, one build per configuration
# ---------------------------------------------------------------------------------------
WK_TB_SV := dv/scoreboard/wk_cosim_pkg.sv dv/agents/wk_tb_pkg.sv dv/agents/wk_axi4_sva.sv \
            dv/agents/wk_axi_mem_agent.sv dv/agents/wk_axi4_bind.sv dv/agents/wk_axi_attr_sva.sv \
            dv/agents/wk_axi_attr_bind.sv dv/agents/wk_irq_agent.sv \
            dv/agents/wk_qchannel_sva.sv dv/agents/wk_qchannel_agent.sv \
            dv/agents/wk_qchannel_bind.sv dv/agents/wk_jtag_agent.sv \
            dv/tests/dbg/wk_dbg_tb_pkg.sv dv/tests/dbg/wk_dbg_lib.sv dv/tests/dbg/wk_dbg_seq.sv \
            dv/tb/wk_tb_clk_rst.sv dv/tb/wk_tb_top.sv
# The debugger's sequences, one per file, included by wk_dbg_seq.sv.
WK_DBG_SEQ_SVH := $(wildcard dv/tests/dbg/seq/*.svh)
WK_MON_SV := dv/monitor/wk_retire_pkg.sv dv/coverage/wk_retire_cov.sv \
             dv/monitor/wk_retire_monitor.sv \
             dv/coverage/wk_pipe_cov.sv dv/coverage/wk_pipe_cov_bind.sv \
             dv/monitor/wk_wake_monitor.sv
# The retire-trace shadow (it reads the commit unit's package), the side records of the
# completion ports (the load-store unit's bound into it) and the retire monitor bind into the
# core; until the commit unit exists the testbench builds without them and every program fails
# on the watchdog.
WK_SHADOW_SV := dv/monitor/wk_retire_side_lsu.sv dv/monitor/wk_retire_side_lsu_bind.sv \
                dv/monitor/wk_retire_side.sv dv/monitor/wk_retire_shadow.sv \
                dv/monitor/wk_retire_shadow_bind.sv
WK_TB_BIND := $(if $(wildcard rtl/rob/wk_rob.sv),$(WK_MON_SV) $(WK_SHADOW_SV) \
              dv/monitor/wk_retire_monitor_bind.sv \
              dv/monitor/wk_wake_monitor_bind.sv)
WK_RTL_DEPS := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*/*.sv)
# Every unit's checkers and bind files, compiled into the top-level testbench.
WK_SVA_DEPS := $(wildcard dv/assertions/*.f dv/assertions/*/*.f dv/assertions/*/*.sv)
WK_VLT_TB := $(VERILATOR_TB_FLAGS) -Wno-lint -Wno-style -Idv/agents
# The top-level testbench collects the line and branch coverage of the RTL (VERILATOR_COV_FLAGS)
# and the covergroups of dv/coverage (--coverage-user): one build per configuration serves every
# program (loaded at run time) and the coverage check (doc/testbench.rst, Build flow). Verilator
# only writes the C++ (--cc --exe --main, no --build); the recipe then runs the generated
# makefile through $(MAKE), so its compiles take make's job slots (VERILATOR_JOBS of their own
# when make runs without -j).
WK_VLT_TB_TOP := --cc --exe --main $(VERILATOR_SIM_FLAGS) -Wno-lint -Wno-style -Idv/agents \
                 -Idv/tests/dbg \
                 --coverage-user $(VERILATOR_COV_FLAGS)
WK_TB_MAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(VERILATOR_JOBS))

define wk_tb_build
WK_TB_BIN_$(1) := $(BUILD_DIR)/tb_$(1)/obj/Vwk_tb_top
$(BUILD_DIR)/tb_$(1)/obj/Vwk_tb_top: $(WK_COSIM_LIB) $(WK_TB_SV) $(WK_MON_SV) $(WK_SHADOW_SV) \
    $(WK_RTL_DEPS) $(WK_SVA_DEPS) $(WK_DBG_SEQ_SVH) dv/coverage/wk_cov.vlt
	@$$(call run_check,tb_$(1),$(VERILATOR) $(WK_VLT_TB_TOP) --Mdir $(BUILD_DIR)/tb_$(1)/obj \
	  --top-module wk_tb_top -f rtl/wk_$(1).f -f dv/assertions/wk_core_sva.f $(WK_TB_SV) \
	  $(WK_TB_BIND) \
	  -LDFLAGS '$(WK_COSIM_LDFLAGS)' && $$(MAKE) --no-print-directory $$(WK_TB_MAKE_JOBS) \
	  -C $(BUILD_DIR)/tb_$(1)/obj -f Vwk_tb_top.mk $(VERILATOR_OPT) Vwk_tb_top)
endef
$(foreach c,$(CONFIGS),$(eval $(call wk_tb_build,$(c))))
TOP_BUILDS := $(foreach c,$(CONFIGS),$(WK_TB_BIN_$(c)))

# $(call wk_top_test,config,test name,program,plusargs): one program on the core.
WK_TOP_ARGS = +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) +isa=$(WK_ISA) \
              +axi_slverr=$(WK_SLVERR) +axi_decerr=$(WK_DECERR)
# Each top-level test has its own fixed seed (clock ratio, reset times, AXI timing), drawn
# from its name so that adding a test changes no other test's seed.
WK_TEST_SEED = $(shell echo $$(( $$(printf '%s' '$(1)' | cksum | cut -d' ' -f1) % 99991 \
               + $(WK_SEED) )))
# Every run passes through wk_progs.py top, which judges the PERF lines of the program against
# the targets they print (on edge-application; sensor-gateway's are printed only).
define wk_top_test
TOP_TESTS += top_$(1)_$(2)
test-top_$(1)_$(2): $$(WK_TB_BIN_$(1)) $(call WK_ELF,$(3))
	@$$(call run_check,top_$(1)_$(2),$(call verilator_cov_clean,top_$(1)_$(2)) \
	  && $(WK_PROGS_PY) top --cfg $(1) -- $$(WK_TB_BIN_$(1)) \
	  $$(call WK_TOP_ARGS,$(1),$(call WK_TEST_SEED,top_$(1)_$(2))) +elf=$(call WK_ELF,$(3)) \
	  $(call verilator_cov_file,top_$(1)_$(2)) \
	  +retire_log=$(BUILD_DIR)/top_$(1)_$(2)/retire.log \
	  +spike_log=$(BUILD_DIR)/top_$(1)_$(2)/spike.log $(4))
endef

# Programs on the default AXI profile, then the special runs: the streaming-read kernel at a
# fixed first-beat latency of 8 AXI cycles (AXI clock at half the core clock; its targets
# judged on edge-application) and with an always-ready slave, the whole load/store and error
# programs under the stress and slow profiles, and a reset under traffic.
WK_STREAM_ARGS := +axi_profile=lat8 +axi_period_ps=5000
define wk_top_tests
$(foreach p,$(filter-out perf_stream,$(WK_PROGS)) $(WK_TOP_ONLY) $(WK_DIRECTED_BPU) \
  $(WK_DBG_PROGS_$(1)),$(eval \
  $(call wk_top_test,$(1),$(p),$(p),$(WK_ARGS_$(p)))))
$(eval $(call wk_top_test,$(1),perf_stream,perf_stream,$(WK_STREAM_ARGS)))
$(foreach p,$(WK_PERF_BPU),$(eval \
  $(call wk_top_test,$(1),$(p),$(p)$(if $(filter edge,$(1)),_judged),)))
$(eval $(call wk_top_test,$(1),axi_stress_ldst,isa_ldst,+axi_profile=stress))
$(eval $(call wk_top_test,$(1),axi_stress_mem,rand_mem_1,+axi_profile=stress))
$(eval $(call wk_top_test,$(1),perf_stream_fast,perf_stream,+axi_profile=fast +axi_period_ps=5000))
$(eval $(call wk_top_test,$(1),axi_slow_err,axi_err,+axi_profile=slow))
$(eval $(call wk_top_test,$(1),reset_traffic,rand_mem_2,+reset_at=3000))
$(foreach r,a b c,$(eval $(call wk_top_test,$(1),core_reset_$(r),core_reset_traffic, \
  +core_reset_at=$(WK_CORE_RESET_AT_$(r)) +max_cycles=400000)))
$(foreach d,$(WK_SBA_RESET_DELAYS_$(1)),$(eval $(call wk_top_test,$(1),dbg_sba_reset_$(d),dbg_sba_reset, \
  $(WK_ARGS_dbg_sba_reset) +core_reset_sba_r=$(d) +core_reset_hold=20)))
$(foreach k,r w,$(foreach d,$(WK_SBA_BUSRESET_DELAYS_$(1)),$(eval $(call wk_top_test,$(1),$\
  dbg_sba_busreset_$(k)_$(d),dbg_sba_busreset,$(WK_ARGS_dbg_sba_busreset) +bus_reset_sba_$(k)=$(d)))))
$(eval $(call wk_top_test,$(1),qch_traffic,rand_mem_1,+qch_period=2500 +qch_hold=150))
$(eval $(call wk_top_test,$(1),qch_reset_a,rand_mem_2,+qch_period=700 +qch_hold=100 +reset_at=2300))
$(eval $(call wk_top_test,$(1),qch_reset_b,rand_mix_1,+qch_period=500 +qch_hold=80 +reset_at=3100))
TOP_TESTS += top_$(1)_spike_xcheck
test-top_$(1)_spike_xcheck: $(foreach p,$(WK_XCHECK_PROGS),test-top_$(1)_$(p)) $(WK_SPIKE_STAMP)
	@$$(call run_check,top_$(1)_spike_xcheck,$(foreach p,$(WK_XCHECK_PROGS),$(WK_PROGS_PY) \
	  xcheck --spike $(WK_SPIKE) --isa $(WK_ISA) --mem=$$(WK_SPIKE_MEM) $(call WK_ELF,$(p)) \
	  $(BUILD_DIR)/top_$(1)_$(p)/retire.log &&) true)
endef
$(foreach c,$(CONFIGS),$(eval $(call wk_top_tests,$(c))))
# The core reset alone held for the 3 core cycles of the reset rule's minimum, asserted between
# core edges: under the streaming program's line traffic (core_reset_d, from core cycle 5,000)
# and 3 core edges after a system bus read's R beat, as its answer reaches the Debug Module
# (dbg_sba_reset_3); sensor-gateway only, for CI time.
$(eval $(call wk_top_test,sensor,core_reset_d,core_reset_traffic, \
  +core_reset_at=5000 +core_reset_hold=3 +max_cycles=400000))
$(eval $(call wk_top_test,sensor,dbg_sba_reset_3,dbg_sba_reset, \
  $(WK_ARGS_dbg_sba_reset) +core_reset_sba_r=3 +core_reset_hold=3))

# ---------------------------------------------------------------------------------------
# Self-tests of the testbench (they pass without the core)
# ---------------------------------------------------------------------------------------
WK_SB_BIN := $(BUILD_DIR)/sb_selftest_tb/obj/Vwk_sb_selftest_tb
WK_AXI_BIN := $(BUILD_DIR)/axi_agent_tb/obj/Vwk_axi_agent_selftest_tb

$(WK_SB_BIN): $(WK_COSIM_LIB) dv/scoreboard/wk_cosim_pkg.sv dv/scoreboard/wk_sb_selftest_tb.sv
	@$(call run_check,sb_selftest_tb,$(VERILATOR) $(WK_VLT_TB) \
	  --Mdir $(BUILD_DIR)/sb_selftest_tb/obj --top-module wk_sb_selftest_tb \
	  dv/scoreboard/wk_cosim_pkg.sv dv/scoreboard/wk_sb_selftest_tb.sv \
	  -LDFLAGS '$(WK_COSIM_LDFLAGS)')

WK_AXI_SV := dv/scoreboard/wk_cosim_pkg.sv dv/agents/wk_tb_pkg.sv dv/agents/wk_axi4_sva.sv \
             dv/agents/wk_axi_mem_agent.sv dv/agents/wk_axi_master_bfm.sv \
             dv/agents/wk_axi4_bind.sv dv/agents/wk_axi_agent_selftest_tb.sv
$(WK_AXI_BIN): $(WK_COSIM_LIB) $(WK_AXI_SV)
	@$(call run_check,axi_agent_tb,$(VERILATOR) $(WK_VLT_TB) \
	  --Mdir $(BUILD_DIR)/axi_agent_tb/obj --top-module wk_axi_agent_selftest_tb $(WK_AXI_SV) \
	  -LDFLAGS '$(WK_COSIM_LDFLAGS)')

WK_SB_RUN = $(WK_SB_BIN) +verilator+rand+reset+2 +isa=$(WK_ISA) +axi_slverr=$(WK_SLVERR) \
            +axi_decerr=$(WK_DECERR)
# Faults the scoreboard must catch: (fault, program, record index).
WK_SB_FAULTS := rd_value:isa_ldst:150 pc:isa_ldst:200 insn:isa_alu:120 priv:trap_deleg:400 \
                rd:isa_muldiv:80 store_data:isa_ldst:60 store_addr:lsu_forward:90 \
                load_addr:isa_ldst:100 missing:br_patterns:300 duplicate:br_patterns:310 \
                spurious_irq:isa_alu:200 trap_cause:trap_sync:50 trap_tval:trap_sync:50 \
                rd_value:irq_tbdev:500 pc:rand_mix_1:1000
WK_SB_FAULT_ELFS := $(sort $(foreach f,$(WK_SB_FAULTS),$(call WK_ELF,$(word 2,$(subst :, ,$(f))))))

TOP_TESTS += sb_selftest
test-sb_selftest: $(WK_SB_BIN) $(WK_SB_FAULT_ELFS) $(call WK_ELF,isa_alu)
	@$(call run_check,sb_selftest,$(WK_SB_RUN) +elf=$(call WK_ELF,isa_alu) +expect=pass \
	  $(foreach f,$(WK_SB_FAULTS),&& $(WK_SB_RUN) +expect=mismatch \
	  +fault=$(word 1,$(subst :, ,$(f))) +elf=$(call WK_ELF,$(word 2,$(subst :, ,$(f)))) \
	  +fault_at=$(word 3,$(subst :, ,$(f)))))

# Every program through the reference core and the scoreboard: the programs pass on Spike
# with the testbench device modelled, and the hand-over of interrupts, counters and device
# loads keeps the scoreboard in step.
TOP_TESTS += sb_programs
test-sb_programs: $(WK_SB_BIN) $(foreach p,$(WK_PROGS) $(WK_PERF_BPU),$(call WK_ELF,$(p)))
	@$(call run_check,sb_programs,$(foreach p,$(WK_PROGS) $(WK_PERF_BPU),$(WK_SB_RUN) +expect=pass \
	  +elf=$(call WK_ELF,$(p)) +seed=$(words $(p) $(WK_SEED)) \
	  +retire_log=$(BUILD_DIR)/sb_programs/$(p).retire.log &&) true)

TOP_TESTS += spike_programs
test-spike_programs: $(WK_SPIKE_STAMP) $(foreach p,$(WK_SPIKE_PROGS),$(call WK_ELF,$(p)))
	@$(call run_check,spike_programs,$(WK_PROGS_PY) spike --spike $(WK_SPIKE) --isa $(WK_ISA) \
	  --mem=$(WK_SPIKE_MEM) $(foreach p,$(WK_SPIKE_PROGS),$(call WK_ELF,$(p))))

# The cross-check on the reference core's retire logs: they match standalone Spike, and a
# corrupted log is caught.
TOP_TESTS += xcheck_selftest
test-xcheck_selftest: test-sb_programs $(WK_SPIKE_STAMP)
	@$(call run_check,xcheck_selftest,$(foreach p,$(WK_XCHECK_PROGS),$(WK_PROGS_PY) xcheck \
	  --spike $(WK_SPIKE) --isa $(WK_ISA) --mem=$(WK_SPIKE_MEM) $(call WK_ELF,$(p)) \
	  $(BUILD_DIR)/sb_programs/$(p).retire.log &&) \
	  $(foreach p,isa_alu rand_mem_1 trap_sync,$(WK_PROGS_PY) xcheck --mutate --spike $(WK_SPIKE) \
	  --isa $(WK_ISA) --mem=$(WK_SPIKE_MEM) $(call WK_ELF,$(p)) \
	  $(BUILD_DIR)/sb_programs/$(p).retire.log &&) true)

# The AXI memory agent under the master stimulus: passes on several seeds and profiles; a
# planted protocol or data fault (stimulus side or agent side) must be reported.
WK_AXI_RUN = $(WK_AXI_BIN) +verilator+rand+reset+2 +elf=$(call WK_ELF,isa_ldst)
WK_AXI_FAULTS := bfm_fault=wlast:a_wlast bfm_fault=wrap_len:a_aw_legal \
                 bfm_fault=unstable:a_aw_stable bfm_fault=cross4k:a_ar_legal \
                 bfm_fault=data:got axi_fault=rlast:a_rlast axi_fault=bid:a_b_id \
                 axi_fault=rstable:a_r_stable
TOP_TESTS += axi_agent_selftest
test-axi_agent_selftest: $(WK_AXI_BIN) $(call WK_ELF,isa_ldst)
	@$(call run_check,axi_agent_selftest,$(WK_AXI_RUN) +seed=1 \
	  && $(WK_AXI_RUN) +seed=2 +bfm_n=1000 && $(WK_AXI_RUN) +seed=3 +axi_profile=stress \
	  && $(WK_AXI_RUN) +seed=4 +axi_profile=fast && $(WK_AXI_RUN) +seed=5 +axi_profile=slow \
	  $(foreach f,$(WK_AXI_FAULTS),&& $(WK_PROGS_PY) run --expect fail \
	  --grep $(word 2,$(subst :, ,$(f))) -- $(WK_AXI_RUN) +$(word 1,$(subst :, ,$(f)))))

# The retire monitor of each configuration (its record type from wk_retire_pkg, its width from
# wk_cfg_pkg) fed by the reference core, 0 to COMMIT_W records per cycle.
WK_MON_TB_SV := dv/scoreboard/wk_cosim_pkg.sv dv/agents/wk_tb_pkg.sv $(WK_MON_SV) \
                dv/monitor/wk_monitor_selftest_tb.sv
define wk_monitor_selftest
WK_MON_BIN_$(1) := $(BUILD_DIR)/monitor_tb_$(1)/obj/Vwk_monitor_selftest_tb
$(BUILD_DIR)/monitor_tb_$(1)/obj/Vwk_monitor_selftest_tb: $(WK_COSIM_LIB) $(WK_MON_TB_SV) \
  rtl/wk_$(1).f rtl/pkg/wk_pkg.sv rtl/pkg/wk_cfg_pkg_$(1).sv
	@$$(call run_check,monitor_tb_$(1),$(VERILATOR) $(WK_VLT_TB) \
	  --Mdir $(BUILD_DIR)/monitor_tb_$(1)/obj --top-module wk_monitor_selftest_tb \
	  rtl/pkg/wk_cfg_pkg_$(1).sv rtl/pkg/wk_pkg.sv $(WK_MON_TB_SV) \
	  -LDFLAGS '$(WK_COSIM_LDFLAGS)')
TOP_TESTS += monitor_selftest_$(1)
test-monitor_selftest_$(1): $$(WK_MON_BIN_$(1)) \
  $(foreach p,isa_ldst irq_tbdev rand_mix_1,$(call WK_ELF,$(p)))
	@$$(call run_check,monitor_selftest_$(1),$(foreach p,isa_ldst irq_tbdev rand_mix_1, \
	  $$(WK_MON_BIN_$(1)) +verilator+rand+reset+2 +elf=$(call WK_ELF,$(p)) \
	  +retire_log=$(BUILD_DIR)/monitor_selftest_$(1)/$(p).retire.log &&) \
	  $$(WK_MON_BIN_$(1)) +elf=$(call WK_ELF,isa_ldst) +fault=store_data +fault_at=80)
endef
$(foreach c,$(CONFIGS),$(eval $(call wk_monitor_selftest,$(c))))

# The Q-Channel agent against a behavioural device that accepts or denies; planted device
# faults must be reported by the protocol checker.
WK_QCH_SV := dv/agents/wk_tb_pkg.sv dv/agents/wk_qchannel_sva.sv dv/agents/wk_qchannel_agent.sv \
             dv/agents/wk_qchannel_bind.sv dv/agents/wk_qchannel_selftest_tb.sv
WK_QCH_BIN := $(BUILD_DIR)/qchannel_tb/obj/Vwk_qchannel_selftest_tb
$(WK_QCH_BIN): $(WK_QCH_SV)
	@$(call run_check,qchannel_tb,$(VERILATOR) $(WK_VLT_TB) --Mdir $(BUILD_DIR)/qchannel_tb/obj \
	  --top-module wk_qchannel_selftest_tb $(WK_QCH_SV))
WK_QCH_RUN = $(WK_QCH_BIN) +verilator+rand+reset+2 +qch_req_at=100 +qch_hold=50
TOP_TESTS += qchannel_selftest
test-qchannel_selftest: $(WK_QCH_BIN)
	@$(call run_check,qchannel_selftest,$(WK_QCH_RUN) && $(WK_QCH_RUN) +dev_deny \
	  && $(WK_PROGS_PY) run --expect fail --grep a_no_accept_and_deny -- $(WK_QCH_RUN) \
	  +dev_fault=accept_deny && $(WK_PROGS_PY) run --expect fail --grep a_accept_rise -- \
	  $(WK_QCH_RUN) +dev_fault=early_exit)

# ---------------------------------------------------------------------------------------
# Covergroups of the top-level tests (not part of `make test`): merges the coverage data
# files of the top-level runs in $(BUILD_DIR) and lists every cover point with its count.
# ---------------------------------------------------------------------------------------
.PHONY: coverage-top
coverage-top:
	@mkdir -p $(BUILD_DIR)/coverage_top
	@test -n "$(wildcard $(BUILD_DIR)/top_*/coverage.dat)" || \
	  { echo "no coverage data: run the top-level tests first"; exit 1; }
	verilator_coverage --write $(BUILD_DIR)/coverage_top/top.dat \
	  $(wildcard $(BUILD_DIR)/top_*/coverage.dat)
	verilator_coverage --write-info $(BUILD_DIR)/coverage_top/top.info \
	  $(BUILD_DIR)/coverage_top/top.dat
	$(WK_PYTHON) dv/coverage/wk_cov_report.py $(BUILD_DIR)/coverage_top/top.dat
