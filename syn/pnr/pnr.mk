# Layout of the design unit by unit on ASAP7, with the final checks of each run

BUILD ?= build
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CONFIG := $(abspath syn/config.mk)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	WORK_HOME=$(PNR_WORK)
OPENROAD ?= openroad

# Runs
# A run is named after its module. A run at a reduced size or with the
# parameters of one instance has a name of its own and sets its module and
# parameters below.
PNR_WHOLE := tv_reg tv_dma tv_loop tv_pcm tv_act128 tv_col
PNR_HARNESS := tv_loop_gated
PNR_SPLIT := tv_det_softmax tv_det_smooth tv_det_fifo \
	tv_fft_stage1 tv_fft_twiddle1 tv_fft_stage2 tv_fft_twiddle2 tv_fft_stage3 tv_fft_split \
	tv_mel_power tv_mel_acc tv_mel_weigh tv_mel_band tv_mel_ring \
	tv_post_requant4 tv_post_param tv_post_gate tv_post_pack \
	tv_sched_copy tv_sched_desc \
	tv_wdec_decode tv_wdec_dense8 tv_wdec_steps
TV_UNITS ?= $(PNR_WHOLE) $(PNR_SPLIT) $(PNR_HARNESS) $(PNR_GLUE)

# Instance parameters of the split tv_fft, as set in tv_fft
PNR_MODULE_tv_fft_stage1 := tv_fft_stage
PNR_PARAMS_tv_fft_stage1 := IN_W=18 ROT_W=18 DEPTH=256 LOG2_DEPTH=8
PNR_MODULE_tv_fft_stage2 := tv_fft_stage
PNR_PARAMS_tv_fft_stage2 := IN_W=19 ROT_W=19 DEPTH=32 LOG2_DEPTH=5
PNR_MODULE_tv_fft_stage3 := tv_fft_stage
PNR_PARAMS_tv_fft_stage3 := IN_W=19 ROT_W=19 DEPTH=4 LOG2_DEPTH=2
PNR_MODULE_tv_fft_twiddle1 := tv_fft_twiddle
PNR_PARAMS_tv_fft_twiddle1 := IN_W=19 OUT_W=19 LOG2_SIZE=9
PNR_MODULE_tv_fft_twiddle2 := tv_fft_twiddle
PNR_PARAMS_tv_fft_twiddle2 := IN_W=20 OUT_W=19 LOG2_SIZE=6

# The requantizer lanes are identical, so four of the 32 stand for all
PNR_MODULE_tv_post_requant4 := tv_post_requant
PNR_PARAMS_tv_post_requant4 := LANES=4

# tv_act at its full 768 words per buffer holds sixteen macros, and its
# detailed routing reached 21 GB in its first iteration. This run builds it
# with 128 words per buffer, eight 64 x 256 macros, with the same read funnel
# and write ports. make pnr-tv_act still lays out the full size.
PNR_MODULE_tv_act128 := tv_act
PNR_PARAMS_tv_act128 := WORDS=128

# The free and the gated clock tree in one run: tv_loop on the gated clock
# behind the clock gate, with flops on the free clock on the tv_sched side
PNR_MODULE_tv_loop_gated := tv_pnr_loop_gated
PNR_FILES_tv_loop_gated := syn/pnr/tv_pnr_loop_gated.v

# Flow settings of one run, as NAME=VALUE words

# Runs with memory macros place them with syn/pnr/macro_place.tcl, in column
# pairs whose pin edges face a shared channel. Every signal pin of a fakeram
# sits on one edge, and the detailed router of tv_dma grew past 14 GB when
# pin edges faced the backs of other macros across the halo. Each run sets a
# die that fits its columns with a strip above and below, and the IO pins keep
# to those two edges, because the outer columns turn their backs to the sides.
# The placer's congestion estimate stays above its target along the fixed pin
# edges, where moving cells cannot help, and in tv_dma its routability loop
# ran for 50 minutes without an end. These runs place without that loop, and
# global routing still checks the congestion.
pnr_macro_vars = MACRO_PLACEMENT_TCL=$(abspath syn/pnr/macro_place.tcl) CORE_UTILIZATION= \
	PLACE_PINS_ARGS="-exclude left:* -exclude right:*" TV_MACRO_ROWS=$(1) TV_MACRO_CHANNEL=36 \
	DIE_AREA="0 0 $(2) $(3)" CORE_AREA="2 2 $$(($(2) - 2)) $$(($(3) - 2))" \
	GPL_ROUTABILITY_DRIVEN=0
