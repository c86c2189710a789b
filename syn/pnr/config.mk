# OpenROAD flow configuration for layout, one unit per run (ASAP7)
# TV_UNIT names the module. TV_PARAMS sets its parameters as NAME=VALUE words,
# and TV_RUN names the run where one module is laid out more than one way.

# The project Makefile includes syn/pnr/*.mk. Everything below is exported to
# the flow, so it only takes effect when the flow reads this file as its
# design configuration, and make synth is not redirected into build/pnr.
ifeq ($(abspath $(DESIGN_CONFIG)),$(abspath $(lastword $(MAKEFILE_LIST))))

TV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
TV_UNIT ?= tv_reg

# Synthesis file list
tv_flist_words = $(shell sed -e 's://.*$$::' -e 's/^[[:space:]]*-f[[:space:]]\+/-f:/' $(TV_ROOT)/$(1))
tv_flist = $(foreach word,$(call tv_flist_words,$(1)),$(if $(filter -f:%,$(word)),$(call tv_flist,$(patsubst -f:%,%,$(word))),$(word)))
TV_SYN_FLIST := $(call tv_flist,rtl/tv_top_syn.f)
undefine tv_flist_words
undefine tv_flist

export PLATFORM = asap7
export DESIGN_NAME = $(TV_UNIT)
export DESIGN_NICKNAME = $(or $(TV_RUN),$(TV_UNIT))

export VERILOG_FILES = $(addprefix $(TV_ROOT)/,$(filter %.v,$(TV_SYN_FLIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(TV_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(TV_SYN_FLIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(TV_SYN_FLIST)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(TV_PARAMS))
export SDC_FILE = $(TV_ROOT)/syn/constraint.sdc

export WORK_HOME ?= $(TV_ROOT)/build/pnr

# Front end and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = --no-proc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE =

# Memory macros
TV_MACROS = fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

export NUM_CORES ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)

endif
