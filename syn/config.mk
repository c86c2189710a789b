# OpenROAD flow configuration for ASAP7, of tv_top or of one unit
# TV_UNIT names the module (tv_top by default). TV_PARAMS sets its parameters
# as NAME=VALUE words, and TV_RUN names a layout run where one module is laid
# out more than one way.

TV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TV_UNIT ?= tv_top

# Synthesis file list
# Nested "-f" lists are expanded here because the flow takes plain file names.
tv_flist_words = $(shell sed -e 's://.*$$::' -e 's/^[[:space:]]*-f[[:space:]]\+/-f:/' $(TV_ROOT)/$(1))
tv_flist = $(foreach word,$(call tv_flist_words,$(1)),$(if $(filter -f:%,$(word)),$(call tv_flist,$(patsubst -f:%,%,$(word))),$(word)))
TV_SYN_FLIST := $(call tv_flist,rtl/tv_top_syn.f)

# The flow exports every variable, and these two would run sed with no file
undefine tv_flist_words
undefine tv_flist

export PLATFORM = asap7
export DESIGN_NAME = $(TV_UNIT)
export DESIGN_NICKNAME = $(or $(TV_RUN),$(TV_UNIT))

# TV_EXTRA_FILES adds the layout harness of a run that needs one
export VERILOG_FILES = $(addprefix $(TV_ROOT)/,$(filter %.v,$(TV_SYN_FLIST)) $(TV_EXTRA_FILES))
export VERILOG_INCLUDE_DIRS = $(addprefix $(TV_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(TV_SYN_FLIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(TV_SYN_FLIST)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(TV_PARAMS))
export SDC_FILE = $(TV_ROOT)/syn/constraint.sdc

export WORK_HOME ?= $(TV_ROOT)/build/syn

# Front end and corners
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Yosys proc lowers the processes, not slang
export SYNTH_SLANG_ARGS = --no-proc
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Left empty so that adders keep the flow's Kogge-Stone carry map instead of
# being rebuilt from the library's full-adder cells.
export ADDER_MAP_FILE =

# Memory macros behind tv_ram_sp_macro and tv_ram_1r1w_macro
TV_MACROS = fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Hold repair aims 10 ps past zero. With no margin, a path that ends a few
# tenths of a picosecond short after detailed routing (whose parasitics differ
# from the global-route estimate that repair works on) fails the run.
export HOLD_SLACK_MARGIN ?= 10

# Floorplan of the layout runs
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Share the machine with simulations
export NUM_CORES ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)
