# OpenROAD flow settings for wk_core and its units on ASAP7, one file for every run:
#   make -C $FLOW_HOME DESIGN_CONFIG=<repository>/syn/config.mk WK_CFG=sensor [WK_UNIT=<module>]
# WK_CFG selects the configuration's file list (sensor is the one taken through layout).
# WK_UNIT selects the top: wk_core (the default, make synth) or one first-level unit of it
# (make synth-unit, make pnr), synthesized and laid out as its own top with the constraints of
# syn/wk_core.sdc for that unit. UNIT_PARAMS names one of the parameter sets below for a module
# that the core instantiates with other values than its defaults.

WK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WK_CFG ?= sensor
WK_UNIT ?= wk_core
export WK_UNIT

export DESIGN_NAME = $(WK_UNIT)
export DESIGN_NICKNAME = $(WK_UNIT)_$(WK_CFG)$(if $(UNIT_PARAMS),_$(UNIT_PARAMS))
export PLATFORM = asap7

# Source files of a .f list (comments removed, nested -f lists expanded), as absolute paths.
# (Empty without an argument: the flow exports every variable, this one included.)
wk_flist = $(if $(1),$(foreach w,$(shell sed -e 's:[[:space:]]*//.*::' -e 's:^-f[[:space:]]*:@:' \
             $(WK_ROOT)/$(1)),$(if $(filter @%,$(w)),$(call wk_flist,$(w:@%=%)),$(WK_ROOT)/$(w))))

export VERILOG_FILES = $(call wk_flist,rtl/wk_$(WK_CFG).f)
# One SDC for the core and every unit: it constrains the top named by DESIGN_NAME.
export SDC_FILE = $(WK_ROOT)/syn/wk_core.sdc
# Port budgets of the units' neighbours, sourced by the SDC for a unit top.
export WK_UNIT_BUDGET = $(WK_ROOT)/syn/wk_unit_budget.tcl
# Bit ranges of the units' struct-port fields for those budgets, from the elaborated design.
export WK_PORT_FIELDS = $(WK_ROOT)/syn/wk_port_fields.py
# The ports' minimum delays (hold) for the SDC, and the check of them for the timing scripts.
export WK_PORT_MIN = $(WK_ROOT)/syn/wk_port_min.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Hierarchical synthesis: ABC maps one kept module at a time instead of the flattened core,
# whose mapping needs more memory than a shared build machine has (over 7 GB with the area
# script, killed before it finished). Modules estimated above SYNTH_MINIMUM_KEEP_SIZE NAND2
# equivalents keep their hierarchy, smaller ones are flattened into their parent: 10,000 keeps
# the units' large blocks (register files, issue queues, predictor tables, FPU stages) as their
# own mapping jobs while the small glue modules are still optimized with their user.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000
# Every first-level unit of wk_core keeps its own module whatever its size, so that the
# netlist's first hierarchy level is the units and cells and paths are counted per unit (the
# small ones, the bus interface, the AXI crossing, the power controller, dispatch and the glue
# of the FPU, the prefetcher and the ROB, would otherwise be flattened into wk_core). The
# slang front end names a module after its instance ("wk_biu$wk_core.u_biu"); the wk_core
# reset synchronizers (two flops each) stay wk_core's own logic.
WK_UNITS = bpu btbpf ftq ifu decode rename dispatch isu exu fpu lsu dcache rob mmu biu axi_cdc pmu
ifeq ($(WK_UNIT),wk_core)
  export SYNTH_KEEP_MODULES = $(foreach u,$(WK_UNITS),wk_$(u)$$wk_core.u_$(u))
endif
# ABC's area script (one structural choice pass, then delay-constrained mapping to the clock
# period, buffering and sizing) instead of its speed script, whose five rounds of resynthesis
# took 12 minutes on one kept module of about 1/20 of the core: the whole core would need
# hours. The mapping still meets the period where the logic allows it; the timing step
# measures the result.
export ABC_AREA = 1
# The flow reads the clock period from the SDC only when it is a literal; give it the core's.
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Arrays that the RTL builds from flops on purpose are inferred as memories before they are
# mapped to flops: the L1-BTB's data array (16 sets of four 72-bit entries, 4,608 bits) is read
# and compared in one cycle, which no RAM macro allows. The flow's 4,096-bit limit is meant for
# arrays that belong in RAM macros; the RAM wrappers keep every flop array under it.
export SYNTH_MEMORY_MAX_BITS = 8192