# Twelve 33.25 x 84 um weight-slot macros in two pairs of columns of three
PNR_VARS_tv_dma := $(call pnr_macro_vars,3,217,304)
# Hold repair of tv_dma aims 40 ps past zero. With the common 10 ps, the
# write data pins of the slot macros, whose clock arrives about 50 ps after
# that of the flops driving them, ended up to 15.5 ps short at the fast corner
# after detailed routing.
PNR_VARS_tv_dma += HOLD_SLACK_MARGIN=40
# Four 33.25 x 46.8 um ring macros in one row, with room above and below for
# the 512-bit read port
PNR_VARS_tv_mel_ring := $(call pnr_macro_vars,1,217,111)
# The two split buffers face each other across one channel
PNR_VARS_tv_fft_split := $(call pnr_macro_vars,1,111,128)
# The eight 8.36 x 33.6 um macros of the weight decoder's step queue, four
# to a bank, in two rows of two column pairs
PNR_VARS_tv_wdec_steps := $(call pnr_macro_vars,2,140,120)
# Sixteen activation macros in four pairs of columns of two, which leaves
# long top and bottom edges for about 1,650 IO pins
PNR_VARS_tv_act := $(call pnr_macro_vars,2,430,216)
# Eight 33.25 x 46.8 um macros of the reduced tv_act in one row of four pairs,
# on the same width for the IO pins
PNR_VARS_tv_act128 := $(call pnr_macro_vars,1,430,111)

pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_args = TV_RUN=$(1) TV_UNIT=$(call pnr_module,$(1)) TV_PARAMS="$(PNR_PARAMS_$(1))" \
	TV_EXTRA_FILES="$(PNR_FILES_$(1))" $(PNR_VARS_$(1))

.PHONY: pnr pnr-check pnr-clean pnr-gated-skew pnr-gated-skew-wc pnr-gated-skew-bc pnr-gated-run

# Every run is attempted, and the target fails if any of them missed
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@failed=""; \
	for run in $(TV_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) BUILD=$(BUILD) pnr-$$run \
	    || failed="$$failed $$run"; \
	done; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) BUILD=$(BUILD) pnr-check; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

pnr-%:
	@mkdir -p $(PNR_WORK)/check
	@echo "pnr $*: $(call pnr_module,$*) $(PNR_PARAMS_$*), log $(PNR_WORK)/$*.log"
	@$(PNR_FLOW) $(call pnr_args,$*) finish > $(PNR_WORK)/$*.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*.log; echo "pnr $*: flow failed"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) BUILD=$(BUILD) pnr-timing-$*

# A script on the routed design of run $(1), one OpenROAD session per corner,
# with the report check/$(2)_<corner>.txt.
# PNR_SDC=syn/constraint.sdc times a finished run against the SDC of the tree
# instead of the one the run wrote.
PNR_SDC ?=
pnr_each_corner = mkdir -p $(PNR_WORK)/check; \
	set -e; for corner in wc bc; do \
	  upper=$$(echo $$corner | tr a-z A-Z); \
	  TV_RESULTS=$(PNR_WORK)/results/asap7/$(1)/base \
	  TV_CORNER=$$corner \
	  TV_SDC=$(PNR_SDC) \
	  TV_REPORT=$(PNR_WORK)/check/$(2)_$$corner.txt \
	  TV_LIBS="$$($(PNR_FLOW) $(call pnr_args,$(1)) print-$${upper}_LIB_FILES | \
	    sed -n 's/^[A-Z]*_LIB_FILES: //p')" \
	  $(OPENROAD) -no_splash -exit $(3) > $(PNR_WORK)/check/$(2)_$$corner.log 2>&1 \
	    || { tail -20 $(PNR_WORK)/check/$(2)_$$corner.log; exit 1; }; \
	done

