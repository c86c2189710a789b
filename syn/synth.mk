# Synthesis and post-synthesis timing of the full design (ASAP7)

BUILD ?= build
SYN_BUILD := $(BUILD)/syn
SYN_CONFIG := $(abspath syn/config.mk)
SYN_RESULTS := $(SYN_BUILD)/results/asap7/tv_top/base
SYN_REPORTS := $(SYN_BUILD)/timing
ORFS_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
	WORK_HOME=$(abspath $(SYN_BUILD))
STA ?= sta

.PHONY: synth synth-timing synth-timing-wc synth-timing-bc synth-clean

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_BUILD)
	$(ORFS_MAKE) synth
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-timing

# Library lists come from the flow so that both tools see the same corners
synth-timing: synth-timing-wc synth-timing-bc
	@cat $(SYN_REPORTS)/summary_wc.txt
	@tail -2 $(SYN_REPORTS)/summary_bc.txt

synth-timing-wc synth-timing-bc: synth-timing-%:
	@mkdir -p $(SYN_REPORTS)
	TV_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	TV_SDC=syn/constraint.sdc \
	TV_REPORT_DIR=$(SYN_REPORTS) \
	TV_CORNER=$* \
	TV_LIBS="$$($(ORFS_MAKE) print-$(subst wc,WC,$(subst bc,BC,$*))_LIB_FILES | sed -n 's/^[A-Z]*_LIB_FILES: //p')" \
	$(STA) -no_splash -exit syn/timing.tcl > $(SYN_REPORTS)/sta_$*.log 2>&1 \
	  || { tail -20 $(SYN_REPORTS)/sta_$*.log; exit 1; }

synth-clean:
	rm -rf $(SYN_BUILD)