# Slow corner for setup, fast corner for hold; the RAM macros' views join both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro of the RAM wrappers' table (rtl/common/wk_ram_macro_pkg.sv); the flow treats them
# as black boxes in synthesis, so the project's simulation models in the file list are ignored.
WK_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
            fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 \
            fakeram_512x8 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(WK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(WK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# No adder mapping: synthesis keeps the RTL's adders for the flow's own mapping.
export ADDER_MAP_FILE :=

# ------------------------------------------------------------------------------------------
# Parameter sets of units synthesized as their own tops (UNIT_PARAMS=<name>). A set is the
# flow's list of names and values; it is named here rather than given on the command line
# because the flow passes its command line through a quoted shell string, which a sized literal
# would break. Edge-application (wk_isu's instances): the integer, memory and FP issue queues
# (PORT_FU and HEAD_FU as wk_isu builds them from the wk_fu_e classes), the integer register
# file. Either configuration: decode and the ROB as wk_core instantiates them (with the FPU).
WK_PARAMS_iq_int_edge = ENTRIES 20 PORTS 3 PORT_FU 48'h0004001a0022 HEAD_FU 16'h0020
WK_PARAMS_iq_mem_edge = ENTRIES 12 PORTS 1 HAS_STD 1 PORT_FU 16'h0040
WK_PARAMS_iq_fp_edge = ENTRIES 12 PORTS 1 OPERANDS 3 PORT_FU 16'h0380
WK_PARAMS_rf_int_edge = NREGS 96 NR 9 NW 5 ZERO_REG 1
WK_PARAMS_fpu_present = FPU_PRESENT 1'b1
# The first-level units that wk_core instantiates with other parameters than their defaults
# take their set without UNIT_PARAMS; every other unit's defaults are wk_core's values.
WK_UNIT_PARAMS_wk_decode = fpu_present
WK_UNIT_PARAMS_wk_rob = fpu_present
WK_PARAM_SET = $(or $(UNIT_PARAMS),$(WK_UNIT_PARAMS_$(WK_UNIT)))
ifneq ($(WK_PARAM_SET),)
  ifeq ($(WK_PARAMS_$(WK_PARAM_SET)),)
    $(error config.mk: no parameter set $(WK_PARAM_SET))
  endif
endif
export VERILOG_TOP_PARAMS = $(WK_PARAMS_$(WK_PARAM_SET))

# ------------------------------------------------------------------------------------------
# Layout (make pnr: the stock flow from synthesis to the final report, one unit per run). The
# core is sized from the synthesized area (cells and macros) at 45 % utilization, or larger
# where the unit's pins need more perimeter: at 0.15 um of core edge per pin (the pin placer
# has a slot every 0.1 um at its two-track spacing on M4 and M5; two thirds of them are used,
# so that the pins' routes can leave the edge), a square core of side pins x 0.15 / 4. The
# pin count (port bits of the synthesized top) and the area (Yosys's stat of the top with its
# kept modules) are read once synthesis has written them. The flow places the RAM macros
# (MACRO_PLACE_HALO above) and the pins.
WK_UTIL_MAX = 45
# Power controller: seven clock gates and a few flops, below the smallest core that the
# platform's power grid (M5/M6 straps) fits.
WK_UTIL_wk_pmu = 5
# Computed once when this file is read (:=): the flow runs every step in a new make that reads
# it again after synthesis, whereas a recursively expanded value would run awk over the netlist
# for every command and every $(shell) of every step (on a 260,000-cell netlist that kept the
# flow in its makefiles for half an hour). The flow defines its folder variables after reading
# this file, so the synthesis outputs' paths are built here the way the flow builds them.
# Called for a unit only: the whole core is not laid out, and its netlist is large.
WK_SYNTH_OUT = $(or $(WORK_HOME),.)/$(1)/$(PLATFORM)/$(DESIGN_NICKNAME)/$(or $(FLOW_VARIANT),base)
ifeq ($(WK_UNIT),wk_core)
  export CORE_UTILIZATION = $(WK_UTIL_MAX)
else
  WK_UTIL_SYNTH := $(shell awk -v top=$(WK_UNIT) -v max=$(WK_UTIL_MAX) \
    -f $(WK_ROOT)/syn/wk_core_util.awk $(call WK_SYNTH_OUT,reports)/synth_stat.txt \
    $(call WK_SYNTH_OUT,results)/1_2_yosys.v 2>/dev/null)
  export CORE_UTILIZATION := $(or $(WK_UTIL_$(WK_UNIT)),$(WK_UTIL_SYNTH),$(WK_UTIL_MAX))
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# Placement density a little above what the utilization gives, so that global placement
# spreads the cells over the core instead of packing them at the flow's 0.60.
export PLACE_DENSITY_LB_ADDON = 0.10
# The per-corner slack, routed-net and area summary that make pnr reads (wk_pnr_report.py).
export POST_FINAL_REPORT_TCL = $(WK_ROOT)/syn/wk_pnr_final.tcl