# Final timing at each corner, then the check
pnr-timing-%:
	@$(call pnr_each_corner,$*,$*,syn/pnr/final_timing.tcl)
	@python3 syn/pnr/check_run.py $* $(PNR_WORK)/logs/asap7/$*/base \
	  $(PNR_WORK)/reports/asap7/$*/base $(PNR_WORK)/check

# Paths between the free and the gated clock tree of the harness run, after
# layout
pnr-gated-run:
	@$(call pnr_each_corner,tv_loop_gated,tv_loop_gated_trees,syn/pnr/gated_run.tcl)
	@cat $(PNR_WORK)/check/tv_loop_gated_trees_wc.txt $(PNR_WORK)/check/tv_loop_gated_trees_bc.txt

# The flow up to macro placement, to look at a floorplan before a long run
pnr-floorplan-%:
	@mkdir -p $(PNR_WORK)
	@$(PNR_FLOW) $(call pnr_args,$*) floorplan > $(PNR_WORK)/$*_floorplan.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*_floorplan.log; exit 1; }
	@cat $(PNR_WORK)/results/asap7/$*/base/2_2_floorplan_macro.tcl

# The flow up to global routing. A run with many macros goes this far beside
# other runs, and make pnr-<run> then takes its detailed routing on from here
# with no other layout on the machine.
pnr-grt-%:
	@mkdir -p $(PNR_WORK)
	@$(PNR_FLOW) $(call pnr_args,$*) grt > $(PNR_WORK)/$*_grt.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*_grt.log; echo "pnr $*: flow failed"; exit 1; }

# The glue of a split unit: the unit with its children, which have runs of
# their own, as black boxes, and the children's pins as ports
# (syn/pnr/glue_synth.tcl). tv_top has no glue: with its units as black
# boxes it is wires and one tie cell.
PNR_GLUE_tv_fft := tv_fft_stage tv_fft_twiddle tv_fft_split
PNR_GLUE_tv_det := tv_det_softmax tv_det_smooth tv_det_fifo
PNR_GLUE_tv_mel := tv_mel_power tv_mel_band tv_mel_ring tv_mel_walk
PNR_GLUE_tv_mel_walk := tv_mel_acc tv_mel_weigh
# The glue of tv_post keeps its staging entries, lane-sum tree and job
# selection, so the 1,536-bit banks between them stay inside the run. With
# those as black boxes too, their pins made 9,536 ports, and the die that IO
# placement needed for them did not route in 24 GB. The gate stage of GRU
# layers, with its eight table ROMs, and the word assembly with its write
# combiner (47% of the glue's cells) have runs of their own: with both inside,
# the glue had 75,275 cells, and its detailed routing held more than 24 GB in
# its first iteration. The glue leaves out each connection that it would
# only buffer from one port to another (TV_GLUE_THROUGH=drop), such as the
# requantizer's results to the word assembly and the word assembly's writes
# to the unit's ports, because each would be two ports and a buffer with no
# logic between them.
PNR_GLUE_tv_post := tv_post_requant tv_post_param tv_post_gate tv_post_pack
# tv_sched_bind, tv_sched_stream and tv_sched_track are small and stay in the glue
PNR_GLUE_tv_sched := tv_sched_copy tv_sched_desc
# The run-length decoder with its digit stages is half of tv_wdec, which is
# past the whole-unit limit with two decode steps per cycle. The INT8 dense
# walk with its CSD recoders has a run of its own too, which keeps the glue
# under that limit, and so has the step queue with its two RAM banks.
PNR_GLUE_tv_wdec := tv_wdec_decode tv_wdec_dense8 tv_wdec_steps
# The children's pins are far more than the glue's cells need room for, and
# these runs set a core use at which IO placement finds slots for them.
# The glue of tv_post has 4,731 ports, for which IO placement needs a die
# perimeter of about 455 um, so it takes 36%.
PNR_VARS_tv_post_glue := TV_GLUE_THROUGH=drop CORE_UTILIZATION=36
PNR_VARS_tv_mel_glue := CORE_UTILIZATION=4
PNR_VARS_tv_fft_glue := CORE_UTILIZATION=20
PNR_VARS_tv_sched_glue := CORE_UTILIZATION=6
# The walk's glue holds its two 46 um tall table macros, which the core at
# the default use cannot hold
PNR_VARS_tv_mel_walk_glue := CORE_UTILIZATION=20
PNR_GLUE := $(patsubst PNR_GLUE_%,%_glue,$(filter PNR_GLUE_%,$(.VARIABLES)))
$(foreach u,$(patsubst %_glue,%,$(PNR_GLUE)),\
  $(eval PNR_MODULE_$(u)_glue := $(u))\
  $(eval PNR_VARS_$(u)_glue += SYNTH_BLACKBOXES="$(PNR_GLUE_$(u))" \
    SYNTH_SCRIPT=$(abspath syn/pnr/glue_synth.tcl)))

