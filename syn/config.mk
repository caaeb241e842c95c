# OpenROAD flow settings for wk_core on ASAP7. Used as
#   make -C $FLOW_HOME DESIGN_CONFIG=<repository>/syn/config.mk WK_CFG=sensor
# WK_CFG selects the configuration's file list (sensor is the one taken through layout).

WK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WK_CFG ?= sensor

export DESIGN_NAME = wk_core
export DESIGN_NICKNAME = wk_core_$(WK_CFG)
export PLATFORM = asap7

# Source files of a .f list (comments removed, nested -f lists expanded), as absolute paths.
# (Empty without an argument: the flow exports every variable, this one included.)
wk_flist = $(if $(1),$(foreach w,$(shell sed -e 's:[[:space:]]*//.*::' -e 's:^-f[[:space:]]*:@:' \
             $(WK_ROOT)/$(1)),$(if $(filter @%,$(w)),$(call wk_flist,$(w:@%=%)),$(WK_ROOT)/$(w))))

export VERILOG_FILES = $(call wk_flist,rtl/wk_$(WK_CFG).f)
export SDC_FILE = $(WK_ROOT)/syn/wk_core.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Hierarchical synthesis: ABC maps one kept module at a time instead of the flattened core,
# whose mapping needs more memory than a shared build machine has (over 7 GB with the area
# script, killed before it finished). Modules estimated above SYNTH_MINIMUM_KEEP_SIZE NAND2
# equivalents keep their hierarchy, smaller ones are flattened into their parent: 10,000 keeps
# every unit and its large blocks (register files, issue queues, predictor tables, FPU stages)
# as their own mapping jobs while the small glue modules are still optimized with their user.
# The netlist keeps wk_core's units as its first hierarchy level, which gives per-unit figures.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000
# ABC's area script (one structural choice pass, then delay-constrained mapping to the clock
# period, buffering and sizing) instead of its speed script, whose five rounds of resynthesis
# took 12 minutes on one kept module of about 1/20 of the core: the whole core would need
# hours. The mapping still meets the period where the logic allows it; the timing step below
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
