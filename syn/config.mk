export PLATFORM    = asap7
export DESIGN_NAME = $(DESIGN)

# SOURCES
# The file list of the build that contains the block, without the macro models, because
# the PDK supplies the macros. FILELIST names another build's list when the block is one
# part of it (dhk_poly_engine from dhk_poly).
FILELIST  ?= $(DESIGN)
DHK_ROOT  := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DHK_FILES := $(shell sed -e 's/\#.*//' $(DHK_ROOT)/rtl/filelists/$(FILELIST).f)
DHK_RAMS  := $(basename $(notdir $(filter rtl/macros/%,$(DHK_FILES))))

export VERILOG_FILES = $(addprefix $(DHK_ROOT)/,$(filter-out rtl/macros/%,$(DHK_FILES)))
export SDC_FILE      = $(DHK_ROOT)/syn/constraint.sdc

export ADDITIONAL_LEFS = $(foreach ram,$(DHK_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(DHK_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*

# SYNTHESIS
# The gadgets keep their hierarchy through the keep_hierarchy attribute in their RTL, not
# through SYNTH_KEEP_MODULES, because the front end gives every instance its own module
# name. With the generic ABC pass off, cell mapping is the only ABC run, and it works on
# one module at a time, so it never sees logic on both sides of a gadget boundary.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# An empty adder map turns off full-adder extraction, which regroups XOR and majority
# logic of unrelated signals.
export ADDER_MAP_FILE :=

# CORNERS
# The macro libraries exist at one corner only, so the same files serve both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION      ?= 40
export PLACE_DENSITY         ?= 0.60

# Every entry of the CBD buffer of dhk_rng_cbd can be written from every ranked chunk, and
# that crossbar leaves tens of thousands of violations in detailed routing at 40 %.
ifeq ($(DESIGN),dhk_rng_cbd)
export CORE_UTILIZATION       = 25
export PLACE_DENSITY          = 0.45
endif
export MACRO_PLACE_HALO       = 2 2

# TIMING REPAIR
# Hold is repaired to 20 ps above zero, because the parasitics of the detailed route add
# up to about 10 ps of hold on macro pins that the estimate after global routing misses.
export HOLD_SLACK_MARGIN      = 20