# Synthesis alone, for the cell count of a planned run
pnr-synth-%:
	@mkdir -p $(PNR_WORK)
	@$(PNR_FLOW) $(call pnr_args,$*) synth > $(PNR_WORK)/$*_synth.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*_synth.log; exit 1; }
	@sed -n 's/^ *\([0-9]*\) *[^ ]* cells$$/$* \1 cells/p' \
	  $(PNR_WORK)/reports/asap7/$*/base/synth_stat.txt

# Post-synthesis timing of one run's netlist, at both corners, with the
# block's timing script and the synthesis SDC
pnr-synth-timing-%:
	@mkdir -p $(PNR_WORK)/synth_timing/$*
	@set -e; for corner in wc bc; do \
	  upper=$$(echo $$corner | tr a-z A-Z); \
	  TV_NETLIST=$(PNR_WORK)/results/asap7/$*/base/1_2_yosys.v \
	  TV_TOP=$(call pnr_module,$*) \
	  TV_SDC=syn/constraint.sdc \
	  TV_REPORT_DIR=$(PNR_WORK)/synth_timing/$* \
	  TV_CORNER=$$corner \
	  TV_LIBS="$$($(PNR_FLOW) $(call pnr_args,$*) print-$${upper}_LIB_FILES | \
	    sed -n 's/^[A-Z]*_LIB_FILES: //p')" \
	  $(STA) -no_splash -exit syn/timing.tcl > $(PNR_WORK)/synth_timing/$*/sta_$$corner.log 2>&1 \
	    || { tail -20 $(PNR_WORK)/synth_timing/$*/sta_$$corner.log; exit 1; }; \
	done
	@cat $(PNR_WORK)/synth_timing/$*/summary_wc.txt
	@tail -2 $(PNR_WORK)/synth_timing/$*/summary_bc.txt

# Margin between the free and the gated clock trees, from the flat netlist of
# make synth. No unit run holds both trees.
pnr-gated-skew: pnr-gated-skew-wc pnr-gated-skew-bc
	@cat $(SYN_REPORTS)/gated_skew_wc.txt $(SYN_REPORTS)/gated_skew_bc.txt

pnr-gated-skew-wc pnr-gated-skew-bc: pnr-gated-skew-%:
	@mkdir -p $(SYN_REPORTS)
	@TV_NETLIST=$(SYN_RESULTS)/1_2_yosys.v TV_SDC=syn/constraint.sdc TV_CORNER=$* \
	TV_REPORT=$(SYN_REPORTS)/gated_skew_$*.txt \
	TV_LIBS="$$($(ORFS_MAKE) print-$(subst wc,WC,$(subst bc,BC,$*))_LIB_FILES | sed -n 's/^[A-Z]*_LIB_FILES: //p')" \
	$(STA) -no_splash -exit syn/pnr/gated_skew.tcl > $(SYN_REPORTS)/gated_skew_$*.log 2>&1 \
	  || { tail -20 $(SYN_REPORTS)/gated_skew_$*.log; exit 1; }

# Summary of every run that has a result
pnr-check:
	@cat $(wildcard $(PNR_WORK)/check/*.result) /dev/null

pnr-clean:
	rm -rf $(PNR_WORK)
